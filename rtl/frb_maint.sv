// Maintenance controller

module frb_maint
  import frb_pkg::*;
#(
    parameter int SETS = SETS_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic top_mnt_en,

    // Commands from the engines
    input  logic       [NUM_MNT_ORG-1:0] org_mnt_cmd_valid,
    output logic       [NUM_MNT_ORG-1:0] mnt_org_cmd_ready,
    input  maint_cmd_t [NUM_MNT_ORG-1:0] org_mnt_cmd,
    output logic       [NUM_MNT_ORG-1:0] mnt_org_cmd_done,

    // Walker ops, one channel per slice
    output logic      [NUM_SLICES-1:0] mnt_slc_req_valid,
    input  logic      [NUM_SLICES-1:0] slc_mnt_req_ready,
    output req_flit_t [NUM_SLICES-1:0] mnt_slc_req_flit,

    // Acknowledgements, one per op
    input logic [NUM_SLICES-1:0] slc_mnt_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the response code is used
    input rsp_t [NUM_SLICES-1:0] slc_mnt_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write-back entries in use in each slice
    input logic [NUM_SLICES-1:0][NUM_WBB-1:0] slc_mnt_wbb_busy,

    // Register window
    input  logic                      regs_mnt_acc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // byte address bits 1:0 are ignored
    input  reg_acc_t                  regs_mnt_acc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      mnt_regs_acc_ready,
    output logic     [APB_DATA_W-1:0] mnt_regs_acc_rdata,
    output logic                      mnt_regs_acc_err,

    // Status and events
    output logic mnt_regs_busy,
    output logic mnt_regs_done
);

  // Software is the origin after the engines
  localparam int NUM_ORG = NUM_MNT_ORG + 1;
  localparam int ORG_SW = NUM_MNT_ORG;
  localparam int ORG_W = $clog2(NUM_ORG);
  localparam int WORD_W = APB_ADDR_W - 2;
  localparam int LO_W = APB_DATA_W - LINE_OFF_W;
  localparam int BYTES = APB_DATA_W / 8;
  localparam int HI_W = LA_W - LO_W;

  typedef enum logic [1:0] {
    C_IDLE,
    C_LOAD,
    C_RUN,
    C_DONE
  } ctrl_state_e;

  typedef logic [NUM_ORG-1:0] org_vec_t;

  // Register layouts
  typedef struct packed {
    logic              start;
    logic [19:0]       reserved_high;
    logic [PART_W-1:0] part;
    logic [2:0]        reserved_mid;
    logic              scope;
    logic [1:0]        reserved_low;
    maint_op_e         op;
  } cmd_reg_t;

  typedef struct packed {
    logic [28:0] reserved;
    logic        err;
    logic        done;
    logic        busy;
  } status_reg_t;

  // Queue in arrival order, where older_q[i][j] is set when origin i came before j
  org_vec_t                     pending_q;
  org_vec_t                     older_q       [NUM_ORG];
  org_vec_t                     arrive;
  org_vec_t                     oldest;
  logic        [     ORG_W-1:0] oldest_id;

  // Running command
  ctrl_state_e                  state_q;
  logic        [     ORG_W-1:0] cur_org_q;
  maint_op_e                    cur_op_q;
  logic                         cur_range_q;
  logic        [    PART_W-1:0] cur_part_q;
  logic        [      LA_W-1:0] cur_last_q;
  maint_cmd_t                   src_cmd;
  logic                         src_empty;
  logic                         load;
  logic                         load_walk;

  // Software registers
  maint_op_e                    sw_op_q;
  logic                         sw_scope_q;
  logic        [    PART_W-1:0] sw_part_q;
  logic        [      LA_W-1:0] sw_start_q;
  logic        [      LA_W-1:0] sw_end_q;
  logic                         sw_end_top_q;
  logic        [  END_LA_W-1:0] sw_end_la;
  logic                         sw_done_q;
  logic                         sw_err_q;
  logic                         sw_busy;

  // Register access
  logic        [    WORD_W-1:0] acc_word;
  logic                         is_cmd;
  logic                         is_start_lo;
  logic                         is_start_hi;
  logic                         is_end_lo;
  logic                         is_end_hi;
  logic                         is_status;
  logic                         mapped;
  logic                         acc_write;
  cmd_reg_t                     cmd_word;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of a write are dropped
  cmd_reg_t                     new_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [APB_DATA_W-1:0] start_lo_word;
  logic        [APB_DATA_W-1:0] start_hi_word;
  logic        [APB_DATA_W-1:0] end_lo_word;
  logic        [APB_DATA_W-1:0] end_hi_word;
  status_reg_t                  status_word;
  logic        [APB_DATA_W-1:0] cur_word;
  logic        [APB_DATA_W-1:0] new_word;
  logic                         sw_start;

  // Walkers
  logic        [NUM_SLICES-1:0] wlk_done;
  logic        [NUM_SLICES-1:0] wlk_err;
  logic                         all_done;

  // Decode the register access
  assign acc_word = regs_mnt_acc.addr[APB_ADDR_W-1:2];
  assign is_cmd = (acc_word == REG_MAINT_CMD[APB_ADDR_W-1:2]);
  assign is_start_lo = (acc_word == REG_MAINT_START_LO[APB_ADDR_W-1:2]);
  assign is_start_hi = (acc_word == REG_MAINT_START_HI[APB_ADDR_W-1:2]);
  assign is_end_lo = (acc_word == REG_MAINT_END_LO[APB_ADDR_W-1:2]);
  assign is_end_hi = (acc_word == REG_MAINT_END_HI[APB_ADDR_W-1:2]);
  assign is_status = (acc_word == REG_MAINT_STATUS[APB_ADDR_W-1:2]);
  assign mapped = is_cmd || is_start_lo || is_start_hi || is_end_lo || is_end_hi || is_status;

  assign sw_busy = pending_q[ORG_SW] || ((state_q != C_IDLE) && (cur_org_q == ORG_W'(ORG_SW)));

  always_comb begin
    cmd_word         = '0;
    cmd_word.op      = sw_op_q;
    cmd_word.scope   = sw_scope_q;
    cmd_word.part    = sw_part_q;
    start_lo_word    = {sw_start_q[LO_W-1:0], LINE_OFF_W'(0)};
    start_hi_word    = APB_DATA_W'(sw_start_q[LA_W-1:LO_W]);
    end_lo_word      = {sw_end_q[LO_W-1:0], LINE_OFF_W'(0)};
    end_hi_word      = APB_DATA_W'({sw_end_top_q, sw_end_q[LA_W-1:LO_W]});
    status_word      = '0;
    status_word.busy = sw_busy;
    status_word.done = sw_done_q;
    status_word.err  = sw_err_q;

    case (1'b1)
      is_cmd:      cur_word = cmd_word;
      is_start_lo: cur_word = start_lo_word;
      is_start_hi: cur_word = start_hi_word;
      is_end_lo:   cur_word = end_lo_word;
      is_end_hi:   cur_word = end_hi_word;
      is_status:   cur_word = status_word;
      default:     cur_word = '0;
    endcase

    // Keep the bytes whose strobe is low
    for (int b = 0; b < BYTES; b++) begin
      new_word[b*8+:8] = regs_mnt_acc.strb[b] ? regs_mnt_acc.wdata[b*8+:8] : cur_word[b*8+:8];
    end
    new_cmd = cmd_reg_t'(new_word);
  end

  // Refuse unmapped addresses, status writes and command writes while busy
  always_comb begin
    mnt_regs_acc_err = 1'b0;
    if (!mapped) begin
      mnt_regs_acc_err = 1'b1;
    end else if (regs_mnt_acc.write && (is_status || sw_busy)) begin
      mnt_regs_acc_err = 1'b1;
    end
    if (!regs_mnt_acc_valid) begin
      mnt_regs_acc_err = 1'b0;
    end
  end

  assign mnt_regs_acc_ready = 1'b1;
  assign mnt_regs_acc_rdata = (regs_mnt_acc_valid && mapped) ? cur_word : '0;
  assign acc_write = regs_mnt_acc_valid && regs_mnt_acc.write && !mnt_regs_acc_err;
  // START counts only when its own byte is written
  assign sw_start = acc_write && is_cmd && regs_mnt_acc.strb[BYTES-1] && new_cmd.start;

  // Write the software registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_op_q      <= MNT_CLEAN;
      sw_scope_q   <= 1'b0;
      sw_part_q    <= '0;
      sw_start_q   <= '0;
      sw_end_q     <= '0;
      sw_end_top_q <= 1'b0;
    end else if (acc_write) begin
      if (is_cmd) begin
        sw_op_q    <= new_cmd.op;
        sw_scope_q <= new_cmd.scope;
        sw_part_q  <= new_cmd.part;
      end
      if (is_start_lo) begin
        sw_start_q[LO_W-1:0] <= new_word[APB_DATA_W-1:LINE_OFF_W];
      end
      if (is_start_hi) begin
        sw_start_q[LA_W-1:LO_W] <= new_word[HI_W-1:0];
      end
      if (is_end_lo) begin
        sw_end_q[LO_W-1:0] <= new_word[APB_DATA_W-1:LINE_OFF_W];
      end
      if (is_end_hi) begin
        sw_end_q[LA_W-1:LO_W] <= new_word[HI_W-1:0];
        sw_end_top_q          <= new_word[HI_W];
      end
    end
  end

  // Set DONE and ERR, which a new start clears
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_done_q <= 1'b0;
      sw_err_q  <= 1'b0;
    end else if (sw_start) begin
      sw_done_q <= 1'b0;
      sw_err_q  <= 1'b0;
    end else if (cur_org_q == ORG_W'(ORG_SW)) begin
      if (state_q == C_DONE) begin
        sw_done_q <= 1'b1;
      end
      if ((state_q == C_RUN) && (wlk_err != '0)) begin
        sw_err_q <= 1'b1;
      end
    end
  end

  // Take an end with address bit 40 set as 2^40, whatever its other bits hold
  assign sw_end_la = sw_end_top_q ? (END_LA_W'(1) << LA_W) : {1'b0, sw_end_q};

  // Queue new commands. An engine's command arrives when its valid rises.
  always_comb begin
    for (int o = 0; o < NUM_MNT_ORG; o++) begin
      arrive[o] = org_mnt_cmd_valid[o] && !pending_q[o];
    end
    arrive[ORG_SW] = sw_start;
  end

  // Pick the oldest queued command
  always_comb begin
    oldest    = '0;
    oldest_id = '0;
    for (int i = 0; i < NUM_ORG; i++) begin
      oldest[i] = pending_q[i];
      for (int j = 0; j < NUM_ORG; j++) begin
        if ((j != i) && pending_q[j] && older_q[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
    for (int i = NUM_ORG - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        oldest_id = ORG_W'(i);
      end
    end
  end

  assign load = (state_q == C_LOAD);

  // Track arrival order among the queued commands
  for (genvar i = 0; i < NUM_ORG; i++) begin : g_queue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[i] <= 1'b0;
      end else if (arrive[i]) begin
        pending_q[i] <= 1'b1;
      end else if (load && (cur_org_q == ORG_W'(i))) begin
        pending_q[i] <= 1'b0;
      end
    end

    // Arrivals in one cycle queue in origin order behind those already queued
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q[i] <= '0;
      end else if (arrive != '0) begin
        for (int j = 0; j < NUM_ORG; j++) begin
          if (arrive[i]) begin
            older_q[i][j] <= arrive[j] && (i < j);
          end else if (arrive[j]) begin
            older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // Take the command from its origin
  always_comb begin
    src_cmd = '0;
    if (cur_org_q == ORG_W'(ORG_SW)) begin
      src_cmd.op       = sw_op_q;
      src_cmd.by_range = sw_scope_q;
      src_cmd.part     = sw_part_q;
      src_cmd.start_la = sw_start_q;
      src_cmd.end_la   = sw_end_la;
    end else begin
      for (int o = 0; o < NUM_MNT_ORG; o++) begin
        if (cur_org_q == ORG_W'(o)) begin
          src_cmd = org_mnt_cmd[o];
        end
      end
    end
  end

  assign src_empty = src_cmd.by_range && !({1'b0, src_cmd.start_la} < src_cmd.end_la);
  assign load_walk = load && !src_empty;
  assign all_done  = (wlk_done == '1);

  // Step the running command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= C_IDLE;
      cur_org_q <= '0;
    end else begin
      unique case (state_q)
        C_IDLE: begin
          if (top_mnt_en && (pending_q != '0)) begin
            state_q   <= C_LOAD;
            cur_org_q <= oldest_id;
          end
        end
        C_LOAD: begin
          state_q <= src_empty ? C_DONE : C_RUN;
        end
        C_RUN: begin
          if (all_done) begin
            state_q <= C_DONE;
          end
        end
        C_DONE: begin
          state_q <= C_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_op_q    <= MNT_CLEAN;
      cur_range_q <= 1'b0;
      cur_part_q  <= '0;
      cur_last_q  <= '0;
    end else if (load) begin
      cur_op_q    <= src_cmd.op;
      cur_range_q <= src_cmd.by_range;
      cur_part_q  <= src_cmd.part;
      cur_last_q  <= LA_W'(src_cmd.end_la - 1'b1);
    end
  end

  // Accept an engine's command when it starts, and report completion
  always_comb begin
    for (int o = 0; o < NUM_MNT_ORG; o++) begin
      mnt_org_cmd_ready[o] = load && (cur_org_q == ORG_W'(o));
      mnt_org_cmd_done[o]  = (state_q == C_DONE) && (cur_org_q == ORG_W'(o));
    end
  end

  assign mnt_regs_done = (state_q == C_DONE) && (cur_org_q == ORG_W'(ORG_SW));
  assign mnt_regs_busy = (pending_q != '0) || (state_q != C_IDLE);

  // Walkers
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_walker
    frb_maint_walker #(
        .SETS (SETS),
        .SLICE(SLICE_W'(s))
    ) u_walker (
        .clk                  (clk),
        .rst_n                (rst_n),
        .mnt_wlk_load         (load_walk),
        .mnt_wlk_load_by_range(src_cmd.by_range),
        .mnt_wlk_load_start_la(src_cmd.start_la),
        .mnt_wlk_load_end_la  (src_cmd.end_la),
        .mnt_wlk_by_range     (cur_range_q),
        .mnt_wlk_op           (cur_op_q),
        .mnt_wlk_part         (cur_part_q),
        .mnt_wlk_last_la      (cur_last_q),
        .mnt_wlk_clear        (state_q == C_DONE),
        .wlk_slc_req_valid    (mnt_slc_req_valid[s]),
        .slc_wlk_req_ready    (slc_mnt_req_ready[s]),
        .wlk_slc_req_flit     (mnt_slc_req_flit[s]),
        .slc_wlk_rsp_valid    (slc_mnt_rsp_valid[s]),
        .slc_wlk_rsp_resp     (slc_mnt_rsp[s].resp),
        .slc_wlk_wbb_busy     (slc_mnt_wbb_busy[s]),
        .wlk_mnt_done         (wlk_done[s]),
        .wlk_mnt_err          (wlk_err[s])
    );
  end

endmodule
