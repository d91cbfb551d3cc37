// Reduction engine checker

// Reset is sampled by the assertions as well as by the flops
/* verilator lint_off SYNCASYNCNET */

// A contribution with no output packet and the no-packet contributions ahead of it
// can leave 34 slots to issue (32 buffer rows and two beats in the skid buffer).
// Each slot takes at most two cycles at R because a write queue hold needs a slot
// issued two cycles before it, and up to 5 idle cycles, 2 cycles to W and 9 for its
// last queued beat to reach its bank follow, so 2 * 34 + 5 + 2 + 9 = 84.
module frb_reduce_chk
  import frb_reduce_pkg::*;
#(
    parameter int LEAVE_CYCLES = 84,
    localparam int COUNTERS = 6,
    localparam longint COUNTER_SHOW_CYCLES = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_tvalid,
    input logic                              in_tready,
    input logic                              in_tlast,
    input logic                              out_tvalid,
    input logic                              out_tready,
    input logic                              out_tlast,
    input logic                              ingress_regs_accepted,
    input logic                              ingress_malformed,
    input logic                              ingress_regs_disabled,
    input logic                              decide_s1,
    input logic                              slots_regs_result,
    input logic                              slots_regs_resend,
    input logic                              slots_regs_duplicate,
    input logic                              accum_retire,
    input logic                              op_end_w,
    input logic                              queue_push,
    input logic                              queue_pop,
    input logic [COUNTERS-1:0]               counter_event,
    input logic [COUNTERS-1:0][        31:0] counter_q
);

  localparam int RING = 256;
  localparam int RING_W = 8;
  localparam int DROP_RING = 64;
  localparam int DROP_RING_W = 6;
  localparam int QUEUE_RING = 8;
  localparam int QUEUE_RING_W = 3;

  // Last input beat of each packet until the check stage ends it
  longint        last_in_q        [RING];
  int            in_count_q;
  int            check_count_q;

  // Accepted packets in order, from the commit to their last event
  longint        acc_last_q       [RING];
  longint        acc_finish_q     [RING];
  logic          acc_sends_q      [RING];
  logic          acc_ended_q      [RING];
  logic          acc_queued_q     [RING];
  int            acc_last_push_q  [RING];
  int            acc_senders_q    [RING];
  int            senders_through_q[RING];
  int            acc_count_q;
  int            decided_count_q;
  int            ended_count_q;

  // Senders in order and the cycle that each one's last beat left
  int            senders_q;
  int            departed_q;
  longint        departed_at_q    [RING];

  // Write queue entries by push order and the accepted packet of each
  int            push_count_q;
  int            pop_count_q;
  int            push_owner_q     [QUEUE_RING];

  // Drops at the check stage, held until every accepted packet ahead is decided
  longint        drop_last_q      [DROP_RING];
  longint        drop_finish_q    [DROP_RING];
  int            drop_ahead_q     [DROP_RING];
  int            drop_head_q;
  int            drop_tail_q;

  // Results
  longint        now_q;
  logic          late_q;
  longint        late_cycles_q;
  longint        worst_q;
  longint        measured_q;
  logic          ring_overflow_q;

  logic          in_last;
  logic          departure;
  logic          check_drop;

  assign in_last    = in_tvalid && in_tready && in_tlast;
  assign departure  = out_tvalid && out_tready && out_tlast;
  assign check_drop = ingress_malformed || ingress_regs_disabled;

  function automatic logic [RING_W-1:0] ring(input int index);
    return RING_W'(index % RING);
  endfunction

  function automatic logic [DROP_RING_W-1:0] drop_ring(input int index);
    return DROP_RING_W'(index % DROP_RING);
  endfunction

  function automatic logic [QUEUE_RING_W-1:0] queue_ring(input int index);
    return QUEUE_RING_W'(index % QUEUE_RING);
  endfunction

  // Cycles from the later of the last beat and the departure of the nearest sender ahead
  // to the finish. A sender that has not departed by now leaves the figure negative.
  function automatic longint leave_cycles(input longint last, input longint finish,
                                          input int ahead);
    longint start;
    if (ahead > departed_q) begin
      return -1;
    end
    start = last;
    if ((ahead > 0) && (departed_at_q[ring(ahead - 1)] > start)) begin
      start = departed_at_q[ring(ahead - 1)];
    end
    return finish - start;
  endfunction

  function automatic longint later(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // Follow every packet from its last input beat to the cycle from which it has left
  // and its counter shows it
  always_ff @(posedge clk or negedge rst_n) begin
    int     index;
    int     owner;
    int     ahead;
    int     cleared;
    int     measured;
    logic   queued;
    longint late_cycles;
    if (!rst_n) begin
      in_count_q      <= 0;
      check_count_q   <= 0;
      acc_count_q     <= 0;
      decided_count_q <= 0;
      ended_count_q   <= 0;
      senders_q       <= 0;
      departed_q      <= 0;
      push_count_q    <= 0;
      pop_count_q     <= 0;
      drop_head_q     <= 0;
      drop_tail_q     <= 0;
      now_q           <= 0;
      late_q          <= 1'b0;
      late_cycles_q   <= 0;
      measured_q      <= 0;
      ring_overflow_q <= 1'b0;
    end else begin
      late_cycles = -1;
      measured    = 0;
      cleared     = -1;
      now_q <= now_q + 1;

      // Note the last input beat
      if (in_last) begin
        last_in_q[ring(in_count_q)] <= now_q;
        in_count_q <= in_count_q + 1;
      end

      // Note the departure of a sender's last beat
      if (departure) begin
        departed_at_q[ring(departed_q)] <= now_q;
        departed_q <= departed_q + 1;
      end

      // End the packet at the check stage
      if (ingress_regs_accepted) begin
        index = acc_count_q;
        acc_last_q[ring(index)]   <= last_in_q[ring(check_count_q)];
        acc_finish_q[ring(index)] <= now_q + COUNTER_SHOW_CYCLES;
        acc_ended_q[ring(index)]  <= 1'b0;
        acc_queued_q[ring(index)] <= 1'b0;
        acc_count_q   <= acc_count_q + 1;
        check_count_q <= check_count_q + 1;
      end else if (check_drop) begin
        drop_last_q[drop_ring(drop_tail_q)]   <= last_in_q[ring(check_count_q)];
        drop_finish_q[drop_ring(drop_tail_q)] <= now_q + COUNTER_SHOW_CYCLES;
        drop_ahead_q[drop_ring(drop_tail_q)]  <= acc_count_q;
        drop_tail_q   <= drop_tail_q + 1;
        check_count_q <= check_count_q + 1;
      end

      // Take the slot decision
      if (decide_s1) begin
        index = decided_count_q;
        acc_sends_q[ring(index)] <= slots_regs_result || slots_regs_resend;
        acc_senders_q[ring(index)] <= senders_q;
        senders_through_q[ring(index)] <= senders_q + int'(slots_regs_result || slots_regs_resend);
        if (slots_regs_duplicate) begin
          acc_finish_q[ring(index)] <= now_q + COUNTER_SHOW_CYCLES;
        end
        senders_q       <= senders_q + int'(slots_regs_result || slots_regs_resend);
        decided_count_q <= decided_count_q + 1;
      end

      // Write the oldest queued beat to its bank, the last one of an ended packet
      // included
      if (queue_pop) begin
        owner = push_owner_q[queue_ring(pop_count_q)];
        if (acc_queued_q[ring(owner)] && (acc_last_push_q[ring(owner)] == pop_count_q)) begin
          cleared = owner;
          acc_queued_q[ring(owner)] <= 1'b0;
          if (acc_ended_q[ring(owner)] && !acc_sends_q[ring(owner)]) begin
            late_cycles = later(late_cycles, leave_cycles(
                acc_last_q[ring(owner)], later(now_q, acc_finish_q[ring(owner)]),
                acc_senders_q[ring(owner)]));
            measured++;
          end
        end
        pop_count_q <= pop_count_q + 1;
      end

      // Queue a beat of the op in W
      if (queue_push) begin
        push_owner_q[queue_ring(push_count_q)] <= ended_count_q;
        acc_queued_q[ring(ended_count_q)] <= 1'b1;
        acc_last_push_q[ring(ended_count_q)] <= push_count_q;
        push_count_q <= push_count_q + 1;
      end

      // End the op in W, and measure a packet with no output and no beat left queued
      if (op_end_w) begin
        index = ended_count_q;
        queued = queue_push || (acc_queued_q[ring(index)] && (cleared != index));
        acc_ended_q[ring(index)] <= 1'b1;
        if (accum_retire && !queued) begin
          late_cycles = later(late_cycles, leave_cycles(
              acc_last_q[ring(index)], later(now_q, acc_finish_q[ring(index)]),
              acc_senders_q[ring(index)]));
          measured++;
        end
        ended_count_q <= ended_count_q + 1;
      end

      // Measure the oldest drop once its counter shows it and every accepted packet
      // ahead of it is decided
      if ((drop_head_q != drop_tail_q) && (drop_finish_q[drop_ring(drop_head_q)] <= now_q) &&
          (decided_count_q >= drop_ahead_q[drop_ring(drop_head_q)])) begin
        ahead = (drop_ahead_q[drop_ring(drop_head_q)] == 0) ? 0 :
            senders_through_q[ring(drop_ahead_q[drop_ring(drop_head_q)] - 1)];
        late_cycles = later(late_cycles, leave_cycles(
            drop_last_q[drop_ring(drop_head_q)], drop_finish_q[drop_ring(drop_head_q)], ahead));
        measured++;
        drop_head_q <= drop_head_q + 1;
      end

      late_q          <= late_cycles > longint'(LEAVE_CYCLES);
      late_cycles_q   <= late_cycles;
      measured_q      <= measured_q + longint'(measured);
      ring_overflow_q <= ((in_count_q - check_count_q) >= RING) ||
          ((acc_count_q - ended_count_q) >= RING) || ((drop_tail_q - drop_head_q) >= DROP_RING) ||
          ((senders_q - departed_q) >= RING) || ((push_count_q - pop_count_q) >= QUEUE_RING);
    end
  end

  // Keep the worst figure over resets, for the log
  initial worst_q = 0;

  always @(posedge clk) begin
    if (rst_n && (late_cycles_q > worst_q)) begin
      worst_q <= late_cycles_q;
    end
  end

  final
    $display("no-packet leave: worst %0d cycles, bound %0d, %0d packets in the last reset period",
             worst_q, LEAVE_CYCLES, measured_q);

  a_no_packet_leave :
  assert property (@(posedge clk) disable iff (!rst_n) !late_q)
  else $error("a contribution with no output packet left %0d cycles after its last beat or the packet ahead, bound %0d",
              late_cycles_q, LEAVE_CYCLES);

  a_leave_rings :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_overflow_q)
  else $error("more packets in flight than the checker follows");

  // The counters move the number of cycles that the bound counts on
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    a_counter_shows_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      counter_event[c] |-> ##COUNTER_SHOW_CYCLES counter_q[c] == $past(counter_q[c]) + 1'b1);
  end

endmodule

bind frb_reduce frb_reduce_chk u_frb_reduce_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .in_tvalid            (in_tvalid),
    .in_tready            (in_tready),
    .in_tlast             (in_tlast),
    .out_tvalid           (out_tvalid),
    .out_tready           (out_tready),
    .out_tlast            (out_tlast),
    .ingress_regs_accepted(ingress_regs_accepted),
    .ingress_malformed    (ingress_regs_malformed.valid),
    .ingress_regs_disabled(ingress_regs_disabled),
    .decide_s1            (u_slots.desc_valid_s1_q),
    .slots_regs_result    (slots_regs_result),
    .slots_regs_resend    (slots_regs_resend),
    .slots_regs_duplicate (slots_regs_duplicate),
    .accum_retire         (accum_regs_retire.valid),
    .op_end_w             (u_accum.valid_w_q && (u_accum.slot_w_q.retires || u_accum.slot_w_q.last_beat)),
    .queue_push           (u_accum.push_w),
    .queue_pop            (u_accum.wq_pop),
    .counter_event        (u_regs.counter_event),
    .counter_q            (u_regs.counter_q)
);
