// Reduction register header testbench

module tb_reduce_regs_header;

  import frb_reduce_pkg::*;

  import "DPI-C" function longint frb_reduce_h_value(input string name);
  import "DPI-C" function int frb_reduce_h_unasked();
  import "DPI-C" function int unsigned frb_reduce_h_job_reg(
    input int unsigned register_index,
    input int unsigned job
  );
  import "DPI-C" function int unsigned frb_reduce_h_job_cfg(
    input int unsigned base,
    input int unsigned count,
    input int unsigned workers,
    input int unsigned beats
  );
  import "DPI-C" function int unsigned frb_reduce_h_job_op(
    input int unsigned op,
    input int unsigned lane
  );
  import "DPI-C" function longint frb_reduce_h_header(
    input int unsigned job,
    input int unsigned slot,
    input int unsigned version,
    input int unsigned rank
  );
  import "DPI-C" function int unsigned frb_reduce_h_header_kind(input longint header);

  localparam int CYCLE_LIMIT = 20000;

  // Event inputs driven by the pulse tasks
  localparam int EVENT_TAKE = 0;
  localparam int EVENT_MALFORMED = 1;
  localparam int EVENT_SATURATE = 2;
  localparam int EVENT_CLEAR_DONE = 3;
  localparam int EVENT_RETIRE = 4;
  localparam int CNT_EVENT_ACCEPTED = 0;
  localparam int CNT_EVENT_RESULT = 1;
  localparam int CNT_EVENT_RESEND = 2;
  localparam int CNT_EVENT_DUPLICATE = 3;
  localparam int CNT_EVENT_DISABLED = 4;

  logic                  clk;
  logic                  rst_n;
  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic       [    11:0] apb_paddr;
  logic       [    31:0] apb_pwdata;
  logic       [     3:0] apb_pstrb;
  logic       [    31:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;
  job_cfg_t              regs_job_cfg           [JOBS];
  logic       [JOBS-1:0] regs_job_enabled;
  logic                  regs_slots_clear_valid;
  logic                  regs_slots_clear_ready;
  clear_req_t            regs_slots_clear;
  job_event_t            slots_regs_clear_done;
  job_event_t            ingress_regs_take;
  job_event_t            ingress_regs_malformed;
  logic                  ingress_regs_accepted;
  logic                  ingress_regs_disabled;
  logic                  slots_regs_result;
  logic                  slots_regs_resend;
  logic                  slots_regs_duplicate;
  job_event_t            accum_regs_retire;
  job_event_t            accum_regs_saturate;
  logic       [JOBS-1:0] accum_regs_write_jobs;
  job_event_t            egress_regs_retire;

  int                    errors;
  int                    cycles;
  job_cfg_t              cfg_fields;

  frb_reduce_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (3'b000),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq),
      .regs_job_cfg          (regs_job_cfg),
      .regs_job_enabled      (regs_job_enabled),
      .regs_slots_clear_valid(regs_slots_clear_valid),
      .regs_slots_clear_ready(regs_slots_clear_ready),
      .regs_slots_clear      (regs_slots_clear),
      .slots_regs_clear_done (slots_regs_clear_done),
      .ingress_regs_take     (ingress_regs_take),
      .ingress_regs_malformed(ingress_regs_malformed),
      .ingress_regs_accepted (ingress_regs_accepted),
      .ingress_regs_disabled (ingress_regs_disabled),
      .slots_regs_result     (slots_regs_result),
      .slots_regs_resend     (slots_regs_resend),
      .slots_regs_duplicate  (slots_regs_duplicate),
      .accum_regs_retire     (accum_regs_retire),
      .accum_regs_saturate   (accum_regs_saturate),
      .accum_regs_write_jobs (accum_regs_write_jobs),
      .egress_regs_retire    (egress_regs_retire)
  );

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("ERROR: cycle watchdog expired after %0d cycles", CYCLE_LIMIT);
      $finish;
    end
  end

  // Compare one header value with the package
  task automatic expect_value(input string name, input longint package_value);
    longint header_value;
    header_value = frb_reduce_h_value(name);
    if (header_value != package_value) begin
      errors++;
      $display("ERROR: FRB_REDUCE_%s is 0x%0h, the package gives 0x%0h", name, header_value,
               package_value);
    end
  endtask

  task automatic expect_equal(input string what, input longint got, input longint expected);
    if (got != expected) begin
      errors++;
      $display("ERROR: %s is 0x%0h, expected 0x%0h", what, got, expected);
    end
  endtask

  // One APB transfer, called and returning at a falling edge; the result is
  // sampled just after the access phase starts
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = write ? data : '0;
    apb_pstrb   = write ? strobe : '0;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
    end
    read_data = apb_prdata;
    error     = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic expect_error);
    logic [31:0] read_data;
    logic        error;
    apb_access(1'b1, address, data, 4'hF, read_data, error);
    if (error != expect_error) begin
      errors++;
      $display("ERROR: write of 0x%08h to 0x%03h gave PSLVERR %0b", data, address, error);
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, '0, data, error);
    if (error) begin
      errors++;
      $display("ERROR: read of 0x%03h gave PSLVERR", address);
    end
  endtask

  // Raise one event for a cycle, from one falling edge to the next
  task automatic pulse_job(input int which, input int job);
    job_event_t event_value;
    event_value = '{valid: 1'b1, job: JOB_W'(job)};
    case (which)
      EVENT_TAKE: ingress_regs_take = event_value;
      EVENT_MALFORMED: ingress_regs_malformed = event_value;
      EVENT_SATURATE: accum_regs_saturate = event_value;
      EVENT_CLEAR_DONE: slots_regs_clear_done = event_value;
      default: egress_regs_retire = event_value;
    endcase
    @(negedge clk);
    ingress_regs_take      = '0;
    ingress_regs_malformed = '0;
    accum_regs_saturate    = '0;
    slots_regs_clear_done  = '0;
    egress_regs_retire     = '0;
  endtask

  task automatic pulse_counter(input int which, input int times);
    repeat (times) begin
      case (which)
        CNT_EVENT_ACCEPTED: ingress_regs_accepted = 1'b1;
        CNT_EVENT_RESULT: slots_regs_result = 1'b1;
        CNT_EVENT_RESEND: slots_regs_resend = 1'b1;
        CNT_EVENT_DUPLICATE: slots_regs_duplicate = 1'b1;
        default: ingress_regs_disabled = 1'b1;
      endcase
      @(negedge clk);
      ingress_regs_accepted = 1'b0;
      slots_regs_result     = 1'b0;
      slots_regs_resend     = 1'b0;
      slots_regs_duplicate  = 1'b0;
      ingress_regs_disabled = 1'b0;
    end
  endtask

  // Compare the package constants
  task automatic check_constants();
    longint job_mask;
    longint slot_mask;
    longint rank_mask;
    $display("frb_reduce_regs.h: register offsets, limits and encodings against the package");
    expect_value("REG_ID", REG_ID);
    expect_value("REG_IRQ_STATUS", REG_IRQ_STATUS);
    expect_value("REG_IRQ_ENABLE", REG_IRQ_ENABLE);
    expect_value("REG_CNT_ACCEPTED", REG_CNT_ACCEPTED);
    expect_value("REG_CNT_RESULTS", REG_CNT_RESULTS);
    expect_value("REG_CNT_RESENDS", REG_CNT_RESENDS);
    expect_value("REG_CNT_DUPLICATES", REG_CNT_DUPLICATES);
    expect_value("REG_CNT_MALFORMED", REG_CNT_MALFORMED);
    expect_value("REG_CNT_DISABLED", REG_CNT_DISABLED);
    expect_value("REG_JOB_BASE", REG_JOB_BASE);
    expect_value("REG_JOB_STRIDE", REG_JOB_STRIDE);
    for (int job = 0; job < JOBS; job++) begin
      expect_equal($sformatf("JOB_CFG(%0d)", job), frb_reduce_h_job_reg(0, job),
                   REG_JOB_BASE + REG_JOB_STRIDE * job + REG_JOB_CFG);
      expect_equal($sformatf("JOB_OP(%0d)", job), frb_reduce_h_job_reg(1, job),
                   REG_JOB_BASE + REG_JOB_STRIDE * job + REG_JOB_OP);
      expect_equal($sformatf("JOB_CTRL(%0d)", job), frb_reduce_h_job_reg(2, job),
                   REG_JOB_BASE + REG_JOB_STRIDE * job + REG_JOB_CTRL);
      expect_equal($sformatf("JOB_STATUS(%0d)", job), frb_reduce_h_job_reg(3, job),
                   REG_JOB_BASE + REG_JOB_STRIDE * job + REG_JOB_STATUS);
    end
    expect_value("BLOCK_ID", ID_VALUE);
    expect_value("NUM_JOBS", JOBS);
    expect_value("NUM_SLOTS", SLOTS);
    expect_value("MAX_WORKERS", RANKS);
    expect_value("MAX_BEATS", MAX_BEATS);
    expect_value("BEAT_BYTES", DATA_W / 8);
    expect_value("IRQ_MALFORMED", 1 << IRQ_MALFORMED);
    expect_value("IRQ_SATURATED", 1 << IRQ_SATURATED);
    expect_value("IRQ_CLEAR_DONE", 1 << IRQ_CLEAR_DONE);
    expect_value("IRQ_ALL", (1 << IRQ_W) - 1);
    expect_value("OP_SUM", OP_SUM);
    expect_value("OP_SUM_SAT", OP_SUM_SAT);
    expect_value("OP_MAX_S", OP_MAX_S);
    expect_value("OP_MAX_U", OP_MAX_U);
    expect_value("OP_MIN_S", OP_MIN_S);
    expect_value("OP_MIN_U", OP_MIN_U);
    expect_value("LANE_8", LANE_8);
    expect_value("LANE_16", LANE_16);
    expect_value("LANE_32", LANE_32);
    expect_value("KIND_NONE", KIND_NONE);
    expect_value("KIND_RESULT", KIND_RESULT);
    expect_value("KIND_RESEND", KIND_RESEND);

    $display("frb_reduce_regs.h: header fields against the package's header functions");
    job_mask  = (longint'(1) << JOB_W) - 1;
    slot_mask = (longint'(1) << SLOT_W) - 1;
    rank_mask = (longint'(1) << RANK_W) - 1;
    expect_value("HDR_JOB_SHIFT", HDR_JOB_LSB);
    expect_value("HDR_JOB_MASK", job_mask << HDR_JOB_LSB);
    expect_value("HDR_SLOT_SHIFT", HDR_SLOT_LSB);
    expect_value("HDR_SLOT_MASK", slot_mask << HDR_SLOT_LSB);
    expect_value("HDR_VERSION_SHIFT", HDR_VERSION_BIT);
    expect_value("HDR_VERSION_MASK", longint'(1) << HDR_VERSION_BIT);
    expect_value("HDR_RANK_SHIFT", HDR_RANK_LSB);
    expect_value("HDR_RANK_MASK", rank_mask << HDR_RANK_LSB);
    expect_value("HDR_KIND_SHIFT", HDR_KIND_LSB);
    expect_value("HDR_KIND_MASK", longint'(3) << HDR_KIND_LSB);
    for (int draw = 0; draw < 200; draw++) begin
      hdr_t               hdr;
      kind_e              kind;
      logic  [DATA_W-1:0] word;
      hdr  = hdr_t'($urandom);
      kind = kind_e'($urandom_range(2, 0));
      word = header_word(KIND_NONE, hdr);
      expect_equal("frb_reduce_header", frb_reduce_h_header(hdr.job, hdr.slot, hdr.version, hdr.rank
                   ), word[63:0]);
      word = header_word(kind, hdr);
      expect_equal("frb_reduce_header_kind", frb_reduce_h_header_kind(word[63:0]), kind);
    end
  endtask

  // Compare the register fields through the register block
  task automatic check_fields();
    logic [31:0] data;
    int unsigned base;
    int unsigned count;
    int unsigned workers;
    int unsigned beats;
    int unsigned word;

    $display("frb_reduce_regs.h: reset values and field widths");
    apb_read(frb_reduce_h_value("REG_ID"), data);
    expect_equal("ID", data, frb_reduce_h_value("BLOCK_ID"));
    expect_value("JOB_CFG_BASE_SHIFT", 0);
    expect_value("JOB_CFG_BASE_MASK", ((1 << $bits(cfg_fields.base)) - 1));
    expect_value("JOB_CFG_COUNT_MASK", ((1 << $bits(cfg_fields.count)) - 1) << frb_reduce_h_value(
                 "JOB_CFG_COUNT_SHIFT"));
    expect_value("JOB_CFG_WORKERS_MASK", ((1 << $bits(cfg_fields.workers
                 )) - 1) << frb_reduce_h_value("JOB_CFG_WORKERS_SHIFT"));
    expect_value("JOB_CFG_BEATS_MASK", ((1 << $bits(cfg_fields.beats)) - 1) << frb_reduce_h_value(
                 "JOB_CFG_BEATS_SHIFT"));
    expect_value("JOB_OP_OP_MASK", ((1 << $bits(cfg_fields.op)) - 1) << frb_reduce_h_value(
                 "JOB_OP_OP_SHIFT"));
    expect_value("JOB_OP_LANE_MASK", ((1 << $bits(cfg_fields.lane)) - 1) << frb_reduce_h_value(
                 "JOB_OP_LANE_SHIFT"));
    for (int job = 0; job < JOBS; job++) begin
      apb_read(frb_reduce_h_job_reg(0, job), data);
      expect_equal($sformatf("JOB_CFG%0d after reset", job), data, frb_reduce_h_value(
                   "JOB_CFG_RESET"));
    end

    $display("frb_reduce_regs.h: JOB_CFG and JOB_OP words taken by the registers");
    for (int draw = 0; draw < 40; draw++) begin
      int job;
      int unsigned op;
      int unsigned lane;
      job = $urandom_range(JOBS - 1, 0);
      count = $urandom_range(SLOTS, 1);
      base = $urandom_range(SLOTS - count, 0);
      workers = $urandom_range(RANKS, 1);
      beats = $urandom_range(MAX_BEATS, 1);
      word = frb_reduce_h_job_cfg(base, count, workers, beats);
      apb_write(frb_reduce_h_job_reg(0, job), word, 1'b0);
      expect_equal("BASE", regs_job_cfg[job].base, base);
      expect_equal("COUNT", regs_job_cfg[job].count, count);
      expect_equal("WORKERS", regs_job_cfg[job].workers, workers);
      expect_equal("BEATS", regs_job_cfg[job].beats, beats);
      apb_read(frb_reduce_h_job_reg(0, job), data);
      expect_equal("JOB_CFG read back", data, word);
      op   = $urandom_range(OP_MIN_U, OP_SUM);
      lane = $urandom_range(LANE_32, LANE_8);
      apb_write(frb_reduce_h_job_reg(1, job), frb_reduce_h_job_op(op, lane), 1'b0);
      expect_equal("OP", regs_job_cfg[job].op, op);
      expect_equal("LANE", regs_job_cfg[job].lane, lane);
    end

    $display("frb_reduce_regs.h: JOB_CTRL, JOB_STATUS and IRQ bits on job 5");
    apb_write(frb_reduce_h_job_reg(0, 5), frb_reduce_h_job_cfg(8, 4, 3, 2), 1'b0);
    apb_write(frb_reduce_h_value("REG_IRQ_ENABLE"), frb_reduce_h_value("IRQ_ALL"), 1'b0);
    apb_write(frb_reduce_h_job_reg(2, 5), frb_reduce_h_value("JOB_CTRL_CLEAR"), 1'b0);
    apb_read(frb_reduce_h_job_reg(3, 5), data);
    expect_equal("STATUS after CLEAR", data, frb_reduce_h_value("JOB_STATUS_CLEARING"));
    expect_equal("walk job", regs_slots_clear_valid ? regs_slots_clear.job : 0, 5);
    regs_slots_clear_ready = 1'b1;
    @(negedge clk);
    regs_slots_clear_ready = 1'b0;
    pulse_job(EVENT_CLEAR_DONE, 5);
    apb_read(frb_reduce_h_job_reg(3, 5), data);
    expect_equal("STATUS after the walk", data, frb_reduce_h_value("JOB_STATUS_CLEAN"));
    apb_read(frb_reduce_h_value("REG_IRQ_STATUS"), data);
    expect_equal("IRQ_STATUS after the walk", data, frb_reduce_h_value("IRQ_CLEAR_DONE"));
    expect_equal("irq", irq, 1);
    apb_write(frb_reduce_h_value("REG_IRQ_STATUS"), frb_reduce_h_value("IRQ_CLEAR_DONE"), 1'b0);
    apb_write(frb_reduce_h_job_reg(2, 5), frb_reduce_h_value("JOB_CTRL_ENABLE"), 1'b0);
    expect_equal("enabled job", regs_job_enabled, 1 << 5);
    apb_read(frb_reduce_h_job_reg(2, 5), data);
    expect_equal("JOB_CTRL read", data, frb_reduce_h_value("JOB_CTRL_ENABLE"));
    pulse_job(EVENT_TAKE, 5);
    pulse_job(EVENT_SATURATE, 5);
    pulse_job(EVENT_MALFORMED, 5);
    apb_read(frb_reduce_h_job_reg(3, 5), data);
    expect_equal("STATUS after events", data, frb_reduce_h_value("JOB_STATUS_ENABLED"
                 ) | frb_reduce_h_value("JOB_STATUS_CLEAN") | frb_reduce_h_value(
                 "JOB_STATUS_SATURATED"));
    pulse_job(EVENT_TAKE, 5);
    apb_read(frb_reduce_h_job_reg(3, 5), data);
    expect_equal("STATUS while busy", data, frb_reduce_h_value("JOB_STATUS_ENABLED"
                 ) | frb_reduce_h_value("JOB_STATUS_CLEAN") | frb_reduce_h_value(
                 "JOB_STATUS_SATURATED") | frb_reduce_h_value("JOB_STATUS_BUSY"));
    pulse_job(EVENT_RETIRE, 5);
    apb_write(frb_reduce_h_job_reg(3, 5), frb_reduce_h_value("JOB_STATUS_SATURATED"), 1'b0);
    apb_read(frb_reduce_h_job_reg(3, 5), data);
    expect_equal("STATUS after W1C", data, frb_reduce_h_value("JOB_STATUS_ENABLED"
                 ) | frb_reduce_h_value("JOB_STATUS_CLEAN"));
    apb_read(frb_reduce_h_value("REG_IRQ_STATUS"), data);
    expect_equal("IRQ_STATUS after events", data, frb_reduce_h_value("IRQ_SATURATED"
                 ) | frb_reduce_h_value("IRQ_MALFORMED"));

    $display("frb_reduce_regs.h: counter offsets");
    pulse_counter(CNT_EVENT_ACCEPTED, 1);
    pulse_counter(CNT_EVENT_RESULT, 2);
    pulse_counter(CNT_EVENT_RESEND, 3);
    pulse_counter(CNT_EVENT_DUPLICATE, 1);
    pulse_counter(CNT_EVENT_DISABLED, 2);
    apb_read(frb_reduce_h_value("REG_CNT_ACCEPTED"), data);
    expect_equal("CNT_ACCEPTED", data, 1);
    apb_read(frb_reduce_h_value("REG_CNT_RESULTS"), data);
    expect_equal("CNT_RESULTS", data, 2);
    apb_read(frb_reduce_h_value("REG_CNT_RESENDS"), data);
    expect_equal("CNT_RESENDS", data, 3);
    apb_read(frb_reduce_h_value("REG_CNT_DUPLICATES"), data);
    expect_equal("CNT_DUPLICATES", data, 1);
    apb_read(frb_reduce_h_value("REG_CNT_MALFORMED"), data);
    expect_equal("CNT_MALFORMED", data, 1);
    apb_read(frb_reduce_h_value("REG_CNT_DISABLED"), data);
    expect_equal("CNT_DISABLED", data, 2);
  endtask

  initial begin
    errors                 = 0;
    cycles                 = 0;
    rst_n                  = 1'b0;
    apb_psel               = 1'b0;
    apb_penable            = 1'b0;
    apb_pwrite             = 1'b0;
    apb_paddr              = '0;
    apb_pwdata             = '0;
    apb_pstrb              = '0;
    regs_slots_clear_ready = 1'b0;
    slots_regs_clear_done  = '0;
    ingress_regs_take      = '0;
    ingress_regs_malformed = '0;
    ingress_regs_accepted  = 1'b0;
    ingress_regs_disabled  = 1'b0;
    slots_regs_result      = 1'b0;
    slots_regs_resend      = 1'b0;
    slots_regs_duplicate   = 1'b0;
    accum_regs_retire      = '0;
    accum_regs_saturate    = '0;
    accum_regs_write_jobs  = '0;
    egress_regs_retire     = '0;
    cfg_fields             = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    check_constants();
    check_fields();

    errors += frb_reduce_h_unasked();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
