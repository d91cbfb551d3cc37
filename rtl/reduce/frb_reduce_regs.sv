// Reduction engine registers

module frb_reduce_regs
  import frb_reduce_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */  // the byte offset within a word is ignored
    input  logic       [    11:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [    31:0] apb_pwdata,
    input  logic       [     3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
    input  logic       [     2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [    31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,
    output job_cfg_t              regs_job_cfg          [JOBS],
    output logic       [JOBS-1:0] regs_job_enabled,
    output logic                  regs_slots_clear_valid,
    input  logic                  regs_slots_clear_ready,
    output clear_req_t            regs_slots_clear,
    input  job_event_t            slots_regs_clear_done,
    input  job_event_t            ingress_regs_take,
    input  job_event_t            ingress_regs_malformed,
    input  logic                  ingress_regs_accepted,
    input  logic                  ingress_regs_disabled,
    input  logic                  slots_regs_result,
    input  logic                  slots_regs_resend,
    input  logic                  slots_regs_duplicate,
    input  job_event_t            accum_regs_retire,
    input  job_event_t            accum_regs_saturate,
    input  logic       [JOBS-1:0] accum_regs_write_jobs,
    input  job_event_t            egress_regs_retire
);

  localparam int DATA_BITS = 32;
  localparam int WORD_W = 10;
  localparam int BYTES = DATA_BITS / 8;
  localparam int RANGE_W = SLOT_W + 2;

  // JOB_CFG, JOB_OP, JOB_CTRL and JOB_STATUS fields
  localparam int CFG_BASE_LSB = 0;
  localparam int CFG_COUNT_LSB = 8;
  localparam int CFG_WORKERS_LSB = 16;
  localparam int CFG_BEATS_LSB = 24;
  localparam int OP_OP_LSB = 0;
  localparam int OP_LANE_LSB = 4;
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_CLEAR_BIT = 1;
  localparam int STATUS_ENABLED_BIT = 0;
  localparam int STATUS_CLEAN_BIT = 1;
  localparam int STATUS_CLEARING_BIT = 2;
  localparam int STATUS_BUSY_BIT = 3;
  localparam int STATUS_SATURATED_BIT = 4;

  // Field limits
  localparam int OP_LAST = 5;
  localparam logic [1:0] LANE_RESERVED = 2'd3;

  localparam job_cfg_t CFG_RESET = '{
      base: '0,
      count: (SLOT_W + 1)'(1),
      workers: (RANK_W + 1)'(1),
      beats: BEATS_W'(1),
      op: OP_SUM,
      lane: LANE_8
  };

  typedef enum logic [2:0] {
    CNT_ACCEPTED   = 3'd0,
    CNT_RESULTS    = 3'd1,
    CNT_RESENDS    = 3'd2,
    CNT_DUPLICATES = 3'd3,
    CNT_MALFORMED  = 3'd4,
    CNT_DISABLED   = 3'd5
  } counter_e;

  localparam int COUNTERS = 6;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_COUNTER,
    SEL_JOB_CFG,
    SEL_JOB_OP,
    SEL_JOB_CTRL,
    SEL_JOB_STATUS
  } reg_sel_e;

  typedef struct packed {
    reg_sel_e         sel;
    logic [JOB_W-1:0] index;
    logic             read_only;
  } reg_decode_t;

  // Setup result held for the access phase, either the merged write word or the read value
  typedef struct packed {
    reg_sel_e             sel;
    logic [JOB_W-1:0]     index;
    logic                 refused;
    logic [DATA_BITS-1:0] data;
  } held_access_t;

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[11:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam logic [WORD_W-1:0] WORD_CNT_ACCEPTED = REG_CNT_ACCEPTED[11:2];
  localparam logic [WORD_W-1:0] WORD_CNT_RESULTS = REG_CNT_RESULTS[11:2];
  localparam logic [WORD_W-1:0] WORD_CNT_RESENDS = REG_CNT_RESENDS[11:2];
  localparam logic [WORD_W-1:0] WORD_CNT_DUPLICATES = REG_CNT_DUPLICATES[11:2];
  localparam logic [WORD_W-1:0] WORD_CNT_MALFORMED = REG_CNT_MALFORMED[11:2];
  localparam logic [WORD_W-1:0] WORD_CNT_DISABLED = REG_CNT_DISABLED[11:2];
  localparam logic [WORD_W-6:0] JOB_GROUP = REG_JOB_BASE[11:7];

  // Bus
  logic                                         ready_q;
  logic                                         setup;
  held_access_t                                 held_q;
  logic                                         access;
  logic                                         write;
  logic         [   WORD_W-1:0]                 word;
  reg_decode_t                                  decode;
  logic         [DATA_BITS-1:0]                 byte_mask;
  logic         [DATA_BITS-1:0]                 read_value;
  logic         [DATA_BITS-1:0]                 counter_value;
  logic         [DATA_BITS-1:0]                 merged;
  logic                                         refused;
  logic                                         write_ok;
  logic         [DATA_BITS-1:0]                 write_data;

  // Job registers
  job_cfg_t     [     JOBS-1:0]                 cfg_q;
  logic         [     JOBS-1:0]                 enable_q;
  logic         [     JOBS-1:0]                 clean_q;
  logic         [     JOBS-1:0]                 clearing_q;
  logic         [     JOBS-1:0]                 saturated_q;
  logic         [     JOBS-1:0]                 clear_pending_q;
  logic         [     JOBS-1:0][INFLIGHT_W-1:0] inflight_q;
  logic         [     JOBS-1:0]                 inflight_take;
  logic         [     JOBS-1:0][           1:0] inflight_leave;
  logic         [     JOBS-1:0]                 busy;
  logic         [     JOBS-1:0]                 active;
  logic         [     JOBS-1:0][      JOBS-1:0] overlap;

  // Decoded write of a job register
  job_cfg_t                                     cfg_old;
  logic         [   SLOT_W-1:0]                 new_base;
  logic         [     SLOT_W:0]                 new_count;
  logic         [     RANK_W:0]                 new_workers;
  logic         [  BEATS_W-1:0]                 new_beats;
  logic         [          2:0]                 new_op;
  logic         [          1:0]                 new_lane;
  logic                                         new_enable;
  logic                                         new_clear;
  logic                                         cfg_invalid;
  logic                                         op_invalid;
  logic                                         job_locked;
  logic                                         overlap_conflict;
  logic         [     JOBS-1:0]                 conflict;
  logic                                         ctrl_refused;
  logic         [     JOBS-1:0]                 job_write;
  logic         [     JOBS-1:0]                 ctrl_write;
  logic         [     JOBS-1:0]                 cfg_write;
  logic         [     JOBS-1:0]                 overlap_unclean;
  logic         [     JOBS-1:0]                 op_write;
  logic         [     JOBS-1:0]                 enable_write;
  logic         [     JOBS-1:0]                 disable_write;
  logic         [     JOBS-1:0]                 clear_write;
  logic         [     JOBS-1:0]                 saturated_clear;

  // Walks, counters and interrupts
  logic         [     JOBS-1:0]                 clear_select;
  logic         [    JOB_W-1:0]                 clear_job;
  logic                                         clear_take;
  logic         [ COUNTERS-1:0][ DATA_BITS-1:0] counter_q;
  logic         [ COUNTERS-1:0]                 counter_event;
  logic         [ COUNTERS-1:0]                 counter_event_q;
  logic         [    IRQ_W-1:0]                 irq_status_q;
  logic         [    IRQ_W-1:0]                 irq_enable_q;
  logic         [    IRQ_W-1:0]                 irq_set;
  logic         [    IRQ_W-1:0]                 irq_clear;

  // Decode the word address
  assign word = apb_paddr[11:2];

  always_comb begin
    decode = '{sel: SEL_NONE, index: '0, read_only: 1'b0};
    if (word[WORD_W-1:5] == JOB_GROUP) begin
      decode.index = word[4:2];
      case (word[1:0])
        REG_JOB_CFG[3:2]: decode.sel = SEL_JOB_CFG;
        REG_JOB_OP[3:2]: decode.sel = SEL_JOB_OP;
        REG_JOB_CTRL[3:2]: decode.sel = SEL_JOB_CTRL;
        default: decode.sel = SEL_JOB_STATUS;
      endcase
    end else begin
      case (word)
        WORD_ID: decode = '{sel: SEL_ID, index: '0, read_only: 1'b1};
        WORD_IRQ_STATUS: decode = '{sel: SEL_IRQ_STATUS, index: '0, read_only: 1'b0};
        WORD_IRQ_ENABLE: decode = '{sel: SEL_IRQ_ENABLE, index: '0, read_only: 1'b0};
        WORD_CNT_ACCEPTED: decode = '{sel: SEL_COUNTER, index: CNT_ACCEPTED, read_only: 1'b1};
        WORD_CNT_RESULTS: decode = '{sel: SEL_COUNTER, index: CNT_RESULTS, read_only: 1'b1};
        WORD_CNT_RESENDS: decode = '{sel: SEL_COUNTER, index: CNT_RESENDS, read_only: 1'b1};
        WORD_CNT_DUPLICATES:
        decode = '{sel: SEL_COUNTER, index: CNT_DUPLICATES, read_only: 1'b1};
        WORD_CNT_MALFORMED: decode = '{sel: SEL_COUNTER, index: CNT_MALFORMED, read_only: 1'b1};
        WORD_CNT_DISABLED: decode = '{sel: SEL_COUNTER, index: CNT_DISABLED, read_only: 1'b1};
        default: decode = '{sel: SEL_NONE, index: '0, read_only: 1'b0};
      endcase
    end
  end

  // Read mux
  always_comb begin
    counter_value = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (decode.index == JOB_W'(c)) begin
        counter_value = counter_q[c];
      end
    end
  end

  always_comb begin
    cfg_old = cfg_q[decode.index];
    read_value = '0;
    case (decode.sel)
      SEL_ID: read_value = ID_VALUE;
      SEL_IRQ_STATUS: read_value = DATA_BITS'(irq_status_q);
      SEL_IRQ_ENABLE: read_value = DATA_BITS'(irq_enable_q);
      SEL_COUNTER: read_value = counter_value;
      SEL_JOB_CFG: begin
        read_value[CFG_BASE_LSB+:SLOT_W] = cfg_old.base;
        read_value[CFG_COUNT_LSB+:SLOT_W+1] = cfg_old.count;
        read_value[CFG_WORKERS_LSB+:RANK_W+1] = cfg_old.workers;
        read_value[CFG_BEATS_LSB+:BEATS_W] = cfg_old.beats;
      end
      SEL_JOB_OP: begin
        read_value[OP_OP_LSB+:3]   = cfg_old.op;
        read_value[OP_LANE_LSB+:2] = cfg_old.lane;
      end
      SEL_JOB_CTRL: read_value[CTRL_ENABLE_BIT] = enable_q[decode.index];
      SEL_JOB_STATUS: begin
        read_value[STATUS_ENABLED_BIT] = enable_q[decode.index];
        read_value[STATUS_CLEAN_BIT] = clean_q[decode.index];
        read_value[STATUS_CLEARING_BIT] = clearing_q[decode.index];
        read_value[STATUS_BUSY_BIT] = busy[decode.index];
        read_value[STATUS_SATURATED_BIT] = saturated_q[decode.index];
      end
      default: read_value = '0;
    endcase
  end

  // Merge the strobed bytes into the current value

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      byte_mask[b*8+:8] = {8{apb_pstrb[b]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (apb_pwdata & byte_mask);

  assign new_base = merged[CFG_BASE_LSB+:SLOT_W];
  assign new_count = merged[CFG_COUNT_LSB+:SLOT_W+1];
  assign new_workers = merged[CFG_WORKERS_LSB+:RANK_W+1];
  assign new_beats = merged[CFG_BEATS_LSB+:BEATS_W];
  assign new_op = merged[OP_OP_LSB+:3];
  assign new_lane = merged[OP_LANE_LSB+:2];
  assign new_enable = merged[CTRL_ENABLE_BIT];
  assign new_clear = merged[CTRL_CLEAR_BIT];

  // Check the field values
  assign cfg_invalid = (new_count == '0) || (new_count > (SLOT_W + 1)'(SLOTS)) ||
      ((RANGE_W'(new_base) + RANGE_W'(new_count)) > RANGE_W'(SLOTS)) ||
      (new_workers == '0) || (new_workers > (RANK_W + 1)'(RANKS)) ||
      (new_beats == '0) || (new_beats > BEATS_W'(MAX_BEATS));
  assign op_invalid = (new_op > 3'(OP_LAST)) || (new_lane == LANE_RESERVED);

  // Busy and overlap state of every job
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      busy[j] = (inflight_q[j] != '0) || accum_regs_write_jobs[j];
    end
  end

  assign active = enable_q | busy | clearing_q;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      for (int k = 0; k < JOBS; k++) begin
        overlap[j][k] = (j != k) &&
            (RANGE_W'(cfg_q[j].base) < RANGE_W'(cfg_q[k].base) + RANGE_W'(cfg_q[k].count)) &&
            (RANGE_W'(cfg_q[k].base) < RANGE_W'(cfg_q[j].base) + RANGE_W'(cfg_q[j].count));
      end
    end
  end

  assign job_locked = active[decode.index];
  // Reduce the overlap rows before the address picks one, to keep the address path short
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      conflict[j] = |(overlap[j] & active);
    end
  end

  assign overlap_conflict = conflict[decode.index];

  // Refusals of JOB_CTRL
  always_comb begin
    case ({
      new_enable, new_clear
    })
      2'b11: ctrl_refused = 1'b1;
      2'b10:
      ctrl_refused = !enable_q[decode.index] &&
          (!clean_q[decode.index] || clearing_q[decode.index] || overlap_conflict);
      2'b01: ctrl_refused = job_locked || overlap_conflict;
      default: ctrl_refused = 1'b0;
    endcase
  end

  always_comb begin
    case (decode.sel)
      SEL_NONE: refused = 1'b1;
      SEL_JOB_CFG: refused = cfg_invalid || job_locked;
      SEL_JOB_OP: refused = op_invalid || job_locked;
      SEL_JOB_CTRL: refused = ctrl_refused;
      default: refused = decode.read_only;
    endcase
  end

  // Hold the checked setup phase for the access phase
  assign setup = apb_psel && !apb_penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '{sel: SEL_NONE, index: '0, refused: 1'b1, data: '0};
    end else if (setup) begin
      held_q <= '{
          sel: decode.sel,
          index: decode.index,
          refused: refused,
          data: apb_pwrite ? merged : read_value
      };
    end
  end

  assign access = apb_psel && apb_penable && ready_q;
  assign write = access && apb_pwrite;
  assign write_ok = write && !held_q.refused;
  assign write_data = held_q.data;

  // Answer without wait states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_prdata  = (access && !apb_pwrite) ? held_q.data : '0;
  assign apb_pslverr = access && ((held_q.sel == SEL_NONE) || (apb_pwrite && held_q.refused));

  // Taken writes of each job
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_write[j] = write_ok && (held_q.index == JOB_W'(j));
      ctrl_write[j] = job_write[j] && (held_q.sel == SEL_JOB_CTRL);
      cfg_write[j] = job_write[j] && (held_q.sel == SEL_JOB_CFG);
      op_write[j] = job_write[j] && (held_q.sel == SEL_JOB_OP);
      enable_write[j] = ctrl_write[j] && write_data[CTRL_ENABLE_BIT];
      disable_write[j] = ctrl_write[j] && !write_data[CTRL_ENABLE_BIT] &&
          !write_data[CTRL_CLEAR_BIT];
      clear_write[j] = ctrl_write[j] && write_data[CTRL_CLEAR_BIT];
      saturated_clear[j] = job_write[j] && (held_q.sel == SEL_JOB_STATUS) && apb_pstrb[0] &&
          apb_pwdata[STATUS_SATURATED_BIT];
    end
  end

  // An enable or CLEAR leaves every overlapping job unclean
  always_comb begin
    overlap_unclean = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (enable_write[j] || clear_write[j]) begin
        overlap_unclean |= overlap[j];
      end
    end
  end

  // Job configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= {JOBS{CFG_RESET}};
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (cfg_write[j]) begin
          cfg_q[j].base    <= write_data[CFG_BASE_LSB+:SLOT_W];
          cfg_q[j].count   <= write_data[CFG_COUNT_LSB+:SLOT_W+1];
          cfg_q[j].workers <= write_data[CFG_WORKERS_LSB+:RANK_W+1];
          cfg_q[j].beats   <= write_data[CFG_BEATS_LSB+:BEATS_W];
        end
        if (op_write[j]) begin
          cfg_q[j].op   <= op_e'(write_data[OP_OP_LSB+:3]);
          cfg_q[j].lane <= lane_e'(write_data[OP_LANE_LSB+:2]);
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      regs_job_cfg[j] = cfg_q[j];
    end
  end

  assign regs_job_enabled = enable_q;

  // Enable, CLEAN, CLEARING and SATURATED flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= '0;
      clean_q     <= '0;
      clearing_q  <= '0;
      saturated_q <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (enable_write[j] || disable_write[j]) begin
          enable_q[j] <= enable_write[j];
        end
        if (cfg_write[j] || op_write[j] || overlap_unclean[j]) begin
          clean_q[j] <= 1'b0;
        end else if (slots_regs_clear_done.valid && (slots_regs_clear_done.job == JOB_W'(j))) begin
          clean_q[j] <= 1'b1;
        end
        if (clear_write[j]) begin
          clearing_q[j] <= 1'b1;
        end else if (slots_regs_clear_done.valid && (slots_regs_clear_done.job == JOB_W'(j))) begin
          clearing_q[j] <= 1'b0;
        end
        if (accum_regs_saturate.valid && (accum_regs_saturate.job == JOB_W'(j))) begin
          saturated_q[j] <= 1'b1;
        end else if (saturated_clear[j]) begin
          saturated_q[j] <= 1'b0;
        end
      end
    end
  end

  // Count packets in flight per job; a take and three leaves may meet in one cycle
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      inflight_take[j] = ingress_regs_take.valid && (ingress_regs_take.job == JOB_W'(j));
      inflight_leave[j] =
          2'(ingress_regs_malformed.valid && (ingress_regs_malformed.job == JOB_W'(j))) +
          2'(accum_regs_retire.valid && (accum_regs_retire.job == JOB_W'(j))) +
          2'(egress_regs_retire.valid && (egress_regs_retire.job == JOB_W'(j)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (inflight_take[j] || (inflight_leave[j] != '0)) begin
          inflight_q[j] <= inflight_q[j] + INFLIGHT_W'(inflight_take[j]) -
              INFLIGHT_W'(inflight_leave[j]);
        end
      end
    end
  end

  // Hand out pending walks, lowest job first
  always_comb begin
    clear_select = clear_pending_q & ~(clear_pending_q - 1'b1);
    clear_job = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (clear_select[j]) begin
        clear_job = JOB_W'(j);
      end
    end
  end

  assign regs_slots_clear_valid = (clear_pending_q != '0);
  assign regs_slots_clear = '{
          job: clear_job,
          base: cfg_q[clear_job].base,
          count: cfg_q[clear_job].count
      };
  assign clear_take = regs_slots_clear_valid && regs_slots_clear_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= '0;
    end else if (clear_take || (clear_write != '0)) begin
      clear_pending_q <= (clear_pending_q & ~(clear_take ? clear_select : '0)) | clear_write;
    end
  end

  // Register the counter events once, because the slot decision drives three of them late in its cycle
  assign counter_event[CNT_ACCEPTED] = ingress_regs_accepted;
  assign counter_event[CNT_RESULTS] = slots_regs_result;
  assign counter_event[CNT_RESENDS] = slots_regs_resend;
  assign counter_event[CNT_DUPLICATES] = slots_regs_duplicate;
  assign counter_event[CNT_MALFORMED] = ingress_regs_malformed.valid;
  assign counter_event[CNT_DISABLED] = ingress_regs_disabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_event_q <= '0;
      counter_q       <= '0;
    end else begin
      counter_event_q <= counter_event;
      for (int c = 0; c < COUNTERS; c++) begin
        if (counter_event_q[c]) begin
          counter_q[c] <= counter_q[c] + 1'b1;
        end
      end
    end
  end

  // Interrupt status and enable; an event wins over a clearing write
  assign irq_set[IRQ_MALFORMED] = ingress_regs_malformed.valid;
  assign irq_set[IRQ_SATURATED] = accum_regs_saturate.valid;
  assign irq_set[IRQ_CLEAR_DONE] = slots_regs_clear_done.valid;
  assign irq_clear = (write_ok && (held_q.sel == SEL_IRQ_STATUS)) ?
      (apb_pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if ((irq_set != '0) || (irq_clear != '0)) begin
        irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      end
      if (write_ok && (held_q.sel == SEL_IRQ_ENABLE)) begin
        irq_enable_q <= write_data[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

endmodule
