// Reduction accumulator unit testbench

module tb_reduce_accum;
  import frb_reduce_pkg::*;

  import "DPI-C" function int reduce_alu_ref(
    input bit [DATA_W-1:0] stored,
    input bit [DATA_W-1:0] payload,
    input int op,
    input int lane,
    output bit [DATA_W-1:0] result
  );

  localparam int MAX_CYCLES = 2_000_000;
  localparam int WATCHDOG_CYCLES = 5000;
  localparam int RESET_CYCLES = 5;
  localparam int IDLE_CYCLES = 40;
  localparam int SAT_WINDOW = 8;
  localparam int WRITE_WINDOW = 32;
  localparam int MAX_REPORTS = 30;
  localparam int NUM_ACTS = 4;
  localparam int NUM_OPS = 6;
  localparam int NUM_LANES = 3;
  localparam int RANDOM_OPS = 4800;
  localparam int STALL_OPS = 1200;
  localparam int RATE_STREAM_OPS = 96;
  localparam int RATE_MIXED_OPS = 256;
  localparam int RATE_CHAIN_OPS = 200;
  localparam int RATE_WORKERS = 8;
  localparam int RATE_SAME_BANK_CHUNKS = 8;
  localparam int RATE_BACKLOG_CHUNKS = 24;
  localparam int RATE_ONE_BANK_FIRST = 33;
  localparam int RATE_ONE_BANK_SLOTS = 4;
  localparam int RATE_ONE_BANK_CHUNKS = 4;
  localparam int RATE_CONSECUTIVE_FIRST = 24;
  localparam int RATE_CONSECUTIVE_SLOTS = 8;
  localparam int RATE_BOUNDARY_BEATS[4] = '{2, 3, 6, 7};
  localparam int BACKLOG_QUIET = 24;
  localparam int WRITE_DELAY = 2;
  localparam int NEAR_WINDOW = 2;
  localparam int QUEUE_WINDOW = 2;
  localparam int GROUP_RANDOM_PERCENT = 10;
  localparam int TWO_BANK_PARTS = 8;
  localparam int TWO_BANK_FILLER_SLOT = 62;
  localparam int TWO_BANK_STALL_SLOT = 56;

  // Bank traffic floors of the random test, about half the lowest count of its three seeds
  localparam int NEAR_READ_FLOOR = 250;
  localparam int QUEUED_READ_FLOOR = 3;

  // Kinds of rate stream
  localparam int STREAM_FULL = 0;
  localparam int STREAM_DRAIN = 1;
  localparam int STREAM_FIGURE = 2;

  // Payload styles
  localparam int STYLE_SMALL = 0;
  localparam int STYLE_LIMITS = 1;
  localparam int STYLE_HALF = 2;
  localparam int STYLE_RANDOM = 3;
  localparam int STYLE_FILL = 4;

  // Credit return modes of the egress model
  localparam int CREDIT_AT_ONCE = 0;
  localparam int CREDIT_RANDOM = 1;
  localparam int CREDIT_STALL = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                     op_valid;
  logic                     op_ready;
  slot_op_t                 op_word;
  logic                     read_en;
  logic       [  BUF_W-1:0] read_addr;
  logic       [ DATA_W-1:0] read_data;
  logic                     release_valid;
  logic       [BEATS_W-1:0] release_beats;
  logic                     egress_valid;
  out_beat_t                egress_beat;
  logic                     egress_credit;
  job_event_t               retire;
  job_event_t               saturate;
  logic       [   JOBS-1:0] write_jobs;

  frb_reduce_accum u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slots_accum_op_valid       (op_valid),
      .slots_accum_op_ready       (op_ready),
      .slots_accum_op             (op_word),
      .accum_ingress_read_en      (read_en),
      .accum_ingress_read_addr    (read_addr),
      .ingress_accum_read_data    (read_data),
      .accum_ingress_release_valid(release_valid),
      .accum_ingress_release_beats(release_beats),
      .accum_egress_valid         (egress_valid),
      .accum_egress_beat          (egress_beat),
      .egress_accum_credit        (egress_credit),
      .accum_regs_retire          (retire),
      .accum_regs_saturate        (saturate),
      .accum_regs_write_jobs      (write_jobs)
  );

  // DUT outputs and inputs as seen at one clock edge
  typedef struct packed {
    logic               op_valid;
    logic               op_ready;
    logic               read_en;
    logic [BUF_W-1:0]   read_addr;
    logic               release_valid;
    logic [BEATS_W-1:0] release_beats;
    logic               egress_valid;
    out_beat_t          egress_beat;
    logic               egress_credit;
    job_event_t         retire;
    job_event_t         saturate;
    logic [JOBS-1:0]    write_jobs;
  } sample_t;

  // One contribution as the slot table would hand it over
  class op_item;
    int                    index;
    slot_op_t              op;
    logic     [DATA_W-1:0] payload       [MAX_BEATS];
    int                    gap;
    int                    slots;
    bit                    sends;
    bit                    writes;
    int                    clamp_beats;
    int                    sat_events;
    longint                offer_cycle;
    longint                accept_cycle;
    longint                release_cycle;
    longint                read_cycle    [MAX_BEATS];
    longint                push_cycle    [MAX_BEATS];
    bit                    buffer_read   [MAX_BEATS];
    bit                    pushed        [MAX_BEATS];
    int                    pushed_beats;
    bit                    offered;
    bit                    accepted;
    bit                    released;
  endclass

  // Beat held by the egress model
  class egress_entry;
    longint ready_cycle;
  endclass

  // Model, generator and checks sit in a class, because Verilator inlines the tasks of a module
  // and the bench then takes many minutes to compile
  class accum_model;
    sample_t now;
    string test_name = "random";
    int errors = 0;
    int checks = 0;
    longint cycle = 0;
    longint last_progress = 0;
    int credit_mode = CREDIT_AT_ONCE;
    int credit_delay_max = 3;
    logic [31:0] fill_value = '0;

    // Model of the chunk data
    logic [DATA_W-1:0] store_data[SLOTS][2][MAX_BEATS];
    bit store_known[SLOTS][2][MAX_BEATS];

    // Slot configuration and slot protocol state of the generator
    int cfg_job[SLOTS];
    int cfg_base[SLOTS];
    int cfg_beats[SLOTS];
    int cfg_workers[SLOTS];
    op_e cfg_op[SLOTS];
    lane_e cfg_lane[SLOTS];
    int proto_count[SLOTS][2];
    bit proto_complete[SLOTS][2];

    // Ops and expectations in op order
    op_item all_ops[$];
    op_item drive_q[$];
    op_item release_q[$];
    op_item retire_q[$];
    op_item sat_q[$];
    op_item writer_q[$];
    out_beat_t expect_beat_q[$];
    int expect_beat_op_q[$];
    int accepted_count = 0;

    // Packet buffer model
    logic [DATA_W-1:0] buffer_mem[BUF_BEATS];
    int buffer_owner[BUF_BEATS];
    int buffer_free = BUF_BEATS;
    int buffer_ptr = 0;

    // Egress model
    egress_entry egress_fifo[$];
    longint stall_until = 0;
    longint stall_next = 0;
    bit credits_held = 1'b0;

    // Driver state
    int gap_left = -1;
    bit op_fired = 1'b0;
    op_item op_current;

    // Coverage of the random streams
    int cover_act_beats[NUM_ACTS][MAX_BEATS+1];
    int cover_add_op_lane[NUM_OPS][NUM_LANES];
    int cover_result[NUM_ACTS];
    int cover_clamp_ops = 0;
    int clamp_beats_total = 0;
    int sat_events_total = 0;
    int groups_drawn = 0;
    int bank_groups = 0;

    // Bank traffic of the whole run
    int bank_reads = 0;
    int near_reads = 0;
    int meet_reads = 0;
    int queued_reads = 0;

    function void fail(input string message);
      errors++;
      if (errors <= MAX_REPORTS) begin
        $error("%s: cycle %0d: %s", test_name, cycle, message);
      end
    endfunction

    function void check(input bit ok, input string message);
      checks++;
      if (!ok) begin
        fail(message);
      end
    endfunction

    function void check_beat(input bit ok, input string what, input op_item item,
                             input string field);
      checks++;
      if (!ok) begin
        fail($sformatf("%s beat of %s: %s", what, op_text(item), field));
      end
    endfunction

    function int lane_bits(input lane_e width);
      return 8 << int'(width);
    endfunction

    function logic [31:0] lane_ones(input int bits);
      return (bits == 32) ? 32'hFFFF_FFFF : (32'd1 << bits) - 1;
    endfunction

    function string op_text(input op_item item);
      string result_text;
      result_text = "";
      if (item.op.result) begin
        result_text = " result";
      end
      return $sformatf(
          "op %0d (%s%s P=%0d slot %0d v%0d job %0d %s %0d-bit)",
          item.index,
          item.op.act.name(),
          result_text,
          item.op.beats,
          item.op.slot_index,
          item.op.hdr.version,
          item.op.hdr.job,
          item.op.op.name(),
          lane_bits(
              item.op.lane
          )
      );
    endfunction

    // Draw payload lanes in one style
    function logic [DATA_W-1:0] draw_beat(input lane_e width, input int style);
      logic [DATA_W-1:0] beat;
      int                bits;
      logic [      31:0] ones;
      int                pick;
      bits = lane_bits(width);
      ones = lane_ones(bits);
      beat = '0;
      for (int i = 0; i < DATA_W / bits; i++) begin
        logic [31:0] value;
        case (style)
          STYLE_SMALL: value = $urandom() & (ones >> 4);
          STYLE_LIMITS: begin
            pick = $urandom_range(0, 5);
            case (pick)
              0: value = ones;
              1: value = ones - 1;
              2: value = 0;
              3: value = 1;
              4: value = ones >> 1;
              default: value = (ones >> 1) + 1;
            endcase
          end
          STYLE_HALF: value = (ones >> 1) - 32'($urandom_range(0, 7)) + 32'($urandom_range(0, 15));
          STYLE_FILL: value = fill_value;
          default: value = $urandom();
        endcase
        beat |= DATA_W'(value & ones) << (i * bits);
      end
      return beat;
    endfunction

    // Build one op, apply it to the model and queue what it must produce
    function void add_op(input act_e act, input bit result, input int slot_index, input bit version,
                         input int rank, input int gap, input int style);
      op_item item;
      int     beats;
      item = new();
      beats = cfg_beats[slot_index];
      item.index = all_ops.size();
      item.op = '0;
      item.op.act = act;
      item.op.result = (act == ACT_STORE || act == ACT_ADD) ? result : 1'b0;
      item.op.hdr.job = JOB_W'(cfg_job[slot_index]);
      item.op.hdr.slot = SLOT_W'(slot_index - cfg_base[slot_index]);
      item.op.hdr.version = version;
      item.op.hdr.rank = RANK_W'(rank);
      item.op.slot_index = SLOT_W'(slot_index);
      item.op.beats = BEATS_W'(beats);
      item.op.op = cfg_op[slot_index];
      item.op.lane = cfg_lane[slot_index];
      item.gap = gap;
      item.sends = item.op.result || (act == ACT_RESEND);
      item.writes = (act == ACT_STORE || act == ACT_ADD);
      item.slots = (act == ACT_DROP) ? 1 : beats + int'(item.sends);
      for (int b = 0; b < MAX_BEATS; b++) begin
        item.payload[b] = draw_beat(cfg_lane[slot_index], style);
      end

      // Header beat of an output packet
      if (item.sends) begin
        out_beat_t header;
        header        = '0;
        header.header = 1'b1;
        header.kind   = (act == ACT_RESEND) ? KIND_RESEND : KIND_RESULT;
        header.hdr    = item.op.hdr;
        expect_beat_q.push_back(header);
        expect_beat_op_q.push_back(item.index);
      end

      // Payload beats in order, each applied to the stored chunk
      for (int b = 0; b < beats; b++) begin
        logic [DATA_W-1:0] data;
        bit   [DATA_W-1:0] combined;
        case (act)
          ACT_STORE: begin
            data = item.payload[b];
            store_data[slot_index][version][b] = data;
            store_known[slot_index][version][b] = 1'b1;
          end
          ACT_ADD: begin
            if (!store_known[slot_index][version][b]) begin
              fail($sformatf("generator: %s reads a beat never stored", op_text(item)));
            end
            if (reduce_alu_ref(
                    store_data[slot_index][version][b],
                    item.payload[b],
                    int'(item.op.op),
                    int'(item.op.lane),
                    combined
                ) != 0) begin
              item.clamp_beats++;
            end
            data = combined;
            store_data[slot_index][version][b] = data;
          end
          ACT_RESEND: begin
            if (!store_known[slot_index][version][b]) begin
              fail($sformatf("generator: %s reads a beat never stored", op_text(item)));
            end
            data = store_data[slot_index][version][b];
          end
          default: data = '0;
        endcase
        if (item.sends) begin
          out_beat_t beat;
          beat      = '0;
          beat.kind = (act == ACT_RESEND) ? KIND_RESEND : KIND_RESULT;
          beat.hdr  = item.op.hdr;
          beat.last = (b == beats - 1);
          beat.data = data;
          expect_beat_q.push_back(beat);
          expect_beat_op_q.push_back(item.index);
        end
      end

      all_ops.push_back(item);
      drive_q.push_back(item);
      release_q.push_back(item);
      if (!item.sends) begin
        retire_q.push_back(item);
      end
      if (item.clamp_beats > 0) begin
        sat_q.push_back(item);
        cover_clamp_ops++;
        clamp_beats_total += item.clamp_beats;
      end
      if (item.writes) begin
        writer_q.push_back(item);
      end
      cover_act_beats[int'(act)][beats]++;
      if (item.op.result || act == ACT_RESEND) begin
        cover_result[int'(act)]++;
      end
      if (act == ACT_ADD) begin
        cover_add_op_lane[int'(item.op.op)][int'(item.op.lane)]++;
      end
    endfunction

    // Give a slot a new job setting and start its slot state afresh, as a CLEAR would
    function void configure_slot(input int slot_index, input int job, input int beats,
                                 input int workers, input op_e code, input lane_e width);
      cfg_job[slot_index] = job;
      cfg_base[slot_index] = $urandom_range(0, slot_index);
      cfg_beats[slot_index] = beats;
      cfg_workers[slot_index] = workers;
      cfg_op[slot_index] = code;
      cfg_lane[slot_index] = width;
      for (int v = 0; v < 2; v++) begin
        proto_count[slot_index][v] = 0;
        proto_complete[slot_index][v] = 1'b0;
      end
    endfunction

    function void configure_random(input int slot_index);
      configure_slot(slot_index, $urandom_range(0, JOBS - 1), $urandom_range(1, MAX_BEATS),
                     ($urandom_range(0, 3) == 0) ? 1 : $urandom_range(2, 5), op_e'($urandom_range(
                     0, NUM_OPS - 1)), lane_e'($urandom_range(0, NUM_LANES - 1)));
    endfunction

    // Draw the next contribution of a slot version by the slot protocol
    function void protocol_op(input int slot_index, input bit version, input int gap);
      int count;
      int workers;
      int pick;
      int style;
      count   = proto_count[slot_index][version];
      workers = cfg_workers[slot_index];
      pick    = $urandom_range(0, 99);
      style   = $urandom_range(0, 3);
      if (count == 0) begin
        if (pick < 20 && proto_complete[slot_index][version]) begin
          add_op(ACT_RESEND, 1'b0, slot_index, version, $urandom_range(0, workers - 1), gap, style);
        end else if (pick < 30) begin
          add_op(ACT_DROP, 1'b0, slot_index, version, $urandom_range(0, workers - 1), gap, style);
        end else begin
          add_op(ACT_STORE, workers == 1, slot_index, version, $urandom_range(0, workers - 1), gap,
                 style);
          proto_count[slot_index][version] = (workers == 1) ? 0 : 1;
          proto_complete[slot_index][version] = (workers == 1);
        end
      end else if (pick < 15) begin
        add_op(ACT_DROP, 1'b0, slot_index, version, $urandom_range(0, workers - 1), gap, style);
      end else begin
        add_op(ACT_ADD, count + 1 == workers, slot_index, version, $urandom_range(0, workers - 1),
               gap, style);
        proto_count[slot_index][version] = (count + 1 == workers) ? 0 : count + 1;
        proto_complete[slot_index][version] = (count + 1 == workers);
      end
    endfunction

    // Mostly back to back, with bursts broken by gaps
    function int draw_gap();
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 60) begin
        return 0;
      end else if (pick < 85) begin
        return $urandom_range(1, 3);
      end else if (pick < 97) begin
        return $urandom_range(4, 12);
      end
      return $urandom_range(13, 40);
    endfunction

    function slot_op_t junk_op();
      logic [63:0] bits;
      bits = {$urandom(), $urandom()};
      return slot_op_t'(bits[$bits(slot_op_t)-1:0]);
    endfunction

    // Offer the next op once its gap has passed and its rows are free, and return credits
    function void drive(output logic valid, output slot_op_t word, output logic credit);
      // Drop a taken op and wait out the gap of the next
      valid = 1'b0;
      if (op_fired) begin
        op_fired   = 1'b0;
        op_current = null;
      end
      if (op_current != null) begin
        valid = 1'b1;
        word  = op_current.op;
      end
      if (op_current == null && drive_q.size() > 0) begin
        op_item item;
        item = drive_q[0];
        if (gap_left < 0) begin
          gap_left = item.gap;
        end
        if (gap_left > 0) begin
          gap_left--;
        end else if (buffer_free >= int'(item.op.beats)) begin
          // Write the payload into free rows and offer the op
          item.op.buf_addr = BUF_W'(buffer_ptr);
          for (int b = 0; b < int'(item.op.beats); b++) begin
            buffer_mem[buffer_ptr] = item.payload[b];
            buffer_owner[buffer_ptr] = item.index;
            buffer_ptr = (buffer_ptr + 1) % BUF_BEATS;
          end
          buffer_free -= int'(item.op.beats);
          void'(drive_q.pop_front());
          gap_left = -1;
          op_current = item;
          item.offered = 1'b1;
          item.offer_cycle = cycle;
          valid = 1'b1;
          word = item.op;
        end
      end
      if (op_current == null) begin
        valid = 1'b0;
        word  = junk_op();
      end

      // Return a credit for the head entry once its delay has passed
      credit = 1'b0;
      if (credit_mode == CREDIT_STALL && cycle >= stall_next) begin
        stall_until = cycle + $urandom_range(100, 600);
        stall_next  = stall_until + $urandom_range(20, 300);
      end
      if (egress_fifo.size() > 0 && cycle >= egress_fifo[0].ready_cycle && cycle >= stall_until &&
          !credits_held) begin
        credit = 1'b1;
      end
    endfunction

    task monitor_edge(input sample_t sampled);
      now = sampled;
      // Outputs are known out of reset
      if ($isunknown(
              {
                now.op_ready,
                now.read_en,
                now.release_valid,
                now.egress_valid,
                now.retire.valid,
                now.saturate.valid,
                now.write_jobs
              }
          )) begin
        fail("control output unknown");
      end

      // Op handshake
      if (now.op_valid && now.op_ready === 1'b1) begin
        if (op_current == null) begin
          fail("handshake without an op in the driver");
        end else begin
          op_current.accepted = 1'b1;
          op_current.accept_cycle = cycle;
          accepted_count++;
          op_fired = 1'b1;
          last_progress = cycle;
        end
      end

      // Buffer reads stay inside rows of offered ops that are not yet freed
      if (now.read_en === 1'b1) begin
        checks++;
        if (buffer_owner[now.read_addr] < 0) begin
          fail($sformatf("buffer read of row %0d, which holds no op", now.read_addr));
        end else begin
          note_buffer_read(all_ops[buffer_owner[now.read_addr]], int'(now.read_addr));
        end
      end

      check_release();
      check_egress_push();
      check_retire();
      check_saturate();
      check_write_jobs();
    endtask

    // Record the cycle in which a beat read its buffer row, the last one if it read it again
    function void note_buffer_read(input op_item item, input int row);
      int beat;
      beat = (row - int'(item.op.buf_addr) + BUF_BEATS) % BUF_BEATS;
      if (beat < int'(item.op.beats)) begin
        item.read_cycle[beat]  = cycle;
        item.buffer_read[beat] = 1'b1;
      end
    endfunction

    // Releases come in op order, each with the P of its op
    task check_release();
      op_item item;
      if (now.release_valid !== 1'b1) begin
        return;
      end
      last_progress = cycle;
      if (release_q.size() == 0) begin
        fail($sformatf("release of %0d beats with no op outstanding", now.release_beats));
        return;
      end
      item = release_q.pop_front();
      check(item.accepted, $sformatf("release for %s before it was taken", op_text(item)));
      check(now.release_beats == item.op.beats, $sformatf(
            "release of %0d beats for %s", now.release_beats, op_text(item)));
      item.released = 1'b1;
      item.release_cycle = cycle;
      for (int b = 0; b < int'(item.op.beats); b++) begin
        int row;
        row = (int'(item.op.buf_addr) + b) % BUF_BEATS;
        if (buffer_owner[row] == item.index) begin
          buffer_owner[row] = -1;
        end
      end
      buffer_free += int'(item.op.beats);
    endtask

    // Output beats against the model, and the egress FIFO model
    task check_egress_push();
      int was_held;
      was_held = egress_fifo.size();
      if (now.egress_credit === 1'b1) begin
        if (egress_fifo.size() == 0) begin
          fail("egress model popped an empty FIFO");
        end else begin
          void'(egress_fifo.pop_front());
        end
      end
      if (now.egress_valid !== 1'b1) begin
        return;
      end
      last_progress = cycle;
      check(was_held < OUT_FIFO_DEPTH, $sformatf(
            "beat pushed while the egress FIFO holds %0d of %0d", was_held, OUT_FIFO_DEPTH));
      begin
        egress_entry entry;
        int          delay;
        entry = new();
        case (credit_mode)
          CREDIT_RANDOM:
          delay = ($urandom_range(0, 3) == 0) ? $urandom_range(0, credit_delay_max) : 0;
          CREDIT_STALL: delay = $urandom_range(0, 2);
          default: delay = 0;
        endcase
        entry.ready_cycle = cycle + 1 + delay;
        egress_fifo.push_back(entry);
      end
      if (expect_beat_q.size() == 0) begin
        fail($sformatf(
             "output beat with none expected: header %b last %b job %0d",
             now.egress_beat.header,
             now.egress_beat.last,
             now.egress_beat.hdr.job
             ));
        return;
      end
      begin
        out_beat_t want;
        op_item    item;
        string     where;
        want = expect_beat_q.pop_front();
        item = all_ops[expect_beat_op_q.pop_front()];
        if (want.header) begin
          where = "header";
        end else if (want.last) begin
          where = "last payload";
        end else begin
          where = "inner payload";
        end
        check_beat(item.offered, where, item, "pushed before the op was offered");
        check_beat(now.egress_beat.header === want.header, where, item, "header flag wrong");
        check_beat(now.egress_beat.last === want.last, where, item, $sformatf(
                   "last %b", now.egress_beat.last));
        check_beat(now.egress_beat.hdr.job === want.hdr.job, where, item, $sformatf(
                   "job %0d", now.egress_beat.hdr.job));
        if (want.header) begin
          check_beat(now.egress_beat.kind === want.kind, where, item, $sformatf(
                     "kind %s", now.egress_beat.kind.name()));
          check_beat(now.egress_beat.hdr === want.hdr, where, item, $sformatf(
                     "slot %0d version %0d rank %0d",
                     now.egress_beat.hdr.slot,
                     now.egress_beat.hdr.version,
                     now.egress_beat.hdr.rank
                     ));
        end else begin
          if (item.pushed_beats < MAX_BEATS) begin
            item.push_cycle[item.pushed_beats] = cycle;
            item.pushed[item.pushed_beats] = 1'b1;
          end
          item.pushed_beats++;
          checks++;
          if (now.egress_beat.data !== want.data) begin
            fail($sformatf(
                 "%s beat of %s: data %h, expected %h",
                 where,
                 op_text(
                     item
                 ),
                 now.egress_beat.data,
                 want.data
                 ));
          end
        end
      end
    endtask

    // One retire in op order for each op that sends nothing
    task check_retire();
      op_item item;
      if (now.retire.valid !== 1'b1) begin
        return;
      end
      last_progress = cycle;
      if (retire_q.size() == 0) begin
        fail($sformatf("retire of job %0d with no such op outstanding", now.retire.job));
        return;
      end
      item = retire_q.pop_front();
      check(item.accepted, $sformatf("retire for %s before it was taken", op_text(item)));
      check(now.retire.job == item.op.hdr.job, $sformatf(
            "retire of job %0d for %s", now.retire.job, op_text(item)));
    endtask

    // Each saturate event belongs to a clamping beat of an open op of its job, one event a beat
    task check_saturate();
      if (now.saturate.valid === 1'b1) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < sat_q.size() && !found; i++) begin
          op_item item;
          item = sat_q[i];
          if (item.offered && item.op.hdr.job == now.saturate.job &&
              item.sat_events < item.clamp_beats) begin
            item.sat_events++;
            sat_events_total++;
            found = 1'b1;
          end
        end
        check(found, $sformatf(
              "saturate event of job %0d with no clamping op of that job open", now.saturate.job));
      end

      // Close the window of ops that have been released long enough
      while (sat_q.size() > 0 && sat_q[0].released && cycle > sat_q[0].release_cycle + SAT_WINDOW)
          begin
        op_item item;
        item = sat_q.pop_front();
        check(item.sat_events == item.clamp_beats, $sformatf(
              "%0d saturate events for %s, which clamps %0d beats",
              item.sat_events,
              op_text(
                  item
              ),
              item.clamp_beats
              ));
      end
    endtask

    // A job is flagged only while one of its writing ops is in flight or just released
    task check_write_jobs();
      bit open[JOBS];
      while (writer_q.size() > 0 && writer_q[0].released &&
             cycle > writer_q[0].release_cycle + WRITE_WINDOW) begin
        void'(writer_q.pop_front());
      end
      for (int j = 0; j < JOBS; j++) begin
        open[j] = 1'b0;
      end
      foreach (writer_q[i]) begin
        if (writer_q[i].offered) begin
          open[writer_q[i].op.hdr.job] = 1'b1;
        end
      end
      for (int j = 0; j < JOBS; j++) begin
        if (now.write_jobs[j] === 1'b1 && !open[j]) begin
          fail($sformatf("write_jobs flags job %0d with no write of it in flight", j));
        end
      end
    endtask

    // Ops of one slot version with a fixed payload style
    function void chunk_ops(input int slot_index, input bit version, input int adds, input int gap,
                            input int style);
      add_op(ACT_STORE, adds == 0, slot_index, version, 0, gap, style);
      for (int k = 1; k <= adds; k++) begin
        add_op(ACT_ADD, k == adds, slot_index, version, k % RANKS, gap, style);
      end
    endfunction

    // Draw the P of a grouped slot, 1 and 2 more often than the others
    function int draw_group_beats();
      int pick;
      pick = $urandom_range(0, 19);
      if (pick < 8) begin
        return 1;
      end else if (pick < 13) begin
        return 2;
      end
      return $urandom_range(3, MAX_BEATS);
    endfunction

    // Draw a slot of a bank group, mostly one with the bank sequence of the base slot. Slots
    // four apart share the bank of every beat. On a neighbour one or two slots up, beat b
    // lands in the bank of beat b + 1 or b + 2 of the base, and the op boundaries and header
    // slots bring such beats into the same cycles.
    function int draw_group_slot(input int base);
      int pick;
      int offset;
      pick = $urandom_range(0, 9);
      if (pick < 5) begin
        offset = 0;
      end else if (pick < 7) begin
        offset = 1;
      end else if (pick < 9) begin
        offset = 2;
      end else begin
        offset = 3;
      end
      return (base + offset + BANKS * $urandom_range(0, SLOTS / BANKS - 1)) % SLOTS;
    endfunction

    // Random streams by the slot protocol, on a few slots at a time. A grouped stream draws
    // most of its slot sets as bank groups, because slots drawn at random under the bank map
    // seldom read a bank that a write of another row is waiting for.
    task random_stream(input int count, input int min_beats, input int max_beats, input bit gaps,
                       input bit grouped = 1'b0);
      int made;
      int active[$];
      bit last_version[SLOTS];
      made = 0;
      while (made < count) begin
        int slots_used;
        int length;
        int base;
        int group_beats;
        bit in_group;
        bit burst;
        active.delete();

        // Draw the group's shape
        if (grouped) begin
          in_group = ($urandom_range(0, 99) >= GROUP_RANDOM_PERCENT);
          slots_used = $urandom_range(0, 9);
          slots_used = (slots_used == 0) ? 1 : (slots_used < 4) ? 2 : (slots_used < 7) ? 3 : 4;
          base = $urandom_range(0, SLOTS - 1);
          group_beats = ($urandom_range(0, 3) != 0) ? draw_group_beats() : 0;
          burst = in_group && ($urandom_range(0, 1) == 0);
          groups_drawn++;
          if (in_group) begin
            bank_groups++;
          end
        end else begin
          in_group = 1'b0;
          slots_used = $urandom_range(1, 4);
          base = 0;
          group_beats = 0;
          burst = 1'b0;
        end

        // Pick distinct slots and give each a fresh setting
        while (active.size() < slots_used) begin
          int slot_index;
          bit used;
          slot_index = in_group ? draw_group_slot(base) : $urandom_range(0, SLOTS - 1);
          used = 1'b0;
          foreach (active[i]) begin
            used |= (active[i] == slot_index);
          end
          if (!used) begin
            active.push_back(slot_index);
            configure_random(slot_index);
            if (!grouped) begin
              cfg_beats[slot_index] = $urandom_range(min_beats, max_beats);
            end else begin
              cfg_beats[slot_index] = (group_beats > 0) ? group_beats : draw_group_beats();
              if (in_group && cfg_workers[slot_index] > 1) begin
                cfg_workers[slot_index] = $urandom_range(3, 8);
              end
            end
          end
        end

        // Draw ops on the slots in random order
        length = $urandom_range(10, 60);
        for (int i = 0; i < length && made < count; i++) begin
          int slot_index;
          bit version;
          slot_index = active[$urandom_range(0, active.size()-1)];
          version = ($urandom_range(0, 3) == 0) ? !last_version[slot_index] :
              last_version[slot_index];
          last_version[slot_index] = version;
          protocol_op(slot_index, version, (gaps && !burst) ? draw_gap() : 0);
          made++;
        end
      end
    endtask

    // Count the bank reads issued up to NEAR_WINDOW cycles after a beat that writes another
    // row of the same bank. A beat of STORE or ADD is taken as issued when it reads its buffer
    // row, and a RESEND beat WRITE_DELAY cycles before its output beat. A read is also counted
    // as queued when the write still waits in the write queue by the rules of the architecture:
    // it entered the queue because R read its bank in the write's W cycle, or skipped the bank
    // for the row held in W, and R has read that bank in every cycle since.
    task count_bank_traffic();
      longint window_cycle[$];
      int     window_bank [$];
      int     window_row  [$];
      int     read_bank   [longint];
      bit     skip_at_w   [longint];
      int     mismatches;

      bank_reads = 0;
      near_reads = 0;
      meet_reads = 0;
      queued_reads = 0;
      mismatches = 0;
      foreach (all_ops[i]) begin
        op_item item;
        item = all_ops[i];
        if (item.op.act == ACT_DROP) begin
          continue;
        end
        for (int b = 0; b < int'(item.op.beats); b++) begin
          longint issue;
          int     bank;
          int     row;
          bit     skips;
          bit     near;
          bit     meets;
          bit     queued;

          // Find the issue cycle, and compare the buffer read with the output beat
          if (item.op.act == ACT_RESEND) begin
            if (!item.pushed[b]) begin
              fail($sformatf("bank traffic: beat %0d of %s was never pushed", b, op_text(item)));
              continue;
            end
            issue = item.push_cycle[b] - WRITE_DELAY;
          end else begin
            if (!item.buffer_read[b]) begin
              fail($sformatf("bank traffic: beat %0d of %s never read its buffer row", b, op_text(
                   item)));
              continue;
            end
            issue = item.read_cycle[b];
            if (item.pushed[b] && item.push_cycle[b] != issue + WRITE_DELAY) begin
              mismatches++;
            end
          end
          bank = int'(bank_of(item.op.slot_index, BEAT_W'(b)));
          row  = int'(bank_row(item.op.slot_index, item.op.hdr.version, BEAT_W'(b)));

          // Drop writes that no later read can meet
          while (window_cycle.size() > 0 &&
                 window_cycle[0] + WRITE_DELAY + QUEUE_WINDOW < issue) begin
            void'(window_cycle.pop_front());
            void'(window_bank.pop_front());
            void'(window_row.pop_front());
          end

          // Skip the bank for a row that X or W is about to write
          if (item.op.act != ACT_STORE) begin
            skips = 1'b0;
            foreach (window_cycle[w]) begin
              if (window_bank[w] == bank && window_row[w] == row &&
                  issue - window_cycle[w] <= WRITE_DELAY) begin
                skips = 1'b1;
                if (issue - window_cycle[w] == WRITE_DELAY) begin
                  skip_at_w[issue] = 1'b1;
                end
              end
            end
            if (!skips) begin
              read_bank[issue] = bank;
              bank_reads++;
              near   = 1'b0;
              meets  = 1'b0;
              queued = 1'b0;
              foreach (window_cycle[w]) begin
                longint write;
                write = window_cycle[w] + WRITE_DELAY;
                if (window_bank[w] == bank && window_row[w] != row) begin
                  bit held;
                  near  |= (issue - window_cycle[w] <= NEAR_WINDOW);
                  meets |= (write == issue);

                  // Keep the write queued while R reads its bank
                  held = (write < issue) &&
                      ((read_bank.exists(write) && read_bank[write] == bank) ||
                       skip_at_w.exists(write));
                  for (longint c = write + 1; c < issue; c++) begin
                    held &= read_bank.exists(c) && read_bank[c] == bank;
                  end
                  queued |= held;
                end
              end
              near_reads += int'(near);
              meet_reads += int'(meets);
              queued_reads += int'(queued);
            end
          end

          // Remember the write of the beat
          if (item.writes) begin
            window_cycle.push_back(issue);
            window_bank.push_back(bank);
            window_row.push_back(row);
          end
        end
      end

      check(mismatches == 0, $sformatf(
            "bank traffic: %0d output beats not pushed %0d cycles after their buffer read",
            mismatches, WRITE_DELAY));
      $display("tb_reduce_accum: bank traffic: %0d bank reads, %0d issued up to %0d cycles after a write of another row of their bank, %0d of them in the W cycle of that write, %0d while such a write was queued",
               bank_reads, near_reads, NEAR_WINDOW, meet_reads, queued_reads);
    endtask

    task report_progress(input string what);
      $display("tb_reduce_accum: %s, %0d ops taken, %0d checks, %0d errors so far", what,
               accepted_count, checks, errors);
    endtask

    // Every act at every P, and every op and lane width of ADD
    task check_coverage();
      for (int a = 0; a < NUM_ACTS; a++) begin
        for (int beats = 1; beats <= MAX_BEATS; beats++) begin
          check(cover_act_beats[a][beats] > 0, $sformatf(
                "coverage: no %s op at P=%0d", act_e'(a), beats));
        end
      end
      for (int code = 0; code < NUM_OPS; code++) begin
        for (int width = 0; width < NUM_LANES; width++) begin
          check(cover_add_op_lane[code][width] > 0, $sformatf(
                "coverage: no %s ADD of %0d-bit lanes", op_e'(code), 8 << width));
        end
      end
      check(
          cover_result[int'(ACT_STORE)] > 0 && cover_result[int'(ACT_ADD)] > 0 &&
                cover_result[int'(ACT_RESEND)] > 0,
          "coverage: a kind of output packet is missing");
      check(cover_clamp_ops > 0, "coverage: no clamping SUM_SAT op");
      $display("tb_reduce_accum: %0d STORE, %0d ADD, %0d RESEND, %0d DROP ops",
               cover_act_beats[0].sum(), cover_act_beats[1].sum(), cover_act_beats[2].sum(),
               cover_act_beats[3].sum());
    endtask

  endclass

  accum_model m = new();

  // Drive ops, buffer rows and credits between clock edges
  always @(negedge clk) begin
    if (!rst_n) begin
      op_valid      <= 1'b0;
      op_word       <= m.junk_op();
      egress_credit <= 1'b0;
    end else begin
      logic     valid;
      slot_op_t word;
      logic     credit;
      m.drive(valid, word, credit);
      op_valid      <= valid;
      op_word       <= word;
      egress_credit <= credit;
    end
  end

  // Packet buffer read port: the row is shown in the cycle after the read only
  logic [DATA_W-1:0] read_data_q;

  always_ff @(posedge clk) begin
    if (read_en === 1'b1 && !$isunknown(read_addr)) begin
      read_data_q <= m.buffer_mem[read_addr];
    end else begin
      for (int w = 0; w < DATA_W / 32; w++) begin
        read_data_q[w*32+:32] <= $urandom();
      end
    end
  end
  assign read_data = read_data_q;

  // Sample the outputs at each edge and compare them with the model
  always @(posedge clk) begin
    if (rst_n) begin
      sample_t sampled;
      sampled.op_valid      = op_valid;
      sampled.op_ready      = op_ready;
      sampled.read_en       = read_en;
      sampled.read_addr     = read_addr;
      sampled.release_valid = release_valid;
      sampled.release_beats = release_beats;
      sampled.egress_valid  = egress_valid;
      sampled.egress_beat   = egress_beat;
      sampled.egress_credit = egress_credit;
      sampled.retire        = retire;
      sampled.saturate      = saturate;
      sampled.write_jobs    = write_jobs;
      m.monitor_edge(sampled);
      m.cycle++;
    end
  end

  // Watchdog on cycles without progress and on the length of the run
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && m.cycle - m.last_progress > WATCHDOG_CYCLES) begin
        m.fail($sformatf(
               "watchdog: no progress in %0d cycles, %0d ops waiting, %0d beats expected",
               WATCHDOG_CYCLES,
               m.release_q.size(),
               m.expect_beat_q.size()
               ));
        finish_test(0);
      end
      if (m.cycle > MAX_CYCLES) begin
        m.fail($sformatf("watchdog: %0d cycles", MAX_CYCLES));
        finish_test(0);
      end
    end
  end

  // Wait until every op has finished and the egress model is empty
  task automatic wait_idle();
    while (m.drive_q.size() > 0 || m.op_current != null || m.release_q.size() > 0 ||
           m.retire_q.size() > 0 || m.expect_beat_q.size() > 0 || m.egress_fifo.size() > 0) begin
      @(posedge clk);
    end
    repeat (IDLE_CYCLES) @(posedge clk);
    m.check(write_jobs === '0, $sformatf("write_jobs %b with the unit idle", write_jobs));
    m.check(m.sat_q.size() == 0, $sformatf("%0d clamping ops still open when idle", m.sat_q.size()
            ));
  endtask

  // RESEND every stored slot version and compare it with the model
  task automatic read_back();
    int versions;
    versions = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int v = 0; v < 2; v++) begin
        int known;
        known = 0;
        while (known < MAX_BEATS && m.store_known[s][v][known]) begin
          known++;
        end
        for (int b = known; b < MAX_BEATS; b++) begin
          if (m.store_known[s][v][b]) begin
            m.fail($sformatf("generator: slot %0d v%0d beat %0d known past a gap", s, v, b));
          end
        end
        if (known > 0) begin
          m.configure_slot(s, $urandom_range(0, JOBS - 1), known, 1, OP_SUM, LANE_32);
          m.add_op(ACT_RESEND, 1'b0, s, 1'(v), 0, $urandom_range(0, 1), 0);
          versions++;
        end
      end
    end
    $display("tb_reduce_accum: read back %0d slot versions", versions);
    wait_idle();
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One op of each kind, with gaps
  task automatic test_basic();
    $display("tb_reduce_accum: one op of each kind");
    m.configure_slot(5, 2, 3, 3, OP_SUM, LANE_16);
    m.add_op(ACT_STORE, 1'b0, 5, 1'b0, 0, 0, STYLE_RANDOM);
    m.add_op(ACT_ADD, 1'b0, 5, 1'b0, 1, 10, STYLE_RANDOM);
    m.add_op(ACT_ADD, 1'b1, 5, 1'b0, 2, 10, STYLE_RANDOM);
    m.add_op(ACT_RESEND, 1'b0, 5, 1'b0, 1, 10, STYLE_RANDOM);
    m.add_op(ACT_DROP, 1'b0, 5, 1'b0, 2, 10, STYLE_RANDOM);
    m.configure_slot(9, 6, 2, 1, OP_MAX_S, LANE_8);
    m.add_op(ACT_STORE, 1'b1, 9, 1'b1, 0, 10, STYLE_LIMITS);
    wait_idle();

    // SUM_SAT of near-full lanes clamps every lane of every beat
    $display("tb_reduce_accum: SUM_SAT that clamps, and one that does not");
    m.configure_slot(12, 4, 4, 2, OP_SUM_SAT, LANE_32);
    m.fill_value = 32'hFFFF_FFF0;
    m.add_op(ACT_STORE, 1'b0, 12, 1'b1, 0, 10, STYLE_FILL);
    m.fill_value = 32'h0000_0010;
    m.add_op(ACT_ADD, 1'b1, 12, 1'b1, 1, 10, STYLE_FILL);
    m.fill_value = 32'h0000_000F;
    m.add_op(ACT_STORE, 1'b0, 12, 1'b0, 0, 10, STYLE_FILL);
    m.fill_value = 32'hFFFF_FFF0;
    m.add_op(ACT_ADD, 1'b0, 12, 1'b0, 1, 10, STYLE_FILL);
    m.add_op(ACT_RESEND, 1'b0, 12, 1'b0, 1, 10, STYLE_RANDOM);
    wait_idle();
    m.check(m.sat_q.size() == 0 && m.cover_clamp_ops == 1, $sformatf(
            "basic: %0d clamping ops, expected exactly one", m.cover_clamp_ops));
  endtask

  // Back-to-back ADDs on one slot version, and on both versions in turn, at every P
  task automatic test_b2b();
    for (int beats = 1; beats <= MAX_BEATS; beats++) begin
      int start;
      start = m.checks;
      for (int code = 0; code < NUM_OPS; code++) begin
        for (int width = 0; width < NUM_LANES; width++) begin
          int slot_index;
          int style;
          slot_index = (beats * 7 + code * 3 + width) % SLOTS;
          style = (code == int'(OP_SUM_SAT)) ? STYLE_HALF : $urandom_range(0, 3);
          m.configure_slot(slot_index, (beats + code) % JOBS, beats, 6, op_e'(code),
                           lane_e'(width));
          m.chunk_ops(slot_index, 1'b0, 5, 0, style);
          m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 3, 0, style);

          // Two chunks on the versions of one slot, interleaved op by op
          m.add_op(ACT_STORE, 1'b0, slot_index, 1'b1, 0, 0, style);
          m.add_op(ACT_STORE, 1'b0, slot_index, 1'b0, 0, 0, style);
          for (int k = 1; k <= 4; k++) begin
            m.add_op(ACT_ADD, k == 4, slot_index, 1'b1, k, 0, style);
            m.add_op(ACT_ADD, k == 4, slot_index, 1'b0, k, 0, style);
          end
          m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b1, 2, 0, style);
        end
      end
      wait_idle();
      $display("tb_reduce_accum: back-to-back ADDs at P=%0d, %0d checks, %0d errors so far", beats,
               m.checks - start, m.errors);
    end
  endtask

  // RESEND right behind the op that completes the chunk
  task automatic test_resend_in_flight();
    for (int beats = 1; beats <= MAX_BEATS; beats++) begin
      int start;
      start = m.checks;
      for (int code = 0; code < NUM_OPS; code++) begin
        int slot_index;
        int style;
        slot_index = (beats * 5 + code) % SLOTS;
        style = $urandom_range(0, 3);
        m.configure_slot(slot_index, code, beats, 2, op_e'(code), lane_e'($urandom_range(0, 2)));

        // ADD that completes, then RESENDs of it at once
        m.chunk_ops(slot_index, 1'b0, 1, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 0, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 1, 0, style);

        // Completing ADD on the other version between a RESEND and its version's next chunk
        m.chunk_ops(slot_index, 1'b1, 1, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b1, 1, 0, style);
        m.chunk_ops(slot_index, 1'b0, 1, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 0, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b1, 0, 0, style);

        // ADD without result right before a RESEND of the other version
        m.add_op(ACT_STORE, 1'b0, slot_index, 1'b1, 0, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 1, 0, style);
        m.add_op(ACT_ADD, 1'b1, slot_index, 1'b1, 1, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b1, 0, 0, style);

        // N = 1: STORE with result, then its RESEND
        m.configure_slot(slot_index, code, beats, 1, op_e'(code), lane_e'($urandom_range(0, 2)));
        m.add_op(ACT_STORE, 1'b1, slot_index, 1'b0, 0, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 0, 0, style);
        m.add_op(ACT_STORE, 1'b1, slot_index, 1'b0, 0, 0, style);
        m.add_op(ACT_DROP, 1'b0, slot_index, 1'b0, 0, 0, style);
        m.add_op(ACT_RESEND, 1'b0, slot_index, 1'b0, 0, 0, style);
      end
      wait_idle();
      $display("tb_reduce_accum: RESEND in flight at P=%0d, %0d checks, %0d errors so far", beats,
               m.checks - start, m.errors);
    end
  endtask

  task automatic test_random();
    for (int part = 0; part < 4; part++) begin
      m.random_stream(RANDOM_OPS / 4, 1, MAX_BEATS, 1'b1, 1'b1);
      wait_idle();
      m.report_progress($sformatf("random part %0d", part));
    end
    m.check_coverage();

    // Judge the bank traffic against its floors
    $display("tb_reduce_accum: %0d slot groups, %0d of them bank groups", m.groups_drawn,
             m.bank_groups);
    m.count_bank_traffic();
    m.check(m.near_reads >= NEAR_READ_FLOOR, $sformatf(
            "bank traffic: %0d reads close behind a write of another row of their bank, floor %0d",
            m.near_reads, NEAR_READ_FLOOR));
    m.check(m.queued_reads >= QUEUED_READ_FLOOR, $sformatf(
            "bank traffic: %0d reads while a write of another row of their bank was queued, floor %0d",
            m.queued_reads, QUEUED_READ_FLOOR));
    $display("tb_reduce_accum: bank traffic floors %0d close behind a write, %0d queued",
             NEAR_READ_FLOOR, QUEUED_READ_FLOOR);
  endtask

  task automatic test_credit_stall();
    for (int part = 0; part < 4; part++) begin
      m.random_stream(STALL_OPS / 4, 1, MAX_BEATS, part[0]);
      wait_idle();
      m.report_progress($sformatf("credit stalls part %0d", part));
    end
  endtask

  // P=1 parts on slots of two banks, queued behind a RESULT that waits for a credit. Once the
  // credits return, the queue holds a beat of each bank when the last part reads the bank of
  // the older entry while W pushes a beat of the other bank, so R must hold for a cycle there.
  task automatic two_bank_queue_run(input int shift, input int base, input bit version);
    int     order      [TWO_BANK_PARTS] = '{0, 4, 8, 12, 1, 5, 9, 16};
    int     slots      [TWO_BANK_PARTS];
    int     filler_slot;
    int     stall_slot;
    int     stall_op;
    int     first_part;
    longint let_go;
    string  slot_list;
    string  spacing_list;

    // Configure one job on the parts' slots and a second for the RESULTs
    slot_list = "";
    foreach (order[i]) begin
      slots[i] = base + shift + order[i];
      slot_list = {slot_list, $sformatf(" %0d", slots[i])};
      m.configure_slot(slots[i], 1 + shift, 1, 3, op_e'((shift + i) % NUM_OPS),
                       lane_e'(i % NUM_LANES));
      m.cfg_base[slots[i]] = base;
    end
    filler_slot = TWO_BANK_FILLER_SLOT;
    stall_slot  = TWO_BANK_STALL_SLOT + (shift + 2) % BANKS;
    m.configure_slot(filler_slot, 6, OUT_FIFO_DEPTH - 1, 1, OP_SUM, LANE_32);
    m.configure_slot(stall_slot, 6, 1, 1, OP_MAX_U, LANE_16);
    $display("tb_reduce_accum: two-bank queue, slots%s v%0d", slot_list, version);

    // Store the first part of every chunk
    foreach (slots[i]) begin
      m.add_op(ACT_STORE, 1'b0, slots[i], version, 0, 0, STYLE_RANDOM);
    end
    wait_idle();

    // Fill the egress, then stop at a RESULT with the parts queued behind it. The stalled
    // RESULT lies in a bank that the parts do not use, so its write cannot shift their timing.
    m.credits_held = 1'b1;
    m.add_op(ACT_STORE, 1'b1, filler_slot, 1'b0, 0, 0, STYLE_RANDOM);
    stall_op = m.all_ops.size();
    m.add_op(ACT_STORE, 1'b1, stall_slot, 1'b0, 0, 0, STYLE_RANDOM);
    first_part = m.all_ops.size();
    foreach (slots[i]) begin
      m.add_op(ACT_ADD, 1'b0, slots[i], version, 1, 0, STYLE_RANDOM);
    end
    while (!m.all_ops[stall_op-1].released || m.cycle - m.last_progress < BACKLOG_QUIET) begin
      @(posedge clk);
    end

    // Return the credits and let the parts run
    let_go = m.cycle;
    m.credits_held = 1'b0;
    wait_idle();
    m.check(m.all_ops[stall_op].release_cycle > let_go, $sformatf(
            "two-bank queue: %s was released before the credits returned", m.op_text(
            m.all_ops[stall_op])));

    // Back to back up to the last part, which R holds for one cycle
    spacing_list = "";
    for (int i = 1; i < TWO_BANK_PARTS; i++) begin
      op_item item;
      longint spacing;
      int     expected;
      item = m.all_ops[first_part+i];
      spacing = item.release_cycle - m.all_ops[first_part+i-1].release_cycle;
      expected = (i == TWO_BANK_PARTS - 1) ? 2 : 1;
      spacing_list = {spacing_list, $sformatf(" %0d", spacing)};
      m.check(spacing == expected, $sformatf(
              "two-bank queue: %s released %0d cycles after the part before it, expected %0d",
              m.op_text(item), spacing, expected));
    end
    $display("tb_reduce_accum: two-bank queue, release spacing of the parts:%s", spacing_list);

    // Complete every chunk so that each RESULT is compared with the model
    foreach (slots[i]) begin
      m.add_op(ACT_ADD, 1'b1, slots[i], version, 2, 0, STYLE_RANDOM);
    end
    wait_idle();
    m.report_progress($sformatf("two-bank queue, shift %0d v%0d", shift, version));
  endtask

  // Every shift of the two banks, on two sets of rows
  task automatic test_two_bank_queue();
    for (int half = 0; half < 2; half++) begin
      for (int shift = 0; shift < BANKS; shift++) begin
        two_bank_queue_run(shift, half * SLOTS / 2, 1'(half));
      end
    end
  endtask

  // Two slots one bank apart, N workers' parts on them strictly in turn or in random order
  task automatic same_bank_stream(input bit shuffled);
    int low_slot;
    low_slot = 20;
    for (int i = 0; i < 2; i++) begin
      m.configure_slot(low_slot + BANKS * i, 3 + i, 1, RATE_WORKERS, op_e'(2 * i), lane_e'(i + 1));
    end
    for (int k = 0; k < RATE_SAME_BANK_CHUNKS; k++) begin
      int rank[2];
      rank = '{0, 0};
      while (rank[0] < RATE_WORKERS || rank[1] < RATE_WORKERS) begin
        int i;
        if (shuffled) begin
          i = (rank[0] == RATE_WORKERS) ? 1 : (rank[1] == RATE_WORKERS) ? 0 : $urandom_range(0, 1);
        end else begin
          i = (rank[0] > rank[1]) ? 1 : 0;
        end
        m.add_op(rank[i] == 0 ? ACT_STORE : ACT_ADD, rank[i] == RATE_WORKERS - 1,
                 low_slot + BANKS * i, 1'(k), rank[i], 0, STYLE_RANDOM);
        rank[i]++;
      end
    end
  endtask

  // N workers' P=1 parts of consecutive slots, queued behind withheld credits, then let go.
  // In skewed order worker r sends slot t - r in round t, so parts back to back lie on
  // consecutive slots. Otherwise every part of a chunk comes before the next chunk.
  task automatic backlog_stream(input bit skewed, output longint let_go);
    int first_op;
    int first_slot;
    int chunks;
    first_op = m.all_ops.size();
    first_slot = 16;
    chunks = RATE_BACKLOG_CHUNKS;
    for (int c = 0; c < chunks; c++) begin
      m.configure_slot(first_slot + c, c % JOBS, 1, RATE_WORKERS, op_e'(c % NUM_OPS),
                       lane_e'(c % NUM_LANES));
    end

    // Queue the whole stream with no credit coming back
    m.credits_held = 1'b1;
    for (int t = 0; t < (skewed ? chunks + RATE_WORKERS - 1 : chunks * RATE_WORKERS); t++) begin
      for (int r = 0; r < (skewed ? RATE_WORKERS : 1); r++) begin
        int chunk;
        int rank;
        chunk = skewed ? t - r : t / RATE_WORKERS;
        rank  = skewed ? r : t % RATE_WORKERS;
        if (chunk >= 0 && chunk < chunks) begin
          m.add_op(rank == 0 ? ACT_STORE : ACT_ADD, rank == RATE_WORKERS - 1, first_slot + chunk,
                   1'b0, rank, 0, STYLE_RANDOM);
        end
      end
    end

    // Let the credits go once the unit has started and then stopped at a RESULT
    while (!m.all_ops[first_op].accepted || m.cycle - m.last_progress < BACKLOG_QUIET) begin
      @(posedge clk);
    end
    let_go = m.cycle;
    m.credits_held = 1'b0;
  endtask

  // P=1 parts in turn on slots of one bank, each slot on its own rows. Every ADD reads and
  // writes the one single-port bank, so the stream cannot run at one slot a cycle.
  task automatic one_bank_stream(output string name);
    string slot_list;
    slot_list = "";
    for (int i = 0; i < RATE_ONE_BANK_SLOTS; i++) begin
      int slot_index;
      slot_index = RATE_ONE_BANK_FIRST + BANKS * i;
      if (i == RATE_ONE_BANK_SLOTS - 1) begin
        slot_list = {slot_list, " and "};
      end else if (i > 0) begin
        slot_list = {slot_list, ", "};
      end
      slot_list = {slot_list, $sformatf("%0d", slot_index)};
      m.configure_slot(slot_index, 4 + i, 1, RATE_WORKERS, op_e'(i % NUM_OPS),
                       lane_e'(i % NUM_LANES));
    end
    for (int k = 0; k < RATE_ONE_BANK_CHUNKS; k++) begin
      for (int rank = 0; rank < RATE_WORKERS; rank++) begin
        for (int i = 0; i < RATE_ONE_BANK_SLOTS; i++) begin
          m.add_op(rank == 0 ? ACT_STORE : ACT_ADD, rank == RATE_WORKERS - 1,
                   RATE_ONE_BANK_FIRST + BANKS * i, 1'(k), rank, 0, STYLE_RANDOM);
        end
      end
    end
    name = $sformatf("P=1 slots %s in turn", slot_list);
  endtask

  // Parts on consecutive slots, each round of ranks over both versions of every slot. At
  // P=3 and 7 the last two writes of an op meet the first two reads of the next op in their
  // banks, and at P=2 and 6 the same happens behind a RESULT header.
  task automatic consecutive_stream(input int beats, input bit results, output string name);
    int workers;
    int rounds;
    workers = results ? 2 : RATE_WORKERS;
    rounds  = results ? 3 : 1;
    for (int c = 0; c < RATE_CONSECUTIVE_SLOTS; c++) begin
      m.configure_slot(RATE_CONSECUTIVE_FIRST + c, c % JOBS, beats, workers, op_e'(c % NUM_OPS),
                       lane_e'((c + beats) % NUM_LANES));
    end
    for (int k = 0; k < rounds; k++) begin
      for (int rank = 0; rank < workers; rank++) begin
        for (int v = 0; v < 2; v++) begin
          for (int c = 0; c < RATE_CONSECUTIVE_SLOTS; c++) begin
            m.add_op(rank == 0 ? ACT_STORE : ACT_ADD, rank == workers - 1,
                     RATE_CONSECUTIVE_FIRST + c, 1'(v), rank, 0, STYLE_RANDOM);
          end
        end
      end
    end
    name = $sformatf("P=%0d slots %0d to %0d in turn, N=%0d", beats, RATE_CONSECUTIVE_FIRST,
                     RATE_CONSECUTIVE_FIRST + RATE_CONSECUTIVE_SLOTS - 1, workers);
    if (results) begin
      name = {name, ", RESULT on every ADD"};
    end
  endtask

  // Streams with ops always offered, credits back at once unless held for a backlog
  task automatic test_rate();
    int     first_op[$];
    int     last_op [$];
    string  names   [$];
    int     kinds   [$];
    longint let_go  [$];
    int     latency;
    int     bad_streams;
    int     judged;

    // A lone op gives the latency, then for each P a random stream and a second stream
    for (int stream = 0; stream <= 2 * MAX_BEATS + 1; stream++) begin
      int beats;
      beats = (stream + 1) / 2;
      wait_idle();
      first_op.push_back(m.all_ops.size());
      kinds.push_back(STREAM_FULL);
      let_go.push_back(-1);
      if (stream == 0) begin
        m.configure_slot(0, 0, 1, 2, OP_SUM, LANE_8);
        m.add_op(ACT_STORE, 1'b0, 0, 1'b0, 0, 0, STYLE_RANDOM);
        names.push_back("lone STORE");
      end else if (stream > 2 * MAX_BEATS) begin
        m.random_stream(RATE_MIXED_OPS, 1, MAX_BEATS, 1'b0);
        names.push_back("mixed P");
      end else if (stream % 2 == 1) begin
        m.random_stream(RATE_STREAM_OPS, beats, beats, 1'b0);
        names.push_back($sformatf("P=%0d", beats));
      end else if (beats == 1) begin
        // Strictly in turn, each ADD reads the row written two slots earlier, which the bypass
        // supplies, and the stream runs at one slot a cycle with either bank map
        same_bank_stream(1'b0);
        names.push_back("P=1 slots s and s+4 in turn");
      end else begin
        // ADDs without result on one version, then on both versions in turn
        m.configure_slot(beats, beats % JOBS, beats, 8, op_e'(beats % NUM_OPS),
                         lane_e'(beats % NUM_LANES));
        m.chunk_ops(beats, 1'b0, 7, 0, STYLE_RANDOM);
        m.add_op(ACT_STORE, 1'b0, beats, 1'b1, 0, 0, STYLE_RANDOM);
        m.add_op(ACT_STORE, 1'b0, beats, 1'b0, 0, 0, STYLE_RANDOM);
        for (int k = 1; k < 8; k++) begin
          m.add_op(ACT_ADD, k == 7, beats, 1'b1, k, 0, STYLE_RANDOM);
          m.add_op(ACT_ADD, k == 7, beats, 1'b0, k, 0, STYLE_RANDOM);
        end

        // Then mostly ADDs without result spread over four more slots
        for (int i = 1; i <= 4; i++) begin
          m.configure_slot(beats + 8 * i, i, beats, 8, op_e'(i), lane_e'(i % NUM_LANES));
        end
        for (int k = 0; k < RATE_CHAIN_OPS; k++) begin
          m.protocol_op(beats + 8 * $urandom_range(1, 4), 1'($urandom_range(0, 1)), 0);
        end
        names.push_back($sformatf("P=%0d ADD chain", beats));
      end
      last_op.push_back(m.all_ops.size() - 1);
    end

    // The same bank in random order conflicts and is only measured (0.9 slots a cycle)
    wait_idle();
    first_op.push_back(m.all_ops.size());
    same_bank_stream(1'b1);
    last_op.push_back(m.all_ops.size() - 1);
    kinds.push_back(STREAM_FIGURE);
    let_go.push_back(-1);
    names.push_back("P=1 slots s and s+4 in random order");

    // P=1 on four slots of one bank in turn is only measured
    begin
      string name;
      wait_idle();
      first_op.push_back(m.all_ops.size());
      one_bank_stream(name);
      last_op.push_back(m.all_ops.size() - 1);
      kinds.push_back(STREAM_FIGURE);
      let_go.push_back(-1);
      names.push_back(name);
    end

    // Consecutive slots where an op boundary meets a bank, without and with RESULT headers
    foreach (RATE_BOUNDARY_BEATS[j]) begin
      for (int results = 0; results < 2; results++) begin
        string name;
        wait_idle();
        first_op.push_back(m.all_ops.size());
        consecutive_stream(RATE_BOUNDARY_BEATS[j], 1'(results), name);
        last_op.push_back(m.all_ops.size() - 1);
        kinds.push_back(STREAM_FULL);
        let_go.push_back(-1);
        names.push_back(name);
      end
    end

    // Backlogs of P=1 parts behind a credit stall, chunk by chunk and with workers a slot apart
    for (int skewed = 0; skewed < 2; skewed++) begin
      longint released;
      string  order;
      if (skewed != 0) begin
        order = "workers a slot apart";
      end else begin
        order = "chunk by chunk";
      end
      wait_idle();
      first_op.push_back(m.all_ops.size());
      backlog_stream(1'(skewed), released);
      last_op.push_back(m.all_ops.size() - 1);
      kinds.push_back(STREAM_DRAIN);
      let_go.push_back(released);
      names.push_back($sformatf("P=1 N=%0d backlog, %s", RATE_WORKERS, order));
    end
    wait_idle();

    // Each stream's slots against its cycles, and each op's release against the one before
    latency = 0;
    bad_streams = 0;
    judged = 0;
    foreach (first_op[i]) begin
      longint slots;
      longint took;
      longint offset;
      int     first;
      int     slips;
      string  verdict;

      // A backlog is timed from the release of the credits, over the ops still waiting then
      first = first_op[i];
      if (kinds[i] == STREAM_DRAIN) begin
        while (first < last_op[i] && m.all_ops[first].release_cycle < let_go[i]) begin
          first++;
        end
        m.check(m.all_ops[first].sends, $sformatf(
                "rate %s: %s heads the backlog but sends nothing", names[i], m.op_text(
                m.all_ops[first])));
        m.check(2 * (last_op[i] - first + 1) > last_op[i] - first_op[i] + 1, $sformatf(
                "rate %s: only %0d of %0d ops waited behind the stall", names[i],
                last_op[i] - first + 1, last_op[i] - first_op[i] + 1));
      end

      slots = 0;
      slips = 0;
      for (int k = first; k <= last_op[i]; k++) begin
        longint spacing;
        slots += m.all_ops[k].slots;
        if (k == first) begin
          continue;
        end
        spacing = m.all_ops[k].release_cycle - m.all_ops[k-1].release_cycle;
        if (spacing != m.all_ops[k].slots) begin
          slips++;
          if (slips <= 4) begin
            $display("tb_reduce_accum: %s: %s released %0d cycles after %s, for %0d slots",
                     names[i], m.op_text(m.all_ops[k]), spacing, m.op_text(m.all_ops[k-1]),
                     m.all_ops[k].slots);
          end
        end
      end

      if (kinds[i] == STREAM_DRAIN) begin
        took   = m.all_ops[last_op[i]].release_cycle - let_go[i];
        offset = m.all_ops[first].release_cycle - let_go[i] - m.all_ops[first].slots;
      end else begin
        took = m.all_ops[last_op[i]].release_cycle - m.all_ops[first].offer_cycle;
        if (i == 0) begin
          latency = int'(took - slots);
        end
        offset = latency;
      end

      // Full-rate streams fail on any cycle past their slots, and the figure is printed only
      verdict = "";
      if (kinds[i] != STREAM_FIGURE && i > 0) begin
        judged++;
        m.checks++;
        if ((kinds[i] == STREAM_FULL && took - slots != latency) ||
            (kinds[i] == STREAM_DRAIN && slips != 0)) begin
          bad_streams++;
          verdict = ", below one slot a cycle";
        end
      end else if (kinds[i] == STREAM_FIGURE) begin
        verdict = ", measured only";
      end
      $display(
          "tb_reduce_accum: rate %s: %0d ops, %0d slots, %0d cycles, rate %.3f slots a cycle, %s %0d, %0d slips%s",
          names[i], last_op[i] - first + 1, slots, took - offset,
          real'(slots) / real'(took - offset), kinds[i] == STREAM_DRAIN ? "restart" : "latency",
          offset, slips, verdict);
    end
    $display("tb_reduce_accum: rate latency %0d cycles, %0d of %0d judged streams below one slot a cycle",
             latency, bad_streams, judged);
    m.check(bad_streams == 0, $sformatf(
            "rate: %0d streams below one slot a cycle", bad_streams));
  endtask

  function automatic int check_floor();
    case (m.test_name)
      "basic": return 40;
      "b2b": return 20000;
      "resend_in_flight": return 10000;
      "credit_stall": return 20000;
      "random": return 50000;
      "rate": return 10000;
      "two_bank_queue": return 1400;
      default: return 1;
    endcase
  endfunction

  task automatic finish_test(input bit completed);
    int floor;
    floor = check_floor();
    $display("tb_reduce_accum: %0d clamping ops, %0d clamped beats, %0d saturate events",
             m.cover_clamp_ops, m.clamp_beats_total, m.sat_events_total);
    $display("tb_reduce_accum: %0d ops, %0d checks (floor %0d), %0d errors, %0d cycles",
             m.all_ops.size(), m.checks, floor, m.errors, m.cycle);
    if (completed && m.errors == 0 && m.checks >= floor) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks, floor %0d", m.errors, m.checks, floor);
    end
    $finish;
  endtask

  initial begin
    string credit_name;
    void'($value$plusargs("test=%s", m.test_name));
    credit_name = "random";
    void'($value$plusargs("credit=%s", credit_name));
    case (credit_name)
      "at_once": m.credit_mode = CREDIT_AT_ONCE;
      "stall":   m.credit_mode = CREDIT_STALL;
      default:   m.credit_mode = CREDIT_RANDOM;
    endcase
    $display("tb_reduce_accum: test %s, credits %s", m.test_name, credit_name);

    // Start with empty buffer rows and no known chunk data
    foreach (m.buffer_owner[i]) begin
      m.buffer_owner[i] = -1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      for (int v = 0; v < 2; v++) begin
        for (int b = 0; b < MAX_BEATS; b++) begin
          m.store_known[s][v][b] = 1'b0;
        end
      end
    end
    reset_unit();

    case (m.test_name)
      "basic": test_basic();
      "b2b": test_b2b();
      "resend_in_flight": test_resend_in_flight();
      "credit_stall": test_credit_stall();
      "random": test_random();
      "rate": test_rate();
      "two_bank_queue": test_two_bank_queue();
      default: m.fail($sformatf("unknown test %s", m.test_name));
    endcase
    read_back();
    finish_test(1'b1);
  end

endmodule
