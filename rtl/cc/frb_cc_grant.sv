// Congestion-control grant FIFO

module frb_cc_grant
  import frb_cc_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               pipe_grant_reserve,
    input  logic               pipe_grant_release,
    input  logic               pipe_grant_valid,
    input  grant_t             pipe_grant_entry,
    output logic               grant_pipe_credit,
    output logic               gr_tvalid,
    input  logic               gr_tready,
    output logic   [ GR_W-1:0] gr_tdata,
    output logic   [FLOWS-1:0] grant_sched_queued,
    output logic               grant_regs_taken,
    output logic   [MSS_W-1:0] grant_regs_length
);

  localparam int INDEX_W = (GRANT_FIFO_DEPTH > 1) ? $clog2(GRANT_FIFO_DEPTH) : 1;

  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic                  push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  grant_t                head;
  logic   [CREDIT_W-1:0] count;
  logic   [CREDIT_W-1:0] reserved_q;
  logic   [CREDIT_W-1:0] committed;
  logic                  out_fire;
  logic   [ INDEX_W-1:0] read_index_q;
  logic   [ INDEX_W-1:0] write_index;
  logic   [  FLOW_W-1:0] flows_q      [GRANT_FIFO_DEPTH];

  // A pass reserves its place before it decides, so a push always finds room
  frb_fifo #(
      .T    (grant_t),
      .DEPTH(GRANT_FIFO_DEPTH)
  ) u_grant_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pipe_grant_valid),
      .push_ready(push_ready),
      .push_data (pipe_grant_entry),
      .pop_valid (gr_tvalid),
      .pop_ready (gr_tready),
      .pop_data  (head),
      .count     (count)
  );

  assign out_fire = gr_tvalid && gr_tready;

  // Count reservations not yet pushed or released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (pipe_grant_reserve != (pipe_grant_valid || pipe_grant_release)) begin
      reserved_q <= pipe_grant_reserve ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  assign committed = count + reserved_q;
  assign grant_pipe_credit = (committed < CREDIT_W'(GRANT_FIFO_DEPTH));

  // Pack the head grant
  always_comb begin
    gr_tdata = '0;
    gr_tdata[GR_FLOW_LSB+:FLOW_W] = head.flow;
    gr_tdata[GR_PATH_LSB+:PATH_W] = head.path;
    gr_tdata[GR_LENGTH_LSB+:MSS_W] = head.length;
    gr_tdata[GR_SEQUENCE_LSB+:SEQ_W] = head.byte_sequence;
    gr_tdata[GR_TIME_LSB+:TIME_W] = head.time_stamp;
  end

  // Follow the FIFO's slots to see which flows have grants queued
  always_comb begin
    int slot;
    slot = int'(read_index_q) + int'(count);
    if (slot >= GRANT_FIFO_DEPTH) begin
      slot -= GRANT_FIFO_DEPTH;
    end
    write_index = INDEX_W'(slot);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
    end else if (out_fire) begin
      read_index_q <= (read_index_q == INDEX_W'(GRANT_FIFO_DEPTH - 1)) ? '0 : read_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_grant_valid) begin
      flows_q[write_index] <= pipe_grant_entry.flow;
    end
  end

  always_comb begin
    int age;
    grant_sched_queued = '0;
    for (int i = 0; i < GRANT_FIFO_DEPTH; i++) begin
      age = i - int'(read_index_q);
      if (age < 0) begin
        age += GRANT_FIFO_DEPTH;
      end
      if (age < int'(count)) begin
        grant_sched_queued[flows_q[i]] = 1'b1;
      end
    end
  end

  // Count grants taken on the stream
  assign grant_regs_taken  = out_fire;
  assign grant_regs_length = head.length;

endmodule
