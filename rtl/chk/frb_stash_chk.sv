// Stash engine checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

module frb_stash_chk
  import frb_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             top_stash_en,
    input logic                             stash_tvalid,
    input logic                             stash_tready,
    input logic                             stash_tlast,
    input logic                             stash_xbar_req_valid,
    input logic                             xbar_stash_req_ready,
    input logic       [   SLICE_W-1:0]      stash_xbar_req_slice,
    input req_flit_t                        stash_xbar_req_flit,
    input logic                             stash_xbar_req_hint,
    input logic       [   SLICE_W-1:0]      stash_xbar_req_hint_slice,
    input logic       [NUM_SLICES-1:0]      slc_stash_rsp_valid,
    input rsp_t       [NUM_SLICES-1:0]      slc_stash_rsp,
    input logic                             stash_mnt_cmd_valid,
    input logic                             mnt_stash_cmd_ready,
    input maint_cmd_t                       stash_mnt_cmd,
    input logic                             mnt_stash_cmd_done,
    input logic                             regs_stash_acc_valid,
    input logic                             stash_regs_acc_ready,
    input logic                             ring_en_q,
    input logic                             zero_wait_q,
    input logic                             pad_q,
    input logic       [          15:0]      prod_q,
    input logic       [          15:0]      cons_q,
    input logic       [          15:0]      issued_q,
    input logic       [           3:0]      size_q,
    input logic       [          15:0][1:0] ack_q,
    input logic       [           4:0]      in_flight,
    input logic                             stream_accept,
    input logic                             record_start,
    input logic       [           2:0]      record_beat
);

  localparam int TRACK = 16;
  localparam int BEATS = 4;

  logic                  flit_fire;
  logic [TRACK-1:0][1:0] ack_in;

  logic [     15:0]      ring_used;
  logic [     15:0]      prod_used;
  logic [     15:0]      ring_records;
  logic                  ring_taking;

  assign flit_fire = stash_xbar_req_valid && xbar_stash_req_ready;
  assign ring_used = issued_q - cons_q;
  assign prod_used = prod_q - cons_q;

  always_comb begin
    ack_in = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slc_stash_rsp_valid[s]) begin
        ack_in[slc_stash_rsp[s].wr_tag][slc_stash_rsp[s].rd_tag[0]] = 1'b1;
      end
    end
  end

  // Crossbar handshake
  // The consequents of the next-cycle checks admit a reset asserted between
  // the edges, which the simulator does not always disable (see tools/)
  a_flit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_xbar_req_valid && !xbar_stash_req_ready |=> !rst_n ||
      (stash_xbar_req_valid && $stable(
      stash_xbar_req_flit
  ) && $stable(
      stash_xbar_req_slice
  )));

  a_flit_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_xbar_req_valid |-> (stash_xbar_req_flit.hdr.kind == OP_STASH) &&
      stash_xbar_req_flit.hdr.full && (stash_xbar_req_flit.strb == '1) &&
      (stash_xbar_req_flit.last == stash_xbar_req_flit.half) &&
      (stash_xbar_req_slice == slice_of(
      stash_xbar_req_flit.hdr.la
  )));

  a_first_half_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    flit_fire && !stash_xbar_req_flit.half ##1 stash_xbar_req_valid |-> !rst_n ||
      (stash_xbar_req_flit.half && $stable(
      stash_xbar_req_flit.hdr
  )));

  // The hint names exactly next cycle's flit and its slice
  a_hint_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_xbar_req_hint |=> !rst_n ||
      (stash_xbar_req_valid && (stash_xbar_req_slice == $past(
      stash_xbar_req_hint_slice
  ))));

  a_no_hint_no_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !stash_xbar_req_hint |=> !rst_n || !stash_xbar_req_valid);

  // Stream and zeroing
  a_ready_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) stash_tready |-> top_stash_en);

  a_ready_low_while_zeroing :
  assert property (@(posedge clk) disable iff (!rst_n) zero_wait_q |-> !stash_tready);

  a_ready_low_while_padding :
  assert property (@(posedge clk) disable iff (!rst_n) pad_q |-> !stash_tready);

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_mnt_cmd_valid && !mnt_stash_cmd_ready |=> !rst_n ||
      (stash_mnt_cmd_valid && $stable(
      stash_mnt_cmd
  )));

  a_cmd_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) stash_mnt_cmd_valid |-> zero_wait_q);

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    mnt_stash_cmd_done |-> zero_wait_q && !stash_mnt_cmd_valid);

  a_cmd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_mnt_cmd_valid |-> (stash_mnt_cmd.op == MNT_ZERO) && stash_mnt_cmd.by_range &&
      (stash_mnt_cmd.end_la > {1'b0, stash_mnt_cmd.start_la}));

  // Registers answer at once
  a_reg_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) regs_stash_acc_valid |-> stash_regs_acc_ready);

  // Ring pointers
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 5'(TRACK));

  a_in_flight_exact :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q - prod_q == 16'(in_flight));

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_en_q |-> ring_used <= (16'd1 << size_q));

  a_cons_behind_prod :
  assert property (@(posedge clk) disable iff (!rst_n) prod_used <= ring_used);

  a_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (size_q >= 4'd1) && (size_q <= 4'd14));

  // Acknowledgements go to lines in flight, once each
  for (genvar t = 0; t < TRACK; t++) begin : g_track
    logic [3:0] age;
    assign age = 4'(t) - prod_q[3:0];

    a_ack_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) ack_in[t] != '0 |-> 5'(age) < in_flight);

    a_ack_once :
    assert property (@(posedge clk) disable iff (!rst_n) (ack_in[t] & ack_q[t]) == '0);

    a_idle_clear :
    assert property (@(posedge clk) disable iff (!rst_n) 5'(age) >= in_flight |-> ack_q[t] == '0);
  end

  // One acknowledgement per line in any cycle
  for (genvar a = 0; a < NUM_SLICES; a++) begin : g_rsp_a
    for (genvar b = a + 1; b < NUM_SLICES; b++) begin : g_rsp_b
      a_rsp_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        slc_stash_rsp_valid[a] && slc_stash_rsp_valid[b] |->
          {slc_stash_rsp[a].wr_tag, slc_stash_rsp[a].rd_tag[0]} !=
          {slc_stash_rsp[b].wr_tag, slc_stash_rsp[b].rd_tag[0]});
    end
  end

  // Stream protocol from the source
  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_tvalid && !stash_tready |=> !rst_n || (stash_tvalid && $stable(
      stash_tlast
  )));

  // cover points

  assign ring_records = 16'd1 << size_q;
  assign ring_taking = ring_en_q && !zero_wait_q;

  c_stash_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_start && ring_taking && (ring_used == ring_records));

  c_stash_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    record_start && ring_taking && (ring_used != ring_records) && (issued_q != '0) &&
      ((issued_q & (ring_records - 1'b1)) == '0));

  c_stash_short_record :
  cover property (@(posedge clk) disable iff (!rst_n)
    stream_accept && stash_tlast && (record_beat < 3'(BEATS - 1)));

  c_stash_long_record :
  cover property (@(posedge clk) disable iff (!rst_n)
    stream_accept && (record_beat == 3'(BEATS)));

endmodule

bind frb_stash frb_stash_chk u_frb_stash_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .top_stash_en             (top_stash_en),
    .stash_tvalid             (stash_tvalid),
    .stash_tready             (stash_tready),
    .stash_tlast              (stash_tlast),
    .stash_xbar_req_valid     (stash_xbar_req_valid),
    .xbar_stash_req_ready     (xbar_stash_req_ready),
    .stash_xbar_req_slice     (stash_xbar_req_slice),
    .stash_xbar_req_flit      (stash_xbar_req_flit),
    .stash_xbar_req_hint      (stash_xbar_req_hint),
    .stash_xbar_req_hint_slice(stash_xbar_req_hint_slice),
    .slc_stash_rsp_valid      (slc_stash_rsp_valid),
    .slc_stash_rsp            (slc_stash_rsp),
    .stash_mnt_cmd_valid      (stash_mnt_cmd_valid),
    .mnt_stash_cmd_ready      (mnt_stash_cmd_ready),
    .stash_mnt_cmd            (stash_mnt_cmd),
    .mnt_stash_cmd_done       (mnt_stash_cmd_done),
    .regs_stash_acc_valid     (regs_stash_acc_valid),
    .stash_regs_acc_ready     (stash_regs_acc_ready),
    .ring_en_q                (ring_en_q),
    .zero_wait_q              (zero_wait_q),
    .pad_q                    (pad_q),
    .prod_q                   (prod_q),
    .cons_q                   (cons_q),
    .issued_q                 (issued_q),
    .size_q                   (size_q),
    .ack_q                    (ack_q),
    .in_flight                (in_flight),
    .stream_accept            (accept),
    .record_start             (start),
    .record_beat              (beat)
);
