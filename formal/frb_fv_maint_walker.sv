// Maintenance walker proof

module frb_fv_maint_walker
  import frb_pkg::*;
#(
    parameter int SETS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   mnt_wlk_load,
    input logic                   mnt_wlk_load_by_range,
    input logic      [  LA_W-1:0] mnt_wlk_load_start_la,
    input logic      [END_LA_W-1:0] mnt_wlk_load_end_la,
    input logic                   mnt_wlk_by_range,
    input maint_op_e              mnt_wlk_op,
    input logic      [PART_W-1:0] mnt_wlk_part,
    input logic      [  LA_W-1:0] mnt_wlk_last_la,
    input logic                   mnt_wlk_clear,
    input logic                   slc_wlk_req_ready,
    input logic                   slc_wlk_rsp_valid,
    input axi_resp_e              slc_wlk_rsp_resp,
    input logic      [NUM_WBB-1:0] slc_wlk_wbb_busy
);

  localparam int OPEN_W = 6;

  logic      wlk_slc_req_valid;
  req_flit_t wlk_slc_req_flit;
  logic      wlk_mnt_done;
  logic      wlk_mnt_err;

  frb_maint_walker #(
      .SETS (SETS),
      .SLICE('0)
  ) dut (
      .*
  );

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  // Command in hand, ops not yet acknowledged, and the entries busy since the
  // last acknowledgement (or the load when there is none)
  logic               active_q;
  logic [ OPEN_W-1:0] open_q;
  logic [NUM_WBB-1:0] snap_q;
  logic               req_fire;

  assign req_fire = wlk_slc_req_valid && slc_wlk_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      open_q   <= '0;
      snap_q   <= '0;
    end else begin
      if (mnt_wlk_load) begin
        active_q <= 1'b1;
      end else if (mnt_wlk_clear) begin
        active_q <= 1'b0;
      end
      open_q <= open_q + OPEN_W'(req_fire) - OPEN_W'(slc_wlk_rsp_valid);
      if (mnt_wlk_load || slc_wlk_rsp_valid) begin
        snap_q <= slc_wlk_wbb_busy;
      end else begin
        snap_q <= snap_q & slc_wlk_wbb_busy;
      end
    end
  end

  // Environment
  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);
  // The controller loads an idle walker, and clears it once it is done
  always_comb assume (!mnt_wlk_load || !active_q);
  always_comb assume (!mnt_wlk_clear || !active_q || wlk_mnt_done);
  // The slice acknowledges only ops it was given
  always_comb assume (!slc_wlk_rsp_valid || (open_q != '0));

  // Nothing lost: done only once every op is acknowledged
  always @(posedge clk) if (rst_n) assert property (!wlk_mnt_done || (open_q == '0));
  // Done only once the entries busy at the end of the walk have drained
  always @(posedge clk) if (rst_n) assert property (!wlk_mnt_done || (snap_q == '0));
  // Ops only for a command in hand
  always @(posedge clk) if (rst_n) assert property (!wlk_slc_req_valid || active_q);

endmodule
