// Event pipeline types

package frb_cc_pipe_pkg;

  import frb_cc_pkg::*;

  // S0 takes the event and reads the head and sequence rows, S1 stamps the
  // pass, S3 decides and feeds the rate datapath, and S6 writes back and
  // updates the scheduler
  localparam int STAGES = 6;
  localparam int STAMP_STAGE = 1;
  localparam int PATH_READ_STAGE = 2;
  localparam int DECIDE_STAGE = 3;
  localparam int ENTRY_STAGE = 3;
  localparam int PUSH_STAGE = 4;
  localparam int WRITE_STAGE = 6;

  typedef enum logic [2:0] {
    PASS_ATTEMPT,
    PASS_DOORBELL,
    PASS_REFRESH,
    PASS_TICK,
    PASS_ENABLE,
    PASS_ACCESS,
    PASS_AGE
  } pass_e;

  // What every stage knows of its pass
  typedef struct packed {
    pass_e             kind;
    logic [FLOW_W-1:0] flow;
    logic [PATH_W-1:0] sub;
    logic              doorbell;
    logic              reserved;
    logic              settled;
  } ctl_t;

  // Head row, all that a grant needs to refill and decide
  typedef struct packed {
    logic               up;
    logic [RATE_W-1:0]  rate_current;
    logic [TOKEN_W-1:0] tokens;
    logic [STAMP_W-1:0] stamp;
  } head_path_t;

  typedef struct packed {
    flow_config_t           settings;
    head_path_t [PATHS-1:0] path;
  } head_t;

  // Path row, the rest of each path, read after the refill
  typedef struct packed {
    logic [HOLD_W-1:0]      hold;
    logic [RATE_W-1:0]      rate_target;
    logic [ALPHA_W-1:0]     alpha;
    logic [STEP_W-1:0]      step_i;
    logic [STEP_W-1:0]      step_j;
    logic [RECIP_W-1:0]     recip;
    logic [RECIP_EXP_W-1:0] recip_exp;
    logic [BYTES_W-1:0]     bytes;
  } path_state_t;

  typedef path_state_t [PATHS-1:0] path_row_t;

  // One doorbell applied to the room left below 2^32 unsent bytes
  typedef struct packed {
    logic                drop;
    logic [UNSENT_W-1:0] room;
  } step_t;

  // Sequence row of the byte stream
  typedef struct packed {
    logic [UNSENT_W-1:0] unsent;
    logic [SEQ_W-1:0]    byte_sequence;
  } seq_row_t;

endpackage
