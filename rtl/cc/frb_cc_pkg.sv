// Congestion-control engine types

package frb_cc_pkg;

  // Sizes
  localparam int FLOWS = 64;
  localparam int FLOW_W = 6;
  localparam int PATHS = 4;
  localparam int PATH_W = 2;
  localparam int PATHS_W = 3;
  localparam int TIME_W = 32;
  localparam int RATE_W = 20;
  localparam int RATE_FRAC = 12;
  localparam int SUM_W = RATE_W + 2;
  localparam int TOKEN_W = 29;
  localparam int ALPHA_W = 17;
  localparam int STEP_W = 4;
  localparam int HOLD_W = 8;
  localparam int BYTES_W = 26;
  localparam int MSS_W = 14;
  localparam int UNSENT_W = 32;
  localparam int SEQ_W = 32;
  localparam int BURST_W = 16;
  localparam int PERIOD_W = 5;
  localparam int SHIFT_W = 4;
  localparam int BYTE_SHIFT_W = 5;
  localparam int RECIP_W = 16;
  localparam int RECIP_EXP_W = 5;

  // The stored refill time covers twice the longest period
  localparam int STAMP_W = 18;

  // Eligibility waits are clamped to this many cycles and retried
  localparam int WAIT_W = 12;

  // Ranges of the fields
  localparam int MSS_MIN = 64;
  localparam int MSS_MAX = 9216;
  localparam int PERIOD_MIN = 10;
  localparam int PERIOD_MAX = 17;
  localparam int BURST_MIN = 64;
  localparam int ALPHA_SHIFT_MIN = 1;
  localparam int ALPHA_SHIFT_MAX = 10;
  localparam int RECOVERY_MIN = 1;
  localparam int RECOVERY_MAX = 14;
  localparam int BYTE_SHIFT_MIN = 6;
  localparam int BYTE_SHIFT_MAX = 24;
  localparam int HOLD_MIN = 1;
  localparam logic [ALPHA_W-1:0] ALPHA_ONE = 17'h10000;
  localparam logic [STEP_W-1:0] STEP_MAX = '1;
  localparam logic [BYTES_W-1:0] BYTES_MAX = '1;

  // Ordering windows of the interface
  localparam int DB_WINDOW = 8;
  localparam int FB_LEAD = 2;
  localparam int DISABLE_WINDOW = 3;

  // New events of a flow stay out of the pipeline this many cycles before
  // its tick, so the tick finds the flow free
  localparam int TICK_LEAD = 6;

  // Cycles from a path entering the rate datapath to its result
  localparam int RATE_LATENCY = 3;

  // Queues
  localparam int DB_QUEUE_DEPTH = 4;
  localparam int DB_DROPS_W = $clog2(DB_QUEUE_DEPTH + 1);
  localparam int GRANT_FIFO_DEPTH = 8;
  localparam int CREDIT_W = $clog2(GRANT_FIFO_DEPTH + 1);

  // Stream fields
  localparam int DB_W = 64;
  localparam int FB_W = 16;
  localparam int GR_W = 128;
  localparam int DB_FLOW_LSB = 0;
  localparam int DB_BYTES_LSB = 32;
  localparam int FB_FLOW_LSB = 0;
  localparam int FB_PATH_LSB = 8;
  localparam int FB_KIND_LSB = 12;
  localparam int GR_FLOW_LSB = 0;
  localparam int GR_PATH_LSB = 8;
  localparam int GR_LENGTH_LSB = 16;
  localparam int GR_SEQUENCE_LSB = 32;
  localparam int GR_TIME_LSB = 64;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_TIME = 12'h004;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] REG_CNT_DOORBELLS = 12'h010;
  localparam logic [11:0] REG_CNT_DOORBELL_DROPS = 12'h014;
  localparam logic [11:0] REG_CNT_GRANTS = 12'h018;
  localparam logic [11:0] REG_CNT_GRANTED_BYTES = 12'h01C;
  localparam logic [11:0] REG_CNT_CNPS = 12'h020;
  localparam logic [11:0] REG_CNT_LOSSES = 12'h024;
  localparam logic [11:0] REG_CNT_TIMEOUTS = 12'h028;
  localparam logic [11:0] REG_CNT_FEEDBACK_DROPS = 12'h02C;
  localparam logic [11:0] REG_CNT_CUTS = 12'h030;
  localparam logic [11:0] REG_CNT_PATHS_DOWN = 12'h034;
  localparam logic [11:0] REG_PERIOD = 12'h040;
  localparam logic [11:0] REG_RATE_MIN = 12'h044;
  localparam logic [11:0] REG_LINE_RATE = 12'h048;
  localparam logic [11:0] REG_BURST = 12'h04C;
  localparam logic [11:0] REG_RATE_AI = 12'h050;
  localparam logic [11:0] REG_RATE_HAI = 12'h054;
  localparam logic [11:0] REG_RATE_INIT = 12'h058;
  localparam logic [11:0] REG_ALPHA_SHIFT = 12'h05C;
  localparam logic [11:0] REG_RECOVERY_STEPS = 12'h060;
  localparam logic [11:0] REG_BYTE_SHIFT = 12'h064;
  localparam logic [11:0] REG_HOLD_TICKS = 12'h068;
  localparam logic [11:0] REG_STATE_SELECT = 12'h080;
  localparam logic [11:0] REG_STATE_UNSENT = 12'h084;
  localparam logic [11:0] REG_STATE_SEQUENCE = 12'h088;
  localparam logic [11:0] REG_STATE_RATE_CURRENT = 12'h08C;
  localparam logic [11:0] REG_STATE_RATE_TARGET = 12'h090;
  localparam logic [11:0] REG_STATE_ALPHA = 12'h094;
  localparam logic [11:0] REG_STATE_TOKENS = 12'h098;
  localparam logic [11:0] REG_STATE_PATH = 12'h09C;
  localparam logic [11:0] REG_STATE_BYTES = 12'h0A0;
  localparam logic [11:0] REG_FLOW_BASE = 12'h400;
  localparam int REG_FLOW_STRIDE = 16;
  localparam logic [3:0] REG_FLOW_CONFIG = 4'h0;
  localparam logic [3:0] REG_FLOW_MAX_RATE = 4'h4;
  localparam logic [3:0] REG_FLOW_CONTROL = 4'h8;
  localparam logic [3:0] REG_FLOW_STATUS = 4'hC;
  localparam logic [31:0] ID_VALUE = 32'h4652_4301;

  // Register fields
  localparam int CONFIG_PATHS_LSB = 0;
  localparam int CONFIG_FIXED_BIT = 4;
  localparam int CONFIG_MSS_LSB = 16;
  localparam int STATUS_ENABLED_BIT = 0;
  localparam int STATUS_BUSY_BIT = 1;
  localparam int STATUS_PATHS_UP_LSB = 8;
  localparam int SELECT_FLOW_LSB = 0;
  localparam int SELECT_PATH_LSB = 8;
  localparam int STATE_PATH_UP_BIT = 0;
  localparam int STATE_PATH_HOLD_LSB = 8;
  localparam int STATE_PATH_I_LSB = 16;
  localparam int STATE_PATH_J_LSB = 20;

  // Reset values
  localparam logic [PERIOD_W-1:0] PERIOD_RESET = 5'd12;
  localparam logic [RATE_W-1:0] RATE_MIN_RESET = 20'h00100;
  localparam logic [RATE_W-1:0] LINE_RATE_RESET = 20'hFFFFF;
  localparam logic [BURST_W-1:0] BURST_RESET = 16'h4000;
  localparam logic [RATE_W-1:0] RATE_AI_RESET = 20'h00400;
  localparam logic [RATE_W-1:0] RATE_HAI_RESET = 20'h02000;
  localparam logic [RATE_W-1:0] RATE_INIT_RESET = 20'hFFFFF;
  localparam logic [SHIFT_W-1:0] ALPHA_SHIFT_RESET = 4'd4;
  localparam logic [STEP_W-1:0] RECOVERY_RESET = 4'd5;
  localparam logic [BYTE_SHIFT_W-1:0] BYTE_SHIFT_RESET = 5'd17;
  localparam logic [HOLD_W-1:0] HOLD_RESET = 8'd4;
  localparam logic [PATHS_W-1:0] CONFIG_PATHS_RESET = 3'd1;
  localparam logic [MSS_W-1:0] CONFIG_MSS_RESET = 14'd1024;
  localparam logic [RATE_W-1:0] MAX_RATE_RESET = 20'hFFFFF;

  // Interrupt causes
  localparam int IRQ_DOORBELL_DROP = 0;
  localparam int IRQ_FEEDBACK_DROP = 1;
  localparam int IRQ_PATH_DOWN = 2;
  localparam int IRQ_W = 3;

  typedef enum logic [1:0] {
    KIND_NONE    = 2'd0,
    KIND_CNP     = 2'd1,
    KIND_LOSS    = 2'd2,
    KIND_TIMEOUT = 2'd3
  } kind_e;

  // Stream payloads
  typedef struct packed {
    logic [FLOW_W-1:0]   flow;
    logic [UNSENT_W-1:0] bytes;
  } doorbell_t;

  typedef struct packed {
    logic [MSS_W-1:0]  length;
    logic [SEQ_W-1:0] byte_sequence;
    logic [TIME_W-1:0] time_stamp;
    logic [FLOW_W-1:0] flow;
    logic [PATH_W-1:0] path;
  } grant_t;

  // Global parameters
  typedef struct packed {
    logic [PERIOD_W-1:0]     period;
    logic [RATE_W-1:0]       rate_min;
    logic [RATE_W-1:0]       line_rate;
    logic [BURST_W-1:0]      burst;
    logic [RATE_W-1:0]       rate_ai;
    logic [RATE_W-1:0]       rate_hai;
    logic [RATE_W-1:0]       rate_init;
    logic [SHIFT_W-1:0]      alpha_shift;
    logic [STEP_W-1:0]       recovery_steps;
    logic [BYTE_SHIFT_W-1:0] byte_shift;
    logic [HOLD_W-1:0]       hold_ticks;
  } params_t;

  // Flow configuration, written only while the flow is disabled and idle
  typedef struct packed {
    logic [PATHS_W-1:0] paths;
    logic               fixed;
    logic [MSS_W-1:0]   mss;
    logic [RATE_W-1:0]  max_rate;
  } flow_config_t;

  // Rate state of one path, changed only by ticks and enables
  typedef struct packed {
    logic                   up;
    logic [HOLD_W-1:0]      hold;
    logic [RATE_W-1:0]      rate_current;
    logic [RATE_W-1:0]      rate_target;
    logic [ALPHA_W-1:0]     alpha;
    logic [STEP_W-1:0]      step_i;
    logic [STEP_W-1:0]      step_j;
    logic [RECIP_W-1:0]     recip;
    logic [RECIP_EXP_W-1:0] recip_exp;
  } path_rate_t;

  // Pacing state of one path, changed by every grant
  typedef struct packed {
    logic signed [TOKEN_W-1:0] tokens;
    logic [BYTES_W-1:0]        bytes;
  } path_pace_t;

  // Pacing state of a flow
  typedef struct packed {
    logic [UNSENT_W-1:0] unsent;
    logic [SEQ_W-1:0] byte_sequence;
    logic [STAMP_W-1:0]  stamp;
  } flow_pace_t;

  // Rotation of the coupled limit's first path, from the tick's period number
  typedef struct packed {
    logic [1:0] period_mod3;
    logic [1:0] period_mod4;
  } rotation_t;

  // Register accesses that go through the event pipeline
  typedef enum logic [2:0] {
    ACCESS_READ_CONFIG  = 3'd0,
    ACCESS_WRITE_CONFIG = 3'd1,
    ACCESS_READ_MAX     = 3'd2,
    ACCESS_WRITE_MAX    = 3'd3,
    ACCESS_ENABLE       = 3'd4,
    ACCESS_READ_STATUS  = 3'd5,
    ACCESS_READ_STATE   = 3'd6
  } access_e;

  typedef enum logic [2:0] {
    STATE_UNSENT       = 3'd0,
    STATE_SEQUENCE     = 3'd1,
    STATE_RATE_CURRENT = 3'd2,
    STATE_RATE_TARGET  = 3'd3,
    STATE_ALPHA        = 3'd4,
    STATE_TOKENS       = 3'd5,
    STATE_PATH         = 3'd6,
    STATE_BYTES        = 3'd7
  } state_e;

  typedef struct packed {
    access_e           kind;
    logic [FLOW_W-1:0] flow;
    logic [PATH_W-1:0] path;
    state_e            state;
    logic [31:0]       wdata;
    logic [3:0]        wstrb;
  } access_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        error;
  } response_t;

  // Scheduler update after a pass writes its flow back
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic              unsent_nonzero;
    logic              any_up;
    logic [WAIT_W-1:0] wait_cycles;
  } sched_update_t;

  // Rate datapath operations, one path a cycle
  typedef enum logic {
    RATE_OP_TICK   = 1'b0,
    RATE_OP_ENABLE = 1'b1
  } rate_op_e;

  typedef struct packed {
    rate_op_e                  op;
    logic                      first;
    logic [PATH_W-1:0]         path;
    logic                      in_use;
    logic                      fixed;
    logic [PATHS_W-1:0]        paths;
    logic [RATE_W-1:0]         max_rate;
    kind_e                     kind;
    path_rate_t                rate;
    logic signed [TOKEN_W-1:0] tokens;
    logic [BYTES_W-1:0]        bytes;
    logic [SUM_W-1:0]          sum_up;
  } rate_in_t;

  typedef struct packed {
    logic [PATH_W-1:0]         path;
    path_rate_t                rate;
    logic signed [TOKEN_W-1:0] tokens;
    logic [BYTES_W-1:0]        bytes;
    logic                      cut;
    logic                      down;
  } rate_out_t;

  // Share of a flow's maximum over its paths; the constant for three is
  // ceil(2^21 / 3), exact for every 20-bit rate
  function automatic logic [RATE_W-1:0] rate_share(input logic [RATE_W-1:0] max_rate,
                                                   input logic [PATHS_W-1:0] paths);
    logic [RATE_W+20-1:0] third;
    third = (RATE_W + 20)'(max_rate) * 40'd699051;
    case (paths)
      3'd2:    return max_rate >> 1;
      3'd3:    return RATE_W'(third >> 21);
      3'd4:    return max_rate >> 2;
      default: return max_rate;
    endcase
  endfunction

  // Reciprocal table entry floor(2^24 / (257 + k)), evaluated at elaboration
  function automatic logic [RECIP_W-1:0] recip_entry(input int k);
    return RECIP_W'((1 << 24) / (257 + k));
  endfunction

endpackage
