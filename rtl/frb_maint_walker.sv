// Maintenance walker of one slice

module frb_maint_walker
  import frb_pkg::*;
#(
    parameter  int                 SETS  = SETS_FULL,
    parameter  logic [SLICE_W-1:0] SLICE = '0,
    localparam int                 SET_W = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    // Command from the controller
    input logic                     mnt_wlk_load,
    input logic                     mnt_wlk_load_by_range,
    input logic      [    LA_W-1:0] mnt_wlk_load_start_la,
    input logic      [END_LA_W-1:0] mnt_wlk_load_end_la,
    input logic                     mnt_wlk_by_range,
    input maint_op_e                mnt_wlk_op,
    input logic      [  PART_W-1:0] mnt_wlk_part,
    input logic      [    LA_W-1:0] mnt_wlk_last_la,
    input logic                     mnt_wlk_clear,

    // Ops into the slice's maintenance channel
    output logic      wlk_slc_req_valid,
    input  logic      slc_wlk_req_ready,
    output req_flit_t wlk_slc_req_flit,

    // Acknowledgements and write-back entries of the slice
    input logic                    slc_wlk_rsp_valid,
    input axi_resp_e               slc_wlk_rsp_resp,
    input logic      [NUM_WBB-1:0] slc_wlk_wbb_busy,

    // Walk finished and its write-back entries drained
    output logic wlk_mnt_done,
    output logic wlk_mnt_err
);

  localparam int GROUP_W = LA_W - SLICE_W;
  localparam int PART_POS_W = SET_W + WAY_W;
  localparam int OUT_W = 5;

  typedef enum logic [2:0] {
    W_IDLE,
    W_WALK,
    W_ACK,
    W_WBB,
    W_DONE
  } walk_state_e;

  walk_state_e               state_q;
  logic        [GROUP_W-1:0] pos_q;
  logic                      offer_q;
  logic        [  OUT_W-1:0] out_cnt_q;
  logic        [NUM_WBB-1:0] snap_q;

  logic                      req_fire;
  logic                      step;
  logic        [GROUP_W-1:0] group;
  logic        [   LA_W-1:0] line_la;
  logic        [GROUP_W-1:0] next_pos;
  logic        [GROUP_W-1:0] last_group;
  logic                      last_in_range;
  logic                      range_more;
  logic                      part_more;
  logic                      more;
  logic                      next_offer;
  logic        [GROUP_W-1:0] load_group;
  logic        [   LA_W-1:0] load_la;
  logic                      load_offer;
  maint_arg_t                arg;

  // Line of this slice in a group of four
  function automatic logic [LA_W-1:0] own_line(input logic [GROUP_W-1:0] g);
    return {g, SLICE ^ slice_of({g, 2'b00})};
  endfunction

  assign req_fire = wlk_slc_req_valid && slc_wlk_req_ready;

  // Hold a new op back while the acknowledgement counter is full. An offered op
  // stays offered, because the counter only falls until the op is taken.
  assign wlk_slc_req_valid = offer_q && (out_cnt_q != '1);

  // Step past a taken op, or past a line that lies outside the range
  assign step = (state_q == W_WALK) && (req_fire || !offer_q);

  // Build the offered op
  assign group = mnt_wlk_by_range ? pos_q : GROUP_W'(pos_q[PART_POS_W-1:WAY_W]);
  assign line_la = own_line(group);

  always_comb begin
    arg                       = '0;
    arg.op                    = mnt_wlk_op;
    arg.by_way                = !mnt_wlk_by_range;
    arg.way                   = pos_q[WAY_W-1:0];

    wlk_slc_req_flit          = '0;
    wlk_slc_req_flit.hdr.kind = OP_MAINT;
    wlk_slc_req_flit.hdr.la   = line_la;
    wlk_slc_req_flit.hdr.part = mnt_wlk_part;
    wlk_slc_req_flit.hdr.arg  = arg;
    wlk_slc_req_flit.last     = 1'b1;
  end

  // Step to the next group. Only the group of the last line can hold a line past
  // the end, and the walk goes on while the position is below that group.
  assign next_pos = pos_q + 1'b1;
  assign last_group = mnt_wlk_last_la[LA_W-1:SLICE_W];
  assign last_in_range = (own_line(last_group) <= mnt_wlk_last_la);
  assign range_more = (pos_q < last_group);
  assign part_more = (pos_q[PART_POS_W-1:0] != '1);
  assign more = mnt_wlk_by_range ? range_more : part_more;
  assign next_offer = !mnt_wlk_by_range || (next_pos != last_group) || last_in_range;

  // Load the first position. The controller never loads an empty range.
  assign load_group = mnt_wlk_load_by_range ? mnt_wlk_load_start_la[LA_W-1:SLICE_W] : '0;
  assign load_la = own_line(load_group);
  assign load_offer = !mnt_wlk_load_by_range ||
      ((load_la >= mnt_wlk_load_start_la) && ({1'b0, load_la} < mnt_wlk_load_end_la));

  // Walk, wait for acknowledgements, then for the snapshotted entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      offer_q <= 1'b0;
      snap_q  <= '0;
    end else begin
      unique case (state_q)
        W_IDLE: begin
          if (mnt_wlk_load) begin
            state_q <= W_WALK;
            offer_q <= load_offer;
          end
        end
        W_WALK: begin
          if (step) begin
            offer_q <= more && next_offer;
            if (!more) begin
              state_q <= W_ACK;
            end
          end
        end
        W_ACK: begin
          if (out_cnt_q == '0) begin
            state_q <= W_WBB;
            snap_q  <= slc_wlk_wbb_busy;
          end
        end
        W_WBB: begin
          snap_q <= snap_q & slc_wlk_wbb_busy;
          if (snap_q == '0) begin
            state_q <= W_DONE;
          end
        end
        W_DONE: begin
          if (mnt_wlk_clear) begin
            state_q <= W_IDLE;
          end
        end
      endcase
    end
  end

  // Position in the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if ((state_q == W_IDLE) && mnt_wlk_load) begin
      pos_q <= load_group;
    end else if (step) begin
      pos_q <= next_pos;
    end
  end

  // Count ops not yet acknowledged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_cnt_q <= '0;
    end else if (req_fire != slc_wlk_rsp_valid) begin
      out_cnt_q <= req_fire ? out_cnt_q + 1'b1 : out_cnt_q - 1'b1;
    end
  end

  assign wlk_mnt_done = (state_q == W_DONE);
  assign wlk_mnt_err  = slc_wlk_rsp_valid && (slc_wlk_rsp_resp != RESP_OKAY);

endmodule
