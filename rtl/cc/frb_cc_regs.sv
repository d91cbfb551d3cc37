// Congestion-control registers

module frb_cc_regs
  import frb_cc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   apb_psel,
    input  logic                   apb_penable,
    input  logic                   apb_pwrite,
    // The byte offset within a word is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [      11:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [      31:0] apb_pwdata,
    input  logic      [       3:0] apb_pstrb,
    // Protection attributes are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [       2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [      31:0] apb_prdata,
    output logic                   apb_pready,
    output logic                   apb_pslverr,
    output logic                   irq,
    output params_t                regs_params,
    input  logic      [TIME_W-1:0] tick_time,
    input  logic      [ FLOWS-1:0] sched_enabled,
    output logic                   regs_pipe_access_valid,
    input  logic                   pipe_regs_access_ready,
    output access_t                regs_pipe_access,
    input  logic                   pipe_regs_response_valid,
    input  response_t              pipe_regs_response,
    input  logic                   pipe_regs_tick_active,
    output logic                   regs_sched_disable_valid,
    output logic      [FLOW_W-1:0] regs_sched_disable_flow,
    input  logic                   doorbell_regs_taken,
    input  logic                   doorbell_regs_drop,
    input  logic [DB_DROPS_W-1:0]  pipe_regs_overflow_drops,
    input  logic                   feedback_regs_cnp,
    input  logic                   feedback_regs_loss,
    input  logic                   feedback_regs_timeout,
    input  logic                   feedback_regs_drop,
    input  logic                   rate_regs_cut,
    input  logic                   rate_regs_path_down,
    input  logic                   grant_regs_taken,
    input  logic      [ MSS_W-1:0] grant_regs_length
);

  localparam int DATA_BITS = 32;
  localparam int WORD_W = 10;
  localparam int BYTES = DATA_BITS / 8;
  localparam int INDEX_W = 4;
  localparam int COUNTERS = 10;
  localparam int CONTROL_ENABLE_BIT = 0;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_TIME,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_COUNTER,
    SEL_PARAM,
    SEL_SELECT,
    SEL_STATE,
    SEL_FLOW_CONFIG,
    SEL_FLOW_MAX,
    SEL_FLOW_CONTROL,
    SEL_FLOW_STATUS
  } reg_sel_e;

  typedef enum logic [INDEX_W-1:0] {
    CNT_DOORBELLS      = 4'd0,
    CNT_DOORBELL_DROPS = 4'd1,
    CNT_GRANTS         = 4'd2,
    CNT_GRANTED_BYTES  = 4'd3,
    CNT_CNPS           = 4'd4,
    CNT_LOSSES         = 4'd5,
    CNT_TIMEOUTS       = 4'd6,
    CNT_FEEDBACK_DROPS = 4'd7,
    CNT_CUTS           = 4'd8,
    CNT_PATHS_DOWN     = 4'd9
  } counter_e;

  typedef enum logic [INDEX_W-1:0] {
    PARAM_PERIOD         = 4'd0,
    PARAM_RATE_MIN       = 4'd1,
    PARAM_LINE_RATE      = 4'd2,
    PARAM_BURST          = 4'd3,
    PARAM_RATE_AI        = 4'd4,
    PARAM_RATE_HAI       = 4'd5,
    PARAM_RATE_INIT      = 4'd6,
    PARAM_ALPHA_SHIFT    = 4'd7,
    PARAM_RECOVERY_STEPS = 4'd8,
    PARAM_BYTE_SHIFT     = 4'd9,
    PARAM_HOLD_TICKS     = 4'd10
  } param_e;

  typedef struct packed {
    reg_sel_e                sel;
    logic [INDEX_W-1:0]      index;
    logic [FLOW_W-1:0] flow;
    logic                    read_only;
  } reg_decode_t;

  // Parameters that a tick pass reads, held still while it runs
  typedef struct packed {
    logic [RATE_W-1:0]       rate_min;
    logic [RATE_W-1:0]       line_rate;
    logic [BURST_W-1:0]      burst;
    logic [RATE_W-1:0]       rate_ai;
    logic [RATE_W-1:0]       rate_hai;
    logic [SHIFT_W-1:0]      alpha_shift;
    logic [STEP_W-1:0]       recovery_steps;
    logic [BYTE_SHIFT_W-1:0] byte_shift;
    logic [HOLD_W-1:0]       hold_ticks;
  } tick_params_t;

  // Setup phase result held for the access phase
  typedef struct packed {
    reg_sel_e                sel;
    logic [INDEX_W-1:0]      index;
    logic [FLOW_W-1:0] flow;
    logic [PATH_W-1:0]       path;
    logic                    refused;
    logic                    through_pipe;
    access_e                 kind;
    state_e                  state;
    logic [BYTES-1:0]        strobe;
    logic [DATA_BITS-1:0]    data;
  } held_access_t;

  localparam int STRIDE_SHIFT = $clog2(REG_FLOW_STRIDE);
  localparam logic [1:0] FLOW_GROUP = REG_FLOW_BASE[11:10];

  // Bus
  logic                                        ready_q;
  logic                                        setup;
  logic                                        access;
  logic                                        complete;
  logic                                        write_ok;
  held_access_t                                held_q;
  held_access_t                                held;
  logic                                        pending_q;
  logic                                        params_stale_q;
  logic         [   WORD_W-1:0]                word;
  reg_decode_t                                 decode;
  reg_decode_t                                 global_decoded;
  logic         [DATA_BITS-1:0]                byte_mask;
  logic         [DATA_BITS-1:0]                read_value;
  logic         [DATA_BITS-1:0]                merged;
  logic         [DATA_BITS-1:0]                param_value;
  logic         [DATA_BITS-1:0]                counter_value;
  logic                                        param_refused;
  logic                                        any_enabled;
  logic                                        flow_enabled;
  logic                                        new_enable;

  // Registers
  params_t                                     params_q;
  params_t                                     params_next;
  tick_params_t                                tick_params_q;
  logic         [   FLOW_W-1:0]                select_flow_q;
  logic         [   PATH_W-1:0]                select_path_q;
  logic         [ COUNTERS-1:0][DATA_BITS-1:0] counter_q;
  logic         [ COUNTERS-1:0]                counter_event_q;
  logic         [ COUNTERS-1:0][DATA_BITS-1:0] counter_step;
  logic         [DB_DROPS_W:0]                 drops_q;
  logic         [    MSS_W-1:0]                length_q;
  logic         [    IRQ_W-1:0]                irq_status_q;
  logic         [    IRQ_W-1:0]                irq_enable_q;
  logic         [    IRQ_W-1:0]                irq_set;
  logic         [    IRQ_W-1:0]                irq_clear;

  // Decode the word address
  assign word = apb_paddr[11:2];

  function automatic reg_decode_t decoded(input reg_sel_e sel, input logic [INDEX_W-1:0] index,
                                          input logic read_only);
    return '{sel: sel, index: index, flow : '0, read_only: read_only};
  endfunction

  // Decode a global register by its word address
  always_comb begin
    case (word)
      REG_ID[11:2]: global_decoded = decoded(SEL_ID, '0, 1'b1);
      REG_TIME[11:2]: global_decoded = decoded(SEL_TIME, '0, 1'b1);
      REG_IRQ_STATUS[11:2]: global_decoded = decoded(SEL_IRQ_STATUS, '0, 1'b0);
      REG_IRQ_ENABLE[11:2]: global_decoded = decoded(SEL_IRQ_ENABLE, '0, 1'b0);
      REG_CNT_DOORBELLS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_DOORBELLS, 1'b1);
      REG_CNT_DOORBELL_DROPS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_DOORBELL_DROPS, 1'b1);
      REG_CNT_GRANTS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_GRANTS, 1'b1);
      REG_CNT_GRANTED_BYTES[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_GRANTED_BYTES, 1'b1);
      REG_CNT_CNPS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_CNPS, 1'b1);
      REG_CNT_LOSSES[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_LOSSES, 1'b1);
      REG_CNT_TIMEOUTS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_TIMEOUTS, 1'b1);
      REG_CNT_FEEDBACK_DROPS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_FEEDBACK_DROPS, 1'b1);
      REG_CNT_CUTS[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_CUTS, 1'b1);
      REG_CNT_PATHS_DOWN[11:2]: global_decoded = decoded(SEL_COUNTER, CNT_PATHS_DOWN, 1'b1);
      REG_PERIOD[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_PERIOD, 1'b0);
      REG_RATE_MIN[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_RATE_MIN, 1'b0);
      REG_LINE_RATE[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_LINE_RATE, 1'b0);
      REG_BURST[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_BURST, 1'b0);
      REG_RATE_AI[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_RATE_AI, 1'b0);
      REG_RATE_HAI[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_RATE_HAI, 1'b0);
      REG_RATE_INIT[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_RATE_INIT, 1'b0);
      REG_ALPHA_SHIFT[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_ALPHA_SHIFT, 1'b0);
      REG_RECOVERY_STEPS[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_RECOVERY_STEPS, 1'b0);
      REG_BYTE_SHIFT[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_BYTE_SHIFT, 1'b0);
      REG_HOLD_TICKS[11:2]: global_decoded = decoded(SEL_PARAM, PARAM_HOLD_TICKS, 1'b0);
      REG_STATE_SELECT[11:2]: global_decoded = decoded(SEL_SELECT, '0, 1'b0);
      REG_STATE_UNSENT[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_UNSENT), 1'b1);
      REG_STATE_SEQUENCE[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_SEQUENCE), 1'b1);
      REG_STATE_RATE_CURRENT[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_RATE_CURRENT), 1'b1);
      REG_STATE_RATE_TARGET[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_RATE_TARGET), 1'b1);
      REG_STATE_ALPHA[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_ALPHA), 1'b1);
      REG_STATE_TOKENS[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_TOKENS), 1'b1);
      REG_STATE_PATH[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_PATH), 1'b1);
      REG_STATE_BYTES[11:2]: global_decoded = decoded(SEL_STATE, INDEX_W'(STATE_BYTES), 1'b1);
      default: global_decoded = decoded(SEL_NONE, '0, 1'b0);
    endcase
  end

  always_comb begin
    if (apb_paddr[11:10] == FLOW_GROUP) begin
      decode = '{
          sel: SEL_FLOW_STATUS,
          index: '0,
          flow : apb_paddr[STRIDE_SHIFT+:FLOW_W],
          read_only: 1'b0
      };
      case (apb_paddr[STRIDE_SHIFT-1:0] & 4'hC)
        REG_FLOW_CONFIG: decode.sel = SEL_FLOW_CONFIG;
        REG_FLOW_MAX_RATE: decode.sel = SEL_FLOW_MAX;
        REG_FLOW_CONTROL: decode.sel = SEL_FLOW_CONTROL;
        REG_FLOW_STATUS: decode.read_only = 1'b1;
        default: decode.sel = SEL_NONE;
      endcase
    end else begin
      decode = global_decoded;
    end
  end

  // Read values held in this block
  always_comb begin
    counter_value = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (decode.index == INDEX_W'(c)) begin
        counter_value = counter_q[c];
      end
    end
  end

  always_comb begin
    param_value = '0;
    case (decode.index)
      PARAM_PERIOD: param_value = DATA_BITS'(params_q.period);
      PARAM_RATE_MIN: param_value = DATA_BITS'(params_q.rate_min);
      PARAM_LINE_RATE: param_value = DATA_BITS'(params_q.line_rate);
      PARAM_BURST: param_value = DATA_BITS'(params_q.burst);
      PARAM_RATE_AI: param_value = DATA_BITS'(params_q.rate_ai);
      PARAM_RATE_HAI: param_value = DATA_BITS'(params_q.rate_hai);
      PARAM_RATE_INIT: param_value = DATA_BITS'(params_q.rate_init);
      PARAM_ALPHA_SHIFT: param_value = DATA_BITS'(params_q.alpha_shift);
      PARAM_RECOVERY_STEPS: param_value = DATA_BITS'(params_q.recovery_steps);
      PARAM_BYTE_SHIFT: param_value = DATA_BITS'(params_q.byte_shift);
      PARAM_HOLD_TICKS: param_value = DATA_BITS'(params_q.hold_ticks);
      default: param_value = '0;
    endcase
  end

  assign any_enabled  = |sched_enabled;
  assign flow_enabled = sched_enabled[decode.flow];

  always_comb begin
    read_value = '0;
    case (decode.sel)
      SEL_ID: read_value = ID_VALUE;
      SEL_TIME: read_value = tick_time;
      SEL_IRQ_STATUS: read_value = DATA_BITS'(irq_status_q);
      SEL_IRQ_ENABLE: read_value = DATA_BITS'(irq_enable_q);
      SEL_COUNTER: read_value = counter_value;
      SEL_PARAM: read_value = param_value;
      SEL_SELECT: begin
        read_value[SELECT_FLOW_LSB+:FLOW_W] = select_flow_q;
        read_value[SELECT_PATH_LSB+:PATH_W] = select_path_q;
      end
      SEL_FLOW_CONTROL: read_value[CONTROL_ENABLE_BIT] = flow_enabled;
      default: read_value = '0;
    endcase
  end

  // Merge the strobed bytes into the current value
  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (apb_pwdata & byte_mask);
  assign new_enable = merged[CONTROL_ENABLE_BIT];

  // Check a parameter's field, and refuse the four that enabled flows rely on while any is enabled
  always_comb begin
    case (decode.index)
      PARAM_PERIOD:
      param_refused = any_enabled || (merged[PERIOD_W-1:0] < PERIOD_W'(PERIOD_MIN)) ||
          (merged[PERIOD_W-1:0] > PERIOD_W'(PERIOD_MAX));
      PARAM_RATE_MIN:
      param_refused = any_enabled || (merged[RATE_W-1:0] == '0) ||
          (merged[RATE_W-1:0] > params_q.line_rate);
      PARAM_LINE_RATE: param_refused = any_enabled || (merged[RATE_W-1:0] < params_q.rate_min);
      PARAM_BURST: param_refused = any_enabled || (merged[BURST_W-1:0] < BURST_W'(BURST_MIN));
      PARAM_RATE_INIT: param_refused = (merged[RATE_W-1:0] == '0);
      PARAM_ALPHA_SHIFT:
      param_refused = (merged[SHIFT_W-1:0] < SHIFT_W'(ALPHA_SHIFT_MIN)) ||
          (merged[SHIFT_W-1:0] > SHIFT_W'(ALPHA_SHIFT_MAX));
      PARAM_RECOVERY_STEPS:
      param_refused = (merged[STEP_W-1:0] < STEP_W'(RECOVERY_MIN)) ||
          (merged[STEP_W-1:0] > STEP_W'(RECOVERY_MAX));
      PARAM_BYTE_SHIFT:
      param_refused = (merged[BYTE_SHIFT_W-1:0] < BYTE_SHIFT_W'(BYTE_SHIFT_MIN)) ||
          (merged[BYTE_SHIFT_W-1:0] > BYTE_SHIFT_W'(BYTE_SHIFT_MAX));
      PARAM_HOLD_TICKS: param_refused = (merged[HOLD_W-1:0] < HOLD_W'(HOLD_MIN));
      default: param_refused = 1'b0;
    endcase
  end

  // Work out what the access will do
  always_comb begin
    held = '{
        sel: decode.sel,
        index: decode.index,
        flow : decode.flow,
        path: '0,
        refused: 1'b0,
        through_pipe: 1'b0,
        kind: ACCESS_READ_CONFIG,
        state: STATE_UNSENT,
        strobe: apb_pstrb,
        data: apb_pwrite ? merged : read_value
    };
    case (decode.sel)
      SEL_NONE:  held.refused = 1'b1;
      SEL_IRQ_STATUS: begin
        if (apb_pwrite) begin
          held.data = apb_pwdata & byte_mask;
        end
      end
      SEL_PARAM: held.refused = apb_pwrite && param_refused;
      SEL_STATE: begin
        held.flow = select_flow_q;
        held.path = select_path_q;
        held.state = state_e'(decode.index[2:0]);
        held.kind = ACCESS_READ_STATE;
        held.through_pipe = !apb_pwrite;
      end
      SEL_FLOW_CONFIG: begin
        held.kind = apb_pwrite ? ACCESS_WRITE_CONFIG : ACCESS_READ_CONFIG;
        held.through_pipe = 1'b1;
      end
      SEL_FLOW_MAX: begin
        held.kind = apb_pwrite ? ACCESS_WRITE_MAX : ACCESS_READ_MAX;
        held.through_pipe = 1'b1;
      end
      SEL_FLOW_CONTROL: begin
        held.kind = ACCESS_ENABLE;
        held.through_pipe = apb_pwrite && new_enable && !flow_enabled;
        held.refused = apb_pwrite && new_enable && flow_enabled;
      end
      SEL_FLOW_STATUS: begin
        held.kind = ACCESS_READ_STATUS;
        held.through_pipe = !apb_pwrite;
      end
      default: begin
      end
    endcase
    if (apb_pwrite && decode.read_only) begin
      held.refused = 1'b1;
      held.through_pipe = 1'b0;
    end
    // The pipeline merges its own stored fields, so it gets the written word as it came
    if (held.through_pipe) begin
      held.data = apb_pwdata;
    end
  end

  // Hold the checked setup phase for the access phase
  assign setup = apb_psel && !apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '{
          sel: SEL_NONE,
          index: '0,
          flow : '0,
          path: '0,
          refused: 1'b1,
          through_pipe: 1'b0,
          kind: ACCESS_READ_CONFIG,
          state: STATE_UNSENT,
          strobe: '0,
          data: '0
      };
    end else if (setup) begin
      held_q <= held;
    end
  end

  // Present a pipeline access until it is taken. An access waits while a tick pass holds
  // parameters older than a completed write, so that its own checks see the written values.
  assign regs_pipe_access_valid = pending_q && !params_stale_q;
  assign regs_pipe_access = '{
          kind: held_q.kind,
          flow : held_q.flow,
          path: held_q.path,
          state: held_q.state,
          wdata: held_q.data,
          wstrb: held_q.strobe
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (setup) begin
      pending_q <= held.through_pipe;
    end else if (regs_pipe_access_valid && pipe_regs_access_ready) begin
      pending_q <= 1'b0;
    end
  end

  // Complete at once, or on the pipeline's response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_comb begin
    if (held_q.through_pipe) begin
      apb_pready = ready_q && pipe_regs_response_valid;
    end else begin
      apb_pready = ready_q;
    end
  end

  assign access   = apb_psel && apb_penable;
  assign complete = access && apb_pready;
  assign write_ok = complete && apb_pwrite && !held_q.refused && !held_q.through_pipe;

  always_comb begin
    apb_prdata  = '0;
    apb_pslverr = 1'b0;
    if (complete && held_q.through_pipe) begin
      apb_prdata  = apb_pwrite ? '0 : pipe_regs_response.rdata;
      apb_pslverr = pipe_regs_response.error;
    end else if (complete) begin
      apb_prdata  = (apb_pwrite || held_q.refused) ? '0 : held_q.data;
      apb_pslverr = held_q.refused;
    end
  end

  // Disable an enabled flow at once
  assign regs_sched_disable_valid = write_ok && (held_q.sel == SEL_FLOW_CONTROL) &&
      sched_enabled[held_q.flow];
  assign regs_sched_disable_flow = held_q.flow;

  // Global parameters
  always_comb begin
    params_next = params_q;
    if (write_ok && (held_q.sel == SEL_PARAM)) begin
      case (held_q.index)
        PARAM_PERIOD: params_next.period = held_q.data[PERIOD_W-1:0];
        PARAM_RATE_MIN: params_next.rate_min = held_q.data[RATE_W-1:0];
        PARAM_LINE_RATE: params_next.line_rate = held_q.data[RATE_W-1:0];
        PARAM_BURST: params_next.burst = held_q.data[BURST_W-1:0];
        PARAM_RATE_AI: params_next.rate_ai = held_q.data[RATE_W-1:0];
        PARAM_RATE_HAI: params_next.rate_hai = held_q.data[RATE_W-1:0];
        PARAM_RATE_INIT: params_next.rate_init = held_q.data[RATE_W-1:0];
        PARAM_ALPHA_SHIFT: params_next.alpha_shift = held_q.data[SHIFT_W-1:0];
        PARAM_RECOVERY_STEPS: params_next.recovery_steps = held_q.data[STEP_W-1:0];
        PARAM_BYTE_SHIFT: params_next.byte_shift = held_q.data[BYTE_SHIFT_W-1:0];
        PARAM_HOLD_TICKS: params_next.hold_ticks = held_q.data[HOLD_W-1:0];
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_q <= '{
          period: PERIOD_RESET,
          rate_min: RATE_MIN_RESET,
          line_rate: LINE_RATE_RESET,
          burst: BURST_RESET,
          rate_ai: RATE_AI_RESET,
          rate_hai: RATE_HAI_RESET,
          rate_init: RATE_INIT_RESET,
          alpha_shift: ALPHA_SHIFT_RESET,
          recovery_steps: RECOVERY_RESET,
          byte_shift: BYTE_SHIFT_RESET,
          hold_ticks: HOLD_RESET
      };
    end else begin
      params_q <= params_next;
    end
  end

  // Writes complete without wait states, so a tick pass gets its own copy that a write reaches
  // only once the pass no longer reads it. Period and RATE_INIT need none, because the period
  // is fixed while any flow is enabled and RATE_INIT is read only by an enable, which waits for
  // the APB.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_params_q <= '{
          rate_min: RATE_MIN_RESET,
          line_rate: LINE_RATE_RESET,
          burst: BURST_RESET,
          rate_ai: RATE_AI_RESET,
          rate_hai: RATE_HAI_RESET,
          alpha_shift: ALPHA_SHIFT_RESET,
          recovery_steps: RECOVERY_RESET,
          byte_shift: BYTE_SHIFT_RESET,
          hold_ticks: HOLD_RESET
      };
    end else if (!pipe_regs_tick_active) begin
      tick_params_q <= '{
          rate_min: params_next.rate_min,
          line_rate: params_next.line_rate,
          burst: params_next.burst,
          rate_ai: params_next.rate_ai,
          rate_hai: params_next.rate_hai,
          alpha_shift: params_next.alpha_shift,
          recovery_steps: params_next.recovery_steps,
          byte_shift: params_next.byte_shift,
          hold_ticks: params_next.hold_ticks
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_stale_q <= 1'b0;
    end else if (!pipe_regs_tick_active) begin
      params_stale_q <= 1'b0;
    end else if (write_ok && (held_q.sel == SEL_PARAM)) begin
      params_stale_q <= 1'b1;
    end
  end

  assign regs_params = '{
          period: params_q.period,
          rate_min: tick_params_q.rate_min,
          line_rate: tick_params_q.line_rate,
          burst: tick_params_q.burst,
          rate_ai: tick_params_q.rate_ai,
          rate_hai: tick_params_q.rate_hai,
          rate_init: params_q.rate_init,
          alpha_shift: tick_params_q.alpha_shift,
          recovery_steps: tick_params_q.recovery_steps,
          byte_shift: tick_params_q.byte_shift,
          hold_ticks: tick_params_q.hold_ticks
      };

  // State selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_flow_q <= '0;
      select_path_q <= '0;
    end else if (write_ok && (held_q.sel == SEL_SELECT)) begin
      select_flow_q <= held_q.data[SELECT_FLOW_LSB+:FLOW_W];
      select_path_q <= held_q.data[SELECT_PATH_LSB+:PATH_W];
    end
  end

  // Register the events once, because they come late in their units' cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_event_q <= '0;
      drops_q         <= '0;
      length_q        <= '0;
    end else begin
      counter_event_q[CNT_DOORBELLS] <= doorbell_regs_taken;
      counter_event_q[CNT_DOORBELL_DROPS] <= doorbell_regs_drop || (pipe_regs_overflow_drops != '0);
      counter_event_q[CNT_GRANTS] <= grant_regs_taken;
      counter_event_q[CNT_GRANTED_BYTES] <= grant_regs_taken;
      counter_event_q[CNT_CNPS] <= feedback_regs_cnp;
      counter_event_q[CNT_LOSSES] <= feedback_regs_loss;
      counter_event_q[CNT_TIMEOUTS] <= feedback_regs_timeout;
      counter_event_q[CNT_FEEDBACK_DROPS] <= feedback_regs_drop;
      counter_event_q[CNT_CUTS] <= rate_regs_cut;
      counter_event_q[CNT_PATHS_DOWN] <= rate_regs_path_down;
      drops_q <= (DB_DROPS_W + 1)'(doorbell_regs_drop) + (DB_DROPS_W + 1)'(pipe_regs_overflow_drops);
      if (grant_regs_taken) begin
        length_q <= grant_regs_length;
      end
    end
  end

  // Count the events, several doorbell drops in one cycle and the length of a grant included
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      counter_step[c] = DATA_BITS'(counter_event_q[c]);
    end
    counter_step[CNT_DOORBELL_DROPS] = DATA_BITS'(drops_q);
    counter_step[CNT_GRANTED_BYTES]  = DATA_BITS'(length_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (counter_event_q[c]) begin
          counter_q[c] <= counter_q[c] + counter_step[c];
        end
      end
    end
  end

  // Interrupt status and enable, where an event wins over a clearing write
  assign irq_set[IRQ_DOORBELL_DROP] = doorbell_regs_drop || (pipe_regs_overflow_drops != '0);
  assign irq_set[IRQ_FEEDBACK_DROP] = feedback_regs_drop;
  assign irq_set[IRQ_PATH_DOWN] = rate_regs_path_down;
  assign irq_clear = (write_ok && (held_q.sel == SEL_IRQ_STATUS)) ? held_q.data[IRQ_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if ((irq_set != '0) || (irq_clear != '0)) begin
        irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      end
      if (write_ok && (held_q.sel == SEL_IRQ_ENABLE)) begin
        irq_enable_q <= held_q.data[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

endmodule
