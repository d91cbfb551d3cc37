// Slot table protocol proof

module frb_fv_reduce_slots
  import frb_reduce_pkg::*;
#(
    // Jobs in use
    parameter  int FV_JOB_W = 1,
    localparam int FV_JOBS  = 2 ** FV_JOB_W,
    localparam int RANGE_W  = SLOT_W + 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      ingress_slots_desc_valid,
    input logic       [FV_JOB_W-1:0] desc_job_low,
    input logic       [  SLOT_W-1:0] desc_slot,
    input logic                      desc_version,
    input logic       [  RANK_W-1:0] desc_rank,
    input logic       [   BUF_W-1:0] desc_buf_addr,
    input logic                      slots_accum_op_ready,
    input logic                      regs_slots_clear_valid,
    input clear_req_t                regs_slots_clear
);

  job_cfg_t   regs_slots_cfg           [JOBS];
  desc_t      ingress_slots_desc;
  logic       ingress_slots_desc_ready;
  logic       slots_accum_op_valid;
  slot_op_t   slots_accum_op;
  logic       regs_slots_clear_ready;
  job_event_t slots_regs_clear_done;
  logic       slots_regs_result;
  logic       slots_regs_resend;
  logic       slots_regs_duplicate;

  always_comb begin
    ingress_slots_desc             = '0;
    ingress_slots_desc.hdr.job     = JOB_W'(desc_job_low);
    ingress_slots_desc.hdr.slot    = desc_slot;
    ingress_slots_desc.hdr.version = desc_version;
    ingress_slots_desc.hdr.rank    = desc_rank;
    ingress_slots_desc.buf_addr    = desc_buf_addr;
  end

  frb_reduce_slots dut (.*);

  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;

  always_comb if (!init_q) assume (!rst_n);
  always_comb if (init_q) assume (rst_n);

  // Job configuration, held from the start; the jobs in use own disjoint
  // slot ranges inside the table, as the registers enforce
  job_cfg_t [FV_JOBS-1:0] cfg_q;

  always_ff @(posedge clk) cfg_q <= cfg_q;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      regs_slots_cfg[j] = (j < FV_JOBS) ? cfg_q[j] : '0;
    end
  end

  for (genvar j = 0; j < FV_JOBS; j++) begin : g_cfg
    always_comb assume (cfg_q[j].count != '0);
    always_comb assume ((RANGE_W'(cfg_q[j].base) + RANGE_W'(cfg_q[j].count)) <= RANGE_W'(SLOTS));
    always_comb assume (cfg_q[j].workers != '0);
    always_comb assume (cfg_q[j].workers <= (RANK_W + 1)'(RANKS));
    for (genvar k = 0; k < j; k++) begin : g_apart
      always_comb
        assume (((RANGE_W'(cfg_q[j].base) + RANGE_W'(cfg_q[j].count)) <=
          RANGE_W'(cfg_q[k].base)) || ((RANGE_W'(cfg_q[k].base) + RANGE_W'(cfg_q[k].count)) <=
          RANGE_W'(cfg_q[j].base)));
    end
  end

  // Descriptors passed the ingress checks and wait until taken
  frb_fv_held_stream #(
      .T(desc_t)
  ) u_desc_held (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ingress_slots_desc_valid),
      .ready(ingress_slots_desc_ready),
      .data (ingress_slots_desc)
  );
  always_comb assume ((SLOT_W + 1)'(desc_slot) < cfg_q[desc_job_low].count);
  always_comb assume ((RANK_W + 1)'(desc_rank) < cfg_q[desc_job_low].workers);

  // Clear requests name a range inside the table and wait until taken
  frb_fv_held_stream #(
      .T(clear_req_t)
  ) u_clear_held (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_slots_clear_valid),
      .ready(regs_slots_clear_ready),
      .data (regs_slots_clear)
  );
  always_comb
    assume (!regs_slots_clear_valid || ((regs_slots_clear.count != '0) &&
      ((RANGE_W'(regs_slots_clear.base) + RANGE_W'(regs_slots_clear.count)) <= RANGE_W'(SLOTS))));

  // No descriptor reads the row that the walker is about to clear, since
  // the registers refuse a CLEAR over a job with packets in flight
  always_comb
    assume (!(ingress_slots_desc_valid && dut.walk_active_q &&
      (dut.desc_row_s0 == dut.walk_row_q)));

  // Watched slot: both register-file models keep the same row
  logic [      SLOT_W-1:0] watch_row;
  logic [SLOT_STATE_W-1:0] ram_word;
  logic [     FV_JOBS-1:0] owners;
  logic [    FV_JOB_W-1:0] owner;

  assign watch_row = dut.u_state_ram.g_macros.g_row[0].g_col[0].g_64x64.u_macro.watch_row;
  assign ram_word = SLOT_STATE_W'({
    dut.u_state_ram.g_macros.g_row[0].g_col[1].g_64x64.u_macro.watch_data,
    dut.u_state_ram.g_macros.g_row[0].g_col[0].g_64x64.u_macro.watch_data
  });

  always_comb
    assume (dut.u_state_ram.g_macros.g_row[0].g_col[1].g_64x64.u_macro.watch_row == watch_row);

  always_comb begin
    owners = '0;
    owner  = '0;
    for (int j = 0; j < FV_JOBS; j++) begin
      if ((RANGE_W'(watch_row) >= RANGE_W'(cfg_q[j].base)) &&
          (RANGE_W'(watch_row) < (RANGE_W'(cfg_q[j].base) + RANGE_W'(cfg_q[j].count)))) begin
        owners[j] = 1'b1;
        owner     = FV_JOB_W'(j);
      end
    end
  end

  // Reference state of the watched slot, started from the table's word
  slot_state_t              ref_q;
  slot_state_t              ref_next;
  slot_version_t            ref_current;
  logic                     watched_s1;
  logic                     ref_seen;
  logic          [RANK_W:0] workers;

  assign watched_s1  = dut.desc_valid_s1_q && (dut.desc_row_s1_q == watch_row);
  assign ref_current = ref_q.version[dut.desc_s1_q.hdr.version];
  assign ref_seen    = ref_current.seen[dut.desc_s1_q.hdr.rank];
  assign workers     = cfg_q[FV_JOB_W'(dut.desc_s1_q.hdr.job)].workers;

  // Follow the slot protocol table, or the walker's zero
  always_comb begin
    ref_next = ref_q;
    if (watched_s1 && !ref_seen) begin
      ref_next.version[dut.desc_s1_q.hdr.version].seen[dut.desc_s1_q.hdr.rank]  = 1'b1;
      ref_next.version[!dut.desc_s1_q.hdr.version].seen[dut.desc_s1_q.hdr.rank] = 1'b0;
      if ((RANK_W + 1)'(ref_current.count) + 1'b1 == workers) begin
        ref_next.version[dut.desc_s1_q.hdr.version].count = '0;
      end else begin
        ref_next.version[dut.desc_s1_q.hdr.version].count = ref_current.count + 1'b1;
      end
    end else if (dut.walk_write && (dut.walk_row_q == watch_row)) begin
      ref_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    ref_q <= ref_next;
  end

  // The table starts with counts below N in the watched slot of a job
  always_comb if (!init_q) assume (ref_q == ram_word);
  always_comb
    if (!init_q && (owners != '0))
      assume (
      ((RANK_W + 1)'(ref_q.version[0].count) < cfg_q[owner].workers) &&
      ((RANK_W + 1)'(ref_q.version[1].count) < cfg_q[owner].workers));

  // Lemmas: the table row follows the reference, a watched S1 descriptor
  // belongs to the owner job, and the owner's counts stay below its N
  logic desc_in_cfg_s1;

  assign desc_in_cfg_s1 = (dut.desc_row_s1_q ==
      (cfg_q[FV_JOB_W'(dut.desc_s1_q.hdr.job)].base + dut.desc_s1_q.hdr.slot)) &&
      ((SLOT_W + 1)'(dut.desc_s1_q.hdr.slot) < cfg_q[FV_JOB_W'(dut.desc_s1_q.hdr.job)].count) &&
      ((RANK_W + 1)'(dut.desc_s1_q.hdr.rank) < workers) &&
      (dut.desc_s1_q.hdr.job < JOB_W'(FV_JOBS));

  always @(posedge clk) if (rst_n) assert property (ram_word == ref_q);
  always @(posedge clk) if (rst_n) assert property (!dut.desc_valid_s1_q || desc_in_cfg_s1);
  always @(posedge clk)
    if (rst_n)
      assert property ((owners == '0) ||
      (((RANK_W + 1)'(ref_q.version[0].count) < cfg_q[owner].workers) &&
       ((RANK_W + 1)'(ref_q.version[1].count) < cfg_q[owner].workers)));

  // S1 decides on the current state of the slot
  always @(posedge clk) if (rst_n) assert property (!watched_s1 || (dut.state_s1 == ref_q));
  // A rank already seen changes nothing
  always @(posedge clk) if (rst_n) assert property (!(watched_s1 && ref_seen) || !dut.write_s1);
  // The count stays below N
  always @(posedge clk)
    if (rst_n)
      assert property (!(watched_s1 && dut.write_s1) ||
      ((RANK_W + 1)'(dut.state_next_s1.version[dut.desc_s1_q.hdr.version].count) < workers));
  // A RESULT leaves the count at zero
  always @(posedge clk)
    if (rst_n)
      assert property (!(dut.desc_valid_s1_q && dut.op_s1.result) ||
      (dut.state_next_s1.version[dut.desc_s1_q.hdr.version].count == '0));

endmodule
