// Rate datapath

module frb_cc_rate
  import frb_cc_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // Period and burst belong to the tick walker and the refill
    /* verilator lint_off UNUSEDSIGNAL */
    input  params_t   regs_params,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      pipe_rate_valid,
    // The stored reciprocal is recomputed from the new rate, never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rate_in_t  pipe_rate_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      rate_pipe_valid,
    output rate_out_t rate_pipe_result,
    output logic      rate_regs_cut,
    output logic      rate_regs_path_down
);

  localparam int HEADROOM_W = SUM_W + 1;
  localparam int PRODUCT_W = RATE_W + ALPHA_W;
  localparam int THIRD_LOW_BITS = 3;

  // ceil(2^21 / 3), the constant of the share over three paths
  localparam logic [RATE_W-1:0] THIRD = 20'd699051;

  typedef enum logic [2:0] {
    ACTION_PASS,
    ACTION_DOWN,
    ACTION_HOLD,
    ACTION_CUT,
    ACTION_QUIET,
    ACTION_ENABLE_SHARE,
    ACTION_ENABLE_THIRD
  } action_e;

  typedef enum logic [1:0] {
    INCREASE_FAST,
    INCREASE_ADDITIVE,
    INCREASE_HYPER
  } increase_e;

  // Decoded path, ahead of the multiply
  typedef struct packed {
    logic                         first;
    logic [PATH_W-1:0]            path;
    action_e                      action;
    logic                         fixed;
    increase_e                    increase;
    logic                         up_new;
    logic [HOLD_W-1:0]            hold;
    logic [RATE_W-1:0]            rate_current;
    logic [RATE_W-1:0]            rate_target;
    logic [ALPHA_W-1:0]           alpha;
    logic [STEP_W-1:0]            step_i;
    logic [STEP_W-1:0]            step_j;
    logic signed [TOKEN_W-1:0]    tokens;
    logic [BYTES_W-1:0]           bytes;
    logic signed [HEADROOM_W-1:0] headroom;
  } decoded_t;

  // Multiplied path, ahead of the limit
  typedef struct packed {
    logic                         first;
    logic [PATH_W-1:0]            path;
    action_e                      action;
    logic                         fixed;
    logic                         up_new;
    logic [HOLD_W-1:0]            hold;
    logic [RATE_W-1:0]            rate_current;
    logic [RATE_W-1:0]            rate_target;
    logic [RATE_W-1:0]            amount;
    logic [ALPHA_W-1:0]           alpha;
    logic [STEP_W-1:0]            step_i;
    logic [STEP_W-1:0]            step_j;
    logic signed [TOKEN_W-1:0]    tokens;
    logic [BYTES_W-1:0]           bytes;
    logic signed [HEADROOM_W-1:0] headroom;
  } multiplied_t;

  // Finished path; the reciprocal follows from its rate
  typedef struct packed {
    logic [PATH_W-1:0]         path;
    logic                      up;
    logic [HOLD_W-1:0]         hold;
    logic [RATE_W-1:0]         rate_current;
    logic [RATE_W-1:0]         rate_target;
    logic [ALPHA_W-1:0]        alpha;
    logic [STEP_W-1:0]         step_i;
    logic [STEP_W-1:0]         step_j;
    logic signed [TOKEN_W-1:0] tokens;
    logic [BYTES_W-1:0]        bytes;
    logic                      cut;
    logic                      down;
  } finished_t;

  typedef logic [(1<<THIRD_LOW_BITS)-1:0][RATE_W-1:0] third_low_t;

  // floor(m x THIRD / 8) for the three low bits m of the maximum. The
  // function runs at elaboration only, so it carries no coverage points.
  /* verilator coverage_off */
  function automatic third_low_t build_third_low();
    third_low_t table_value;
    for (int m = 0; m < (1 << THIRD_LOW_BITS); m++) begin
      table_value[m] = RATE_W'((m * THIRD) >> THIRD_LOW_BITS);
    end
    return table_value;
  endfunction
  /* verilator coverage_on */

  localparam third_low_t THIRD_LOW = build_third_low();

  // Decode stage
  // The stored reciprocal of the old rate is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  path_rate_t                    path_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          tick;
  logic                          hold_expired;
  logic        [     STEP_W-1:0] quiet_i;
  logic        [     STEP_W-1:0] quiet_j;
  logic        [    BYTES_W-1:0] byte_step;
  logic                          byte_step_reached;
  logic        [    BYTES_W-1:0] quiet_bytes;
  logic        [     RATE_W-1:0] enable_share;
  decoded_t                      decoded;
  logic                          decoded_valid_q;
  decoded_t                      decoded_q;

  // Multiply stage
  // The low bits of the product fall off the shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       RATE_W:0] raised_sum;
  logic        [     RATE_W-1:0] raised_target;
  logic        [     RATE_W-1:0] increased_target;
  logic        [       RATE_W:0] average;
  logic signed [     RATE_W+1:0] rise;
  logic        [     RATE_W-1:0] rise_clamped;
  logic        [    ALPHA_W-1:0] alpha_decayed;
  multiplied_t                   multiplied;
  logic                          multiplied_valid_q;
  multiplied_t                   multiplied_q;

  // Limit stage
  logic signed [ HEADROOM_W-1:0] headroom_now;
  logic        [ HEADROOM_W-2:0] headroom_clamped;
  logic        [     RATE_W-1:0] limited_rise;
  logic        [     RATE_W-1:0] cut_rate;
  logic        [     RATE_W-1:0] enable_cap;
  logic        [     RATE_W-1:0] dcqcn_cap;
  logic        [     RATE_W-1:0] enable_rate;
  logic        [     RATE_W-1:0] new_rate;
  logic                          old_up;
  logic        [     RATE_W-1:0] old_share;
  logic        [     RATE_W-1:0] new_share;
  logic signed [ HEADROOM_W-1:0] headroom_next;
  logic                          headroom_update;
  logic signed [ HEADROOM_W-1:0] headroom_q;
  finished_t                     finished;
  logic                          finished_valid_q;
  finished_t                     finished_q;

  // Output
  logic        [    RECIP_W-1:0] recip;
  logic        [RECIP_EXP_W-1:0] recip_exp;

  assign path_in = pipe_rate_entry.rate;
  assign tick = (pipe_rate_entry.op == RATE_OP_TICK);

  // Quiet step counters
  assign hold_expired = (path_in.hold == HOLD_W'(1));
  assign quiet_i = (path_in.step_i == STEP_MAX) ? STEP_MAX : path_in.step_i + 1'b1;
  assign byte_step = BYTES_W'(1) << regs_params.byte_shift;
  assign byte_step_reached = ((pipe_rate_entry.bytes & ({BYTES_W{1'b1}} << regs_params.byte_shift))
      != '0);
  assign quiet_j = (byte_step_reached && (path_in.step_j != STEP_MAX)) ?
      path_in.step_j + 1'b1 : path_in.step_j;
  assign quiet_bytes = byte_step_reached ? pipe_rate_entry.bytes - byte_step : pipe_rate_entry.bytes;

  // Share of the maximum for one, two and four paths
  always_comb begin
    case (pipe_rate_entry.paths)
      3'd2: enable_share = pipe_rate_entry.max_rate >> 1;
      3'd4: enable_share = pipe_rate_entry.max_rate >> 2;
      default: enable_share = pipe_rate_entry.max_rate;
    endcase
  end

  // Pick the row of the tick table
  always_comb begin
    decoded = '{
        first: tick && pipe_rate_entry.first,
        path: pipe_rate_entry.path,
        action: ACTION_PASS,
        fixed: pipe_rate_entry.fixed,
        increase: INCREASE_FAST,
        up_new: path_in.up,
        hold: path_in.hold,
        rate_current: path_in.rate_current,
        rate_target: path_in.rate_target,
        alpha: path_in.alpha,
        step_i: path_in.step_i,
        step_j: path_in.step_j,
        tokens: pipe_rate_entry.tokens,
        bytes: pipe_rate_entry.bytes,
        headroom: HEADROOM_W'(pipe_rate_entry.max_rate) - HEADROOM_W'(pipe_rate_entry.sum_up)
    };

    if (!tick) begin
      decoded.up_new = pipe_rate_entry.in_use;
      decoded.hold   = '0;
      decoded.step_i = '0;
      decoded.step_j = '0;
      decoded.tokens = '0;
      decoded.bytes  = '0;
      if (!pipe_rate_entry.in_use) begin
        decoded.rate_current = '0;
        decoded.rate_target = '0;
        decoded.alpha = '0;
      end else if (pipe_rate_entry.paths == 3'd3) begin
        // Multiply M >> 3 by the constant and add the low bits' part from a table
        decoded.action = ACTION_ENABLE_THIRD;
        decoded.rate_current = THIRD;
        decoded.rate_target = pipe_rate_entry.max_rate;
        decoded.alpha = ALPHA_W'(pipe_rate_entry.max_rate >> THIRD_LOW_BITS);
      end else begin
        decoded.action = ACTION_ENABLE_SHARE;
        decoded.rate_target = enable_share;
      end
    end else if (!pipe_rate_entry.in_use) begin
      decoded.action = ACTION_PASS;
    end else if (path_in.up && (pipe_rate_entry.kind == KIND_TIMEOUT)) begin
      decoded.action = ACTION_DOWN;
      decoded.up_new = 1'b0;
      decoded.hold   = regs_params.hold_ticks;
      decoded.step_i = '0;
      decoded.step_j = '0;
      decoded.tokens = '0;
      decoded.bytes  = '0;
      if (!pipe_rate_entry.fixed) begin
        decoded.rate_target = path_in.rate_current;
      end
    end else if (!path_in.up) begin
      decoded.action = ACTION_HOLD;
      decoded.up_new = hold_expired;
      decoded.hold   = path_in.hold - 1'b1;
      decoded.tokens = '0;
    end else if (pipe_rate_entry.fixed) begin
      decoded.action = ACTION_PASS;
    end else if (pipe_rate_entry.kind != KIND_NONE) begin
      decoded.action = ACTION_CUT;
      decoded.rate_target = path_in.rate_current;
      decoded.step_i = '0;
      decoded.step_j = '0;
      decoded.bytes = '0;
      if (pipe_rate_entry.kind == KIND_LOSS) begin
        decoded.alpha = ALPHA_ONE;
      end
    end else begin
      decoded.action = ACTION_QUIET;
      decoded.step_i = quiet_i;
      decoded.step_j = quiet_j;
      decoded.bytes  = quiet_bytes;
      if ((quiet_i < regs_params.recovery_steps) && (quiet_j < regs_params.recovery_steps)) begin
        decoded.increase = INCREASE_FAST;
      end else if ((quiet_i > regs_params.recovery_steps) &&
                   (quiet_j > regs_params.recovery_steps)) begin
        decoded.increase = INCREASE_HYPER;
      end else begin
        decoded.increase = INCREASE_ADDITIVE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid_q <= 1'b0;
    end else begin
      decoded_valid_q <= pipe_rate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_rate_valid) begin
      decoded_q <= decoded;
    end
  end

  // Multiply for the cut, or for the share over three paths at enable
  assign product = PRODUCT_W'(decoded_q.rate_current) * PRODUCT_W'(decoded_q.alpha) +
      PRODUCT_W'((decoded_q.action == ACTION_ENABLE_THIRD) ?
      THIRD_LOW[decoded_q.rate_target[THIRD_LOW_BITS-1:0]] : '0);

  // Raise the target and take the average
  always_comb begin
    case (decoded_q.increase)
      INCREASE_HYPER: raised_sum = decoded_q.rate_target + regs_params.rate_hai;
      INCREASE_ADDITIVE: raised_sum = decoded_q.rate_target + regs_params.rate_ai;
      default: raised_sum = {1'b0, decoded_q.rate_target};
    endcase
  end

  assign raised_target = (raised_sum > (RATE_W + 1)'(regs_params.line_rate)) ?
      regs_params.line_rate : raised_sum[RATE_W-1:0];
  assign increased_target = (decoded_q.increase == INCREASE_FAST) ?
      decoded_q.rate_target : raised_target;
  assign average = (decoded_q.rate_current + increased_target) >> 1;
  assign rise = (RATE_W + 2)'(average) - (RATE_W + 2)'(decoded_q.rate_current);
  assign rise_clamped = (rise < 0) ? '0 : rise[RATE_W-1:0];

  assign alpha_decayed = decoded_q.alpha - (decoded_q.alpha >> regs_params.alpha_shift);

  always_comb begin
    multiplied = '{
        first: decoded_q.first,
        path: decoded_q.path,
        action: decoded_q.action,
        fixed: decoded_q.fixed,
        up_new: decoded_q.up_new,
        hold: decoded_q.hold,
        rate_current: decoded_q.rate_current,
        rate_target: decoded_q.rate_target,
        amount: '0,
        alpha: decoded_q.alpha,
        step_i: decoded_q.step_i,
        step_j: decoded_q.step_j,
        tokens: decoded_q.tokens,
        bytes: decoded_q.bytes,
        headroom: decoded_q.headroom
    };
    case (decoded_q.action)
      ACTION_CUT: begin
        multiplied.amount = product[ALPHA_W+:RATE_W];
        multiplied.alpha  = alpha_decayed + (ALPHA_ONE >> regs_params.alpha_shift);
      end
      ACTION_QUIET: begin
        multiplied.amount = rise_clamped;
        multiplied.rate_target = increased_target;
        multiplied.alpha = alpha_decayed;
      end
      ACTION_ENABLE_THIRD: begin
        multiplied.amount = RATE_W'(product[PRODUCT_W-1:ALPHA_W+1]);
        multiplied.alpha  = ALPHA_ONE;
      end
      ACTION_ENABLE_SHARE: begin
        multiplied.alpha = ALPHA_ONE;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiplied_valid_q <= 1'b0;
    end else begin
      multiplied_valid_q <= decoded_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_valid_q) begin
      multiplied_q <= multiplied;
    end
  end

  // Carry the headroom M - S from path to path of one tick
  assign headroom_now = multiplied_q.first ? multiplied_q.headroom : headroom_q;
  assign headroom_clamped = (headroom_now < 0) ? '0 : headroom_now[HEADROOM_W-2:0];
  assign limited_rise = ((HEADROOM_W - 1)'(multiplied_q.amount) < headroom_clamped) ?
      multiplied_q.amount : headroom_clamped[RATE_W-1:0];

  assign cut_rate = (multiplied_q.rate_current - multiplied_q.amount < regs_params.rate_min) ?
      regs_params.rate_min : multiplied_q.rate_current - multiplied_q.amount;

  // Rate at enable
  assign dcqcn_cap = (regs_params.rate_init < regs_params.rate_min) ?
      regs_params.rate_min : regs_params.rate_init;
  assign enable_cap = (multiplied_q.fixed || (dcqcn_cap > regs_params.line_rate)) ?
      regs_params.line_rate : dcqcn_cap;

  always_comb begin
    case (multiplied_q.action)
      ACTION_ENABLE_THIRD: enable_rate = multiplied_q.amount;
      default: enable_rate = multiplied_q.rate_target;
    endcase
  end

  always_comb begin
    case (multiplied_q.action)
      ACTION_QUIET: new_rate = multiplied_q.rate_current + limited_rise;
      ACTION_CUT: new_rate = cut_rate;
      ACTION_DOWN: new_rate = multiplied_q.fixed ? multiplied_q.rate_current : regs_params.rate_min;
      ACTION_ENABLE_SHARE, ACTION_ENABLE_THIRD:
      new_rate = (enable_rate < enable_cap) ? enable_rate : enable_cap;
      default: new_rate = multiplied_q.rate_current;
    endcase
  end

  // Update the headroom by the path's old share less its new one
  assign old_up = (multiplied_q.action == ACTION_DOWN) || (multiplied_q.action == ACTION_CUT) ||
      (multiplied_q.action == ACTION_QUIET) ||
      ((multiplied_q.action == ACTION_PASS) && multiplied_q.up_new);
  assign old_share = old_up ? multiplied_q.rate_current : '0;
  assign new_share = multiplied_q.up_new ? new_rate : '0;

  always_comb begin
    if (multiplied_q.action == ACTION_QUIET) begin
      headroom_next = headroom_now - HEADROOM_W'(limited_rise);
    end else begin
      headroom_next = headroom_now + HEADROOM_W'(old_share) - HEADROOM_W'(new_share);
    end
  end

  assign headroom_update = multiplied_valid_q && (multiplied_q.action != ACTION_ENABLE_SHARE) &&
      (multiplied_q.action != ACTION_ENABLE_THIRD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_q <= '0;
    end else if (headroom_update) begin
      headroom_q <= headroom_next;
    end
  end

  always_comb begin
    finished = '{
        path: multiplied_q.path,
        up: multiplied_q.up_new,
        hold: multiplied_q.hold,
        rate_current: new_rate,
        rate_target: multiplied_q.rate_target,
        alpha: multiplied_q.alpha,
        step_i: multiplied_q.step_i,
        step_j: multiplied_q.step_j,
        tokens: multiplied_q.tokens,
        bytes: multiplied_q.bytes,
        cut: (multiplied_q.action == ACTION_CUT),
        down: (multiplied_q.action == ACTION_DOWN)
    };
    if ((multiplied_q.action == ACTION_ENABLE_SHARE) ||
        (multiplied_q.action == ACTION_ENABLE_THIRD)) begin
      finished.rate_target = new_rate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished_valid_q <= 1'b0;
    end else begin
      finished_valid_q <= multiplied_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (multiplied_valid_q) begin
      finished_q <= finished;
    end
  end

  // Reciprocal of the new rate, after the last stage's flops
  frb_cc_recip u_recip (
      .rate     (finished_q.rate_current),
      .recip    (recip),
      .recip_exp(recip_exp)
  );

  assign rate_pipe_valid = finished_valid_q;

  assign rate_pipe_result = '{
          path: finished_q.path,
          rate: '{
              up: finished_q.up,
              hold: finished_q.hold,
              rate_current: finished_q.rate_current,
              rate_target: finished_q.rate_target,
              alpha: finished_q.alpha,
              step_i: finished_q.step_i,
              step_j: finished_q.step_j,
              recip: recip,
              recip_exp: recip_exp
          },
          tokens: finished_q.tokens,
          bytes: finished_q.bytes,
          cut: finished_q.cut,
          down: finished_q.down
      };

  assign rate_regs_cut = finished_valid_q && finished_q.cut;
  assign rate_regs_path_down = finished_valid_q && finished_q.down;

endmodule
