// Lane arithmetic and test data, written apart from the reference model

typedef logic [DATA_W-1:0] chunk_t[MAX_BEATS];

function automatic int lane_width(int lane);
  return 8 << lane;
endfunction

// Combine one lane; clamp tells that SUM_SAT cut the sum
function automatic logic [31:0] lane_op(int op, int width, logic [31:0] a, logic [31:0] b,
                                        output bit clamp);
  longint unsigned mask;
  longint unsigned sum;
  longint signed_a;
  longint signed_b;
  mask = (longint'(1) << width) - 1;
  sum = longint'(a) + longint'(b);
  signed_a = a[width-1] ? longint'(a) - (longint'(1) << width) : longint'(a);
  signed_b = b[width-1] ? longint'(b) - (longint'(1) << width) : longint'(b);
  clamp = 0;
  case (op)
    OP_SUM:   return 32'(sum & mask);
    OP_SUM_SAT: begin
      clamp = sum > mask;
      return clamp ? 32'(mask) : 32'(sum);
    end
    OP_MAX_S: return signed_a >= signed_b ? a : b;
    OP_MAX_U: return a >= b ? a : b;
    OP_MIN_S: return signed_a <= signed_b ? a : b;
    default:  return a <= b ? a : b;
  endcase
endfunction

function automatic logic [DATA_W-1:0] beat_op(int op, int lane, logic [DATA_W-1:0] a,
                                              logic [DATA_W-1:0] b, inout bit clamped);
  logic [DATA_W-1:0] result;
  int width;
  logic [31:0] mask;
  bit clamp;
  width  = lane_width(lane);
  mask   = 32'((longint'(1) << width) - 1);
  result = '0;
  for (int i = 0; i < DATA_W / width; i++) begin
    logic [31:0] value;
    value = lane_op(op, width, 32'(a >> (i * width)) & mask, 32'(b >> (i * width)) & mask, clamp);
    result |= DATA_W'(value) << (i * width);
    clamped |= clamp;
  end
  return result;
endfunction

// Whether the exact sum of some lane of the parts exceeds the lane maximum
function automatic bit exact_sum_exceeds(int lane, logic [DATA_W-1:0] parts[$]);
  int width;
  longint unsigned mask;
  width = lane_width(lane);
  mask  = (longint'(1) << width) - 1;
  for (int i = 0; i < DATA_W / width; i++) begin
    longint unsigned sum;
    sum = 0;
    foreach (parts[p]) sum += longint'(32'(parts[p] >> (i * width)) & 32'(mask));
    if (sum > mask) return 1;
  end
  return 0;
endfunction

function automatic int unsigned mix32(int unsigned x);
  x ^= x >> 16;
  x *= 32'h7feb_352d;
  x ^= x >> 15;
  x *= 32'h846c_a68b;
  x ^= x >> 16;
  return x;
endfunction

// Payload of one part: mode 0 random, 1 small lanes, 2 high lanes, 3 edge values
function automatic logic [DATA_W-1:0] make_beat(int unsigned key, int mode, int lane);
  logic [DATA_W-1:0] beat;
  int width;
  logic [31:0] top;
  width = lane_width(lane);
  top   = 32'((longint'(1) << width) - 1);
  for (int w = 0; w < DATA_W / 32; w++) beat[w*32+:32] = mix32(key * 8 + w + 1);
  if (mode == 0) return beat;
  for (int i = 0; i < DATA_W / width; i++) begin
    logic [31:0] value;
    value = 32'(beat >> (i * width)) & top;
    case (mode)
      1: value = value >> 5;
      2: value = value | (top >> 1) | (top & ~(top >> 1));
      default: begin
        case (value % 6)
          0: value = 0;
          1: value = 1;
          2: value = top;
          3: value = top >> 1;
          4: value = (top >> 1) + 1;
          default: value = top - 1;
        endcase
      end
    endcase
    beat &= ~(DATA_W'(top) << (i * width));
    beat |= DATA_W'(value) << (i * width);
  end
  return beat;
endfunction

// Input header word: named fields, other bits random when noise is set
function automatic logic [DATA_W-1:0] in_header(int job, int slot, int version, int rank,
                                                bit noise);
  logic [DATA_W-1:0] word;
  logic [DATA_W-1:0] named;
  word = '0;
  named = '0;
  named[HDR_JOB_LSB+:JOB_W] = '1;
  named[HDR_SLOT_LSB+:SLOT_W] = '1;
  named[HDR_VERSION_BIT] = 1'b1;
  named[HDR_RANK_LSB+:RANK_W] = '1;
  if (noise) for (int w = 0; w < DATA_W / 32; w++) word[w*32+:32] = $urandom;
  word &= ~named;
  word[HDR_JOB_LSB+:JOB_W] = JOB_W'(job);
  word[HDR_SLOT_LSB+:SLOT_W] = SLOT_W'(slot);
  word[HDR_VERSION_BIT] = 1'(version);
  word[HDR_RANK_LSB+:RANK_W] = RANK_W'(rank);
  return word;
endfunction

function automatic logic [DATA_W-1:0] out_header(int kind, int job, int slot, int version,
                                                 int rank);
  logic [DATA_W-1:0] word;
  word = '0;
  word[HDR_JOB_LSB+:JOB_W] = JOB_W'(job);
  word[HDR_SLOT_LSB+:SLOT_W] = SLOT_W'(slot);
  word[HDR_VERSION_BIT] = 1'(version);
  word[HDR_RANK_LSB+:RANK_W] = RANK_W'(rank);
  word[HDR_KIND_LSB+:2] = 2'(kind);
  return word;
endfunction

function automatic logic [31:0] cfg_word(int base, int count, int workers, int beats);
  return 32'(base) | (32'(count) << 8) | (32'(workers) << 16) | (32'(beats) << 24);
endfunction

function automatic logic [31:0] op_word(int op, int lane);
  return 32'(op) | (32'(lane) << 4);
endfunction

function automatic logic [11:0] job_reg(int job, logic [3:0] reg_offset);
  return REG_JOB_BASE + 12'(REG_JOB_STRIDE * job) + 12'(reg_offset);
endfunction
