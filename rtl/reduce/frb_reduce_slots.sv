// Reduction slot table

module frb_reduce_slots
  import frb_reduce_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  job_cfg_t   regs_slots_cfg          [JOBS],
    input  logic       ingress_slots_desc_valid,
    output logic       ingress_slots_desc_ready,
    input  desc_t      ingress_slots_desc,
    output logic       slots_accum_op_valid,
    input  logic       slots_accum_op_ready,
    output slot_op_t   slots_accum_op,
    input  logic       regs_slots_clear_valid,
    output logic       regs_slots_clear_ready,
    input  clear_req_t regs_slots_clear,
    output job_event_t slots_regs_clear_done,
    output logic       slots_regs_result,
    output logic       slots_regs_resend,
    output logic       slots_regs_duplicate
);

  localparam int OP_COUNT_W = $clog2(OP_FIFO_DEPTH + 1);
  localparam int WALK_W = SLOT_W + 1;

  // S0 read
  logic                           desc_take_s0;
  logic          [    SLOT_W-1:0] desc_row_s0;

  // S1 decision
  logic                           desc_valid_s1_q;
  desc_t                          desc_s1_q;
  logic          [    SLOT_W-1:0] desc_row_s1_q;
  logic          [      RANK_W:0] workers_s1;
  slot_state_t                    ram_state_s1;
  logic                           bypass_hit_s1;
  slot_state_t                    state_s1;
  logic                           version_s1;
  logic          [    RANK_W-1:0] rank_s1;
  slot_version_t                  current_s1;
  logic                           seen_s1;
  logic                           empty_s1;
  logic                           complete_s1;
  logic                           take_s1;
  logic                           write_s1;
  act_e                           act_s1;
  slot_state_t                    state_next_s1;
  slot_op_t                       op_s1;

  // Bypass of the last S1 write
  logic                           bypass_valid_q;
  logic          [    SLOT_W-1:0] bypass_row_q;
  slot_state_t                    bypass_state_q;

  // Op FIFO
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker, which asserts it in S1
  logic                           op_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [OP_COUNT_W-1:0] op_count;

  // CLEAR walker
  logic                           walk_take;
  logic                           walk_active_q;
  logic          [     JOB_W-1:0] walk_job_q;
  logic          [    SLOT_W-1:0] walk_row_q;
  logic          [    WALK_W-1:0] walk_left_q;
  logic                           walk_write;
  logic                           walk_last;
  logic                           walk_done_q;

  // Slot RAM write port
  logic                           ram_we;
  logic          [    SLOT_W-1:0] ram_waddr;
  slot_state_t                    ram_wdata;

  // Take a descriptor only with FIFO room for it and the op in S1
  assign ingress_slots_desc_ready = ({1'b0, op_count} + (OP_COUNT_W + 1)'(desc_valid_s1_q)) <
      (OP_COUNT_W + 1)'(OP_FIFO_DEPTH);
  assign desc_take_s0 = ingress_slots_desc_valid && ingress_slots_desc_ready;
  assign desc_row_s0 = regs_slots_cfg[ingress_slots_desc.hdr.job].base + ingress_slots_desc.hdr.slot;

  // Move S0 to S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_s1_q <= 1'b0;
    end else begin
      desc_valid_s1_q <= desc_take_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take_s0) begin
      desc_s1_q     <= ingress_slots_desc;
      desc_row_s1_q <= desc_row_s0;
    end
  end

  // Slot state RAM
  frb_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .re   (desc_take_s0),
      .raddr(desc_row_s0),
      .rdata(ram_state_s1),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask({SLOT_STATE_W{1'b1}})
  );

  // Take the last write when the RAM read it in the cycle of that write
  assign bypass_hit_s1 = bypass_valid_q && (bypass_row_q == desc_row_s1_q);
  assign state_s1 = bypass_hit_s1 ? bypass_state_q : ram_state_s1;

  // Decide per the slot protocol
  assign workers_s1 = regs_slots_cfg[desc_s1_q.hdr.job].workers;
  assign version_s1 = desc_s1_q.hdr.version;
  assign rank_s1 = desc_s1_q.hdr.rank;
  assign current_s1 = state_s1.version[version_s1];
  assign seen_s1 = current_s1.seen[rank_s1];
  assign empty_s1 = (current_s1.count == '0);
  assign complete_s1 = ({1'b0, current_s1.count} + 1'b1) == workers_s1;
  assign take_s1 = !seen_s1;
  assign write_s1 = desc_valid_s1_q && take_s1;

  always_comb begin
    case ({
      seen_s1, empty_s1
    })
      2'b01:   act_s1 = ACT_STORE;
      2'b00:   act_s1 = ACT_ADD;
      2'b11:   act_s1 = ACT_RESEND;
      default: act_s1 = ACT_DROP;
    endcase
  end

  always_comb begin
    state_next_s1 = state_s1;
    state_next_s1.version[version_s1].seen[rank_s1] = 1'b1;
    state_next_s1.version[!version_s1].seen[rank_s1] = 1'b0;
    state_next_s1.version[version_s1].count = complete_s1 ? '0 : current_s1.count + 1'b1;
  end

  // Build the op
  always_comb begin
    op_s1 = '{
        act: act_s1,
        result: take_s1 && complete_s1,
        hdr: desc_s1_q.hdr,
        slot_index: desc_row_s1_q,
        buf_addr: desc_s1_q.buf_addr,
        beats: regs_slots_cfg[desc_s1_q.hdr.job].beats,
        op: regs_slots_cfg[desc_s1_q.hdr.job].op,
        lane: regs_slots_cfg[desc_s1_q.hdr.job].lane
    };
  end

  assign slots_regs_result = desc_valid_s1_q && op_s1.result;
  assign slots_regs_resend = desc_valid_s1_q && (act_s1 == ACT_RESEND);
  assign slots_regs_duplicate = desc_valid_s1_q && (act_s1 == ACT_DROP);

  // Hold the last S1 write for the read of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_q <= 1'b0;
    end else begin
      bypass_valid_q <= write_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_s1) begin
      bypass_row_q   <= desc_row_s1_q;
      bypass_state_q <= state_next_s1;
    end
  end

  // Queue ops for the accumulator
  frb_fifo #(
      .T    (slot_op_t),
      .DEPTH(OP_FIFO_DEPTH)
  ) u_op_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(desc_valid_s1_q),
      .push_ready(op_push_ready),
      .push_data (op_s1),
      .pop_valid (slots_accum_op_valid),
      .pop_ready (slots_accum_op_ready),
      .pop_data  (slots_accum_op),
      .count     (op_count)
  );

  // Accept one walk at a time
  assign regs_slots_clear_ready = !walk_active_q;
  assign walk_take = regs_slots_clear_valid && regs_slots_clear_ready;

  // Zero one row a cycle while S1 leaves the write port free
  assign walk_write = walk_active_q && !write_s1;
  assign walk_last = (walk_left_q == WALK_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_left_q   <= '0;
      walk_done_q   <= 1'b0;
    end else begin
      walk_done_q <= walk_write && walk_last;
      if (walk_take) begin
        walk_active_q <= 1'b1;
        walk_left_q   <= regs_slots_clear.count;
      end else if (walk_write) begin
        walk_active_q <= !walk_last;
        walk_left_q   <= walk_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take) begin
      walk_job_q <= regs_slots_clear.job;
      walk_row_q <= regs_slots_clear.base;
    end else if (walk_write) begin
      walk_row_q <= walk_row_q + 1'b1;
    end
  end

  // Report the walk's job, which stays held through the done cycle
  assign slots_regs_clear_done = '{valid: walk_done_q, job: walk_job_q};

  // Share the write port, S1 first
  assign ram_we = write_s1 || walk_write;
  assign ram_waddr = write_s1 ? desc_row_s1_q : walk_row_q;
  assign ram_wdata = write_s1 ? state_next_s1 : '0;

endmodule
