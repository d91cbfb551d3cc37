// Maintenance controller proof

module frb_fv_maint
  import frb_pkg::*;
#(
    parameter int SETS = 4,
    parameter int START_BOUND = 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      top_mnt_en,
    input logic       [NUM_MNT_ORG-1:0]              org_mnt_cmd_valid,
    input maint_cmd_t [NUM_MNT_ORG-1:0]              org_mnt_cmd,
    input logic       [ NUM_SLICES-1:0]              slc_mnt_req_ready,
    input logic       [ NUM_SLICES-1:0]              slc_mnt_rsp_valid,
    input rsp_t       [ NUM_SLICES-1:0]              slc_mnt_rsp,
    input logic       [ NUM_SLICES-1:0][NUM_WBB-1:0] slc_mnt_wbb_busy,
    input logic                                      regs_mnt_acc_valid,
    input reg_acc_t                                  regs_mnt_acc
);

  localparam int NUM_ORG = NUM_MNT_ORG + 1;
  localparam int ORG_SW = NUM_MNT_ORG;
  localparam int GAP_W = 4;

  logic      [NUM_MNT_ORG-1:0] mnt_org_cmd_ready;
  logic      [NUM_MNT_ORG-1:0] mnt_org_cmd_done;
  logic      [ NUM_SLICES-1:0] mnt_slc_req_valid;
  req_flit_t [ NUM_SLICES-1:0] mnt_slc_req_flit;
  logic                        mnt_regs_acc_ready;
  logic      [ APB_DATA_W-1:0] mnt_regs_acc_rdata;
  logic                        mnt_regs_acc_err;
  logic                        mnt_regs_busy;
  logic                        mnt_regs_done;

  frb_maint #(.SETS(SETS)) dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Arrivals: an engine's valid while none of its commands waits, or a START write
  logic [NUM_ORG-1:0] arrive;
  logic [NUM_ORG-1:0] done;
  logic [NUM_ORG-1:0] waiting_q;
  logic               sw_start;

  assign sw_start = regs_mnt_acc_valid && regs_mnt_acc.write && !mnt_regs_acc_err
      && (regs_mnt_acc.addr[APB_ADDR_W-1:2] == REG_MAINT_CMD[APB_ADDR_W-1:2])
      && regs_mnt_acc.strb[APB_DATA_W/8-1] && regs_mnt_acc.wdata[APB_DATA_W-1];

  always_comb begin
    for (int o = 0; o < NUM_MNT_ORG; o++) begin
      arrive[o] = org_mnt_cmd_valid[o] && !waiting_q[o];
      done[o]   = mnt_org_cmd_done[o];
    end
    arrive[ORG_SW] = sw_start;
    done[ORG_SW]   = mnt_regs_done;
  end

  // Arrival order, kept by the reference shared with the bound checker
  logic any_done;
  logic done_in_order;
  logic overflow;

  assign any_done = (done != '0);

  frb_maint_order_ref #(
      .NUM_ORG(NUM_ORG)
  ) u_order_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .arrive       (arrive),
      .done         (done),
      .done_in_order(done_in_order),
      .slot_overflow(overflow)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int o = 0; o < NUM_MNT_ORG; o++) begin
        if (arrive[o]) begin
          waiting_q[o] <= 1'b1;
        end else if (mnt_org_cmd_ready[o]) begin
          waiting_q[o] <= 1'b0;
        end
      end
    end
  end

  // Cycles in which a command is queued, maintenance is enabled and none runs
  logic [GAP_W-1:0] gap_q;
  logic             running;

  // The controller state is zero when idle
  assign running = (dut.state_q != 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (top_mnt_en && (dut.pending_q != '0) && !running) begin
      gap_q <= gap_q + 1'b1;
    end else begin
      gap_q <= '0;
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Ordering: commands complete in arrival order, none completes unasked
  always @(posedge clk) if (rst_n) assert property (!any_done || done_in_order);
  // Progress: a queued command starts within the bound once none runs
  always @(posedge clk) if (rst_n) assert property (gap_q <= GAP_W'(START_BOUND));
  // An origin has at most one command running and one queued
  always @(posedge clk) if (rst_n) assert property (!overflow);

endmodule
