// Congestion-control register header testbench

module tb_cc_regs_header;

  import frb_cc_pkg::*;

  import "DPI-C" function longint frb_cc_h_value(input string name);
  import "DPI-C" function int frb_cc_h_unasked();
  import "DPI-C" function int unsigned frb_cc_h_flow_reg(
    input int unsigned register_index,
    input int unsigned flow
  );
  import "DPI-C" function int unsigned frb_cc_h_flow_config(
    input int unsigned paths,
    input int unsigned fixed,
    input int unsigned mss
  );
  import "DPI-C" function int unsigned frb_cc_h_state_select(
    input int unsigned flow,
    input int unsigned path
  );
  import "DPI-C" function longint frb_cc_h_doorbell(
    input int unsigned flow,
    input int unsigned bytes
  );
  import "DPI-C" function int unsigned frb_cc_h_feedback(
    input int unsigned flow,
    input int unsigned path,
    input int unsigned kind
  );
  import "DPI-C" function int unsigned frb_cc_h_grant_field(
    input int unsigned field,
    input int unsigned word0,
    input int unsigned word1,
    input int unsigned word2,
    input int unsigned word3
  );
  import "DPI-C" function int unsigned frb_cc_h_rate_share(
    input int unsigned max_rate,
    input int unsigned paths
  );

  localparam int CYCLE_LIMIT = 40000;
  localparam int FLOW_CONFIG = 0;
  localparam int FLOW_MAX_RATE = 1;
  localparam int FLOW_CONTROL = 2;
  localparam int FLOW_STATUS = 3;
  localparam logic [31:0] STATE_PATTERN = 32'hC000_0000;

  // Event inputs
  localparam int EVENTS = 10;
  localparam int EVENT_DOORBELL = 0;
  localparam int EVENT_DOORBELL_DROP = 1;
  localparam int EVENT_GRANT = 2;
  localparam int EVENT_OVERFLOW_DROP = 3;
  localparam int EVENT_CNP = 4;
  localparam int EVENT_LOSS = 5;
  localparam int EVENT_TIMEOUT = 6;
  localparam int EVENT_FEEDBACK_DROP = 7;
  localparam int EVENT_CUT = 8;
  localparam int EVENT_PATH_DOWN = 9;

  logic                   clk;
  logic                   rst_n;
  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic      [      11:0] apb_paddr;
  logic      [      31:0] apb_pwdata;
  logic      [       3:0] apb_pstrb;
  logic      [      31:0] apb_prdata;
  logic                   apb_pready;
  logic                   apb_pslverr;
  logic                   irq;
  params_t                regs_params;
  logic      [TIME_W-1:0] tick_time;
  logic      [ FLOWS-1:0] sched_enabled;
  logic                   regs_pipe_access_valid;
  logic                   pipe_regs_access_ready;
  access_t                regs_pipe_access;
  logic                   pipe_regs_response_valid;
  response_t              pipe_regs_response;
  logic                   pipe_regs_tick_active;
  logic                   regs_sched_disable_valid;
  logic      [FLOW_W-1:0] regs_sched_disable_flow;
  logic      [EVENTS-1:0] events;
  logic      [ MSS_W-1:0] grant_regs_length;

  int                     errors;
  int                     cycles;
  int                     disables;
  logic      [FLOW_W-1:0] disabled_flow;
  logic                   enable_valid;
  logic      [FLOW_W-1:0] enable_flow;

  // Stored words of the pipeline stand-in
  logic      [      31:0] config_store             [FLOWS];
  logic      [      31:0] max_store                [FLOWS];
  access_t                last_access;

  frb_cc_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (3'b000),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_params             (regs_params),
      .tick_time               (tick_time),
      .sched_enabled           (sched_enabled),
      .regs_pipe_access_valid  (regs_pipe_access_valid),
      .pipe_regs_access_ready  (pipe_regs_access_ready),
      .regs_pipe_access        (regs_pipe_access),
      .pipe_regs_response_valid(pipe_regs_response_valid),
      .pipe_regs_response      (pipe_regs_response),
      .pipe_regs_tick_active   (pipe_regs_tick_active),
      .regs_sched_disable_valid(regs_sched_disable_valid),
      .regs_sched_disable_flow (regs_sched_disable_flow),
      .doorbell_regs_taken     (events[EVENT_DOORBELL]),
      .doorbell_regs_drop      (events[EVENT_DOORBELL_DROP]),
      .pipe_regs_overflow_drops(DB_DROPS_W'(events[EVENT_OVERFLOW_DROP])),
      .feedback_regs_cnp       (events[EVENT_CNP]),
      .feedback_regs_loss      (events[EVENT_LOSS]),
      .feedback_regs_timeout   (events[EVENT_TIMEOUT]),
      .feedback_regs_drop      (events[EVENT_FEEDBACK_DROP]),
      .rate_regs_cut           (events[EVENT_CUT]),
      .rate_regs_path_down     (events[EVENT_PATH_DOWN]),
      .grant_regs_taken        (events[EVENT_GRANT]),
      .grant_regs_length       (grant_regs_length)
  );

  // Clock, time counter and cycle watchdog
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_time <= '0;
    end else begin
      tick_time <= tick_time + 1'b1;
    end
  end

  // Pipeline stand-in: takes an access after a random wait and answers a few cycles later
  initial begin
    pipe_regs_access_ready   = 1'b0;
    pipe_regs_response_valid = 1'b0;
    enable_valid             = 1'b0;
    enable_flow              = '0;
    pipe_regs_response       = '0;
    forever begin
      @(negedge clk);
      pipe_regs_access_ready = ($urandom_range(2, 0) == 0);
      if (regs_pipe_access_valid && pipe_regs_access_ready) begin
        last_access = regs_pipe_access;
        @(negedge clk);
        pipe_regs_access_ready = 1'b0;
        repeat ($urandom_range(4, 0)) @(negedge clk);
        pipe_respond(last_access);
      end
    end
  end

  task automatic pipe_respond(input access_t taken);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) begin
      mask[b*8+:8] = {8{taken.wstrb[b]}};
    end
    pipe_regs_response = '0;
    case (taken.kind)
      ACCESS_READ_CONFIG: pipe_regs_response.rdata = config_store[taken.flow];
      ACCESS_WRITE_CONFIG:
      config_store[taken.flow] = (config_store[taken.flow] & ~mask) | (taken.wdata & mask);
      ACCESS_READ_MAX: pipe_regs_response.rdata = max_store[taken.flow];
      ACCESS_WRITE_MAX:
      max_store[taken.flow] = (max_store[taken.flow] & ~mask) | (taken.wdata & mask);
      ACCESS_READ_STATUS:
      pipe_regs_response.rdata = 32'(sched_enabled[taken.flow]) << STATUS_ENABLED_BIT;
      ACCESS_READ_STATE:
      pipe_regs_response.rdata = STATE_PATTERN | (32'(taken.state) << 16) |
          (32'(taken.path) << 8) | 32'(taken.flow);
      default: begin
      end
    endcase
    pipe_regs_response_valid = 1'b1;
    enable_valid = (taken.kind == ACCESS_ENABLE);
    enable_flow = taken.flow;
    @(negedge clk);
    enable_valid = 1'b0;
    pipe_regs_response_valid = 1'b0;
    pipe_regs_response = '0;
  endtask

  // Scheduler stand-in: an enable in the completing cycle sets the flow's flag, a disable clears it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_enabled <= '0;
    end else if (enable_valid) begin
      sched_enabled[enable_flow] <= 1'b1;
    end else if (regs_sched_disable_valid) begin
      sched_enabled[regs_sched_disable_flow] <= 1'b0;
      disables <= disables + 1;
      disabled_flow <= regs_sched_disable_flow;
    end
  end

  // Compare one header value with the package
  task automatic expect_value(input string name, input longint package_value);
    longint header_value;
    header_value = frb_cc_h_value(name);
    if (header_value != package_value) begin
      errors++;
      $display("ERROR: FRB_CC_%s is 0x%0h, the package gives 0x%0h", name, header_value,
               package_value);
    end
  endtask

  task automatic expect_equal(input string what, input longint got, input longint expected);
    if (got != expected) begin
      errors++;
      $display("ERROR: %s is 0x%0h, expected 0x%0h", what, got, expected);
    end
  endtask

  function automatic longint field_mask(input int width, input int lsb);
    return ((longint'(1) << width) - 1) << lsb;
  endfunction

  // One APB transfer, called and returning at a falling edge; counts the wait states
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error, output int waits);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = write ? data : '0;
    apb_pstrb   = write ? strobe : '0;
    waits       = 0;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      waits++;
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
    int          waits;
    apb_access(1'b1, address, data, 4'hF, read_data, error, waits);
    if (error != expect_error) begin
      errors++;
      $display("ERROR: write of 0x%08h to 0x%03h gave PSLVERR %0b", data, address, error);
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    int   waits;
    apb_access(1'b0, address, '0, '0, data, error, waits);
    if (error) begin
      errors++;
      $display("ERROR: read of 0x%03h gave PSLVERR", address);
    end
  endtask

  // Raise events for one cycle each, from one falling edge to the next
  task automatic pulse(input logic [EVENTS-1:0] which, input int times,
                       input logic [MSS_W-1:0] length);
    repeat (times) begin
      events            = which;
      grant_regs_length = length;
      @(negedge clk);
      events            = '0;
      grant_regs_length = '0;
    end
  endtask

  // Compare the header's numbers with the package
  task automatic check_constants();
    logic [DB_W-1:0] doorbell;
    logic [FB_W-1:0] feedback;
    logic [GR_W-1:0] grant;

    $display("frb_cc_regs.h: register offsets against the package");
    expect_value("REG_ID", REG_ID);
    expect_value("REG_TIME", REG_TIME);
    expect_value("REG_IRQ_STATUS", REG_IRQ_STATUS);
    expect_value("REG_IRQ_ENABLE", REG_IRQ_ENABLE);
    expect_value("REG_CNT_DOORBELLS", REG_CNT_DOORBELLS);
    expect_value("REG_CNT_DOORBELL_DROPS", REG_CNT_DOORBELL_DROPS);
    expect_value("REG_CNT_GRANTS", REG_CNT_GRANTS);
    expect_value("REG_CNT_GRANTED_BYTES", REG_CNT_GRANTED_BYTES);
    expect_value("REG_CNT_CNPS", REG_CNT_CNPS);
    expect_value("REG_CNT_LOSSES", REG_CNT_LOSSES);
    expect_value("REG_CNT_TIMEOUTS", REG_CNT_TIMEOUTS);
    expect_value("REG_CNT_FEEDBACK_DROPS", REG_CNT_FEEDBACK_DROPS);
    expect_value("REG_CNT_CUTS", REG_CNT_CUTS);
    expect_value("REG_CNT_PATHS_DOWN", REG_CNT_PATHS_DOWN);
    expect_value("REG_PERIOD", REG_PERIOD);
    expect_value("REG_RATE_MIN", REG_RATE_MIN);
    expect_value("REG_LINE_RATE", REG_LINE_RATE);
    expect_value("REG_BURST", REG_BURST);
    expect_value("REG_RATE_AI", REG_RATE_AI);
    expect_value("REG_RATE_HAI", REG_RATE_HAI);
    expect_value("REG_RATE_INIT", REG_RATE_INIT);
    expect_value("REG_ALPHA_SHIFT", REG_ALPHA_SHIFT);
    expect_value("REG_RECOVERY_STEPS", REG_RECOVERY_STEPS);
    expect_value("REG_BYTE_SHIFT", REG_BYTE_SHIFT);
    expect_value("REG_HOLD_TICKS", REG_HOLD_TICKS);
    expect_value("REG_STATE_SELECT", REG_STATE_SELECT);
    expect_value("REG_STATE_UNSENT", REG_STATE_UNSENT);
    expect_value("REG_STATE_SEQUENCE", REG_STATE_SEQUENCE);
    expect_value("REG_STATE_RATE_CURRENT", REG_STATE_RATE_CURRENT);
    expect_value("REG_STATE_RATE_TARGET", REG_STATE_RATE_TARGET);
    expect_value("REG_STATE_ALPHA", REG_STATE_ALPHA);
    expect_value("REG_STATE_TOKENS", REG_STATE_TOKENS);
    expect_value("REG_STATE_PATH", REG_STATE_PATH);
    expect_value("REG_STATE_BYTES", REG_STATE_BYTES);
    expect_value("REG_FLOW_BASE", REG_FLOW_BASE);
    expect_value("REG_FLOW_STRIDE", REG_FLOW_STRIDE);
    for (int flow = 0; flow < FLOWS; flow ++) begin
      expect_equal($sformatf("FLOW_CONFIG(%0d)", flow), frb_cc_h_flow_reg(FLOW_CONFIG, flow),
                   REG_FLOW_BASE + REG_FLOW_STRIDE * flow + REG_FLOW_CONFIG);
      expect_equal($sformatf("FLOW_MAX_RATE(%0d)", flow), frb_cc_h_flow_reg(FLOW_MAX_RATE, flow),
                   REG_FLOW_BASE + REG_FLOW_STRIDE * flow + REG_FLOW_MAX_RATE);
      expect_equal($sformatf("FLOW_CONTROL(%0d)", flow), frb_cc_h_flow_reg(FLOW_CONTROL, flow),
                   REG_FLOW_BASE + REG_FLOW_STRIDE * flow + REG_FLOW_CONTROL);
      expect_equal($sformatf("FLOW_STATUS(%0d)", flow), frb_cc_h_flow_reg(FLOW_STATUS, flow),
                   REG_FLOW_BASE + REG_FLOW_STRIDE * flow + REG_FLOW_STATUS);
    end

    $display("frb_cc_regs.h: sizes, reset values, ranges and interrupt bits against the package");
    expect_value("BLOCK_ID", ID_VALUE);
    expect_value("NUM_FLOWS", FLOWS);
    expect_value("MAX_PATHS", PATHS);
    expect_value("RATE_FRAC_BITS", RATE_FRAC);
    expect_value("RATE_MAX", field_mask(RATE_W, 0));
    expect_value("ALPHA_ONE", ALPHA_ONE);
    expect_value("PERIOD_RESET", PERIOD_RESET);
    expect_value("RATE_MIN_RESET", RATE_MIN_RESET);
    expect_value("LINE_RATE_RESET", LINE_RATE_RESET);
    expect_value("BURST_RESET", BURST_RESET);
    expect_value("RATE_AI_RESET", RATE_AI_RESET);
    expect_value("RATE_HAI_RESET", RATE_HAI_RESET);
    expect_value("RATE_INIT_RESET", RATE_INIT_RESET);
    expect_value("ALPHA_SHIFT_RESET", ALPHA_SHIFT_RESET);
    expect_value("RECOVERY_STEPS_RESET", RECOVERY_RESET);
    expect_value("BYTE_SHIFT_RESET", BYTE_SHIFT_RESET);
    expect_value("HOLD_TICKS_RESET", HOLD_RESET);
    expect_value("FLOW_CONFIG_RESET",
                 (longint'(CONFIG_PATHS_RESET) << CONFIG_PATHS_LSB) |
                 (longint'(CONFIG_MSS_RESET) << CONFIG_MSS_LSB));
    expect_value("FLOW_MAX_RATE_RESET", MAX_RATE_RESET);
    expect_value("PERIOD_MASK", field_mask(PERIOD_W, 0));
    expect_value("PERIOD_MIN", PERIOD_MIN);
    expect_value("PERIOD_MAX", PERIOD_MAX);
    expect_value("RATE_MASK", field_mask(RATE_W, 0));
    expect_value("BURST_MASK", field_mask(BURST_W, 0));
    expect_value("BURST_MIN", BURST_MIN);
    expect_value("ALPHA_SHIFT_MASK", field_mask(SHIFT_W, 0));
    expect_value("ALPHA_SHIFT_MIN", ALPHA_SHIFT_MIN);
    expect_value("ALPHA_SHIFT_MAX", ALPHA_SHIFT_MAX);
    expect_value("RECOVERY_STEPS_MASK", field_mask(STEP_W, 0));
    expect_value("RECOVERY_STEPS_MIN", RECOVERY_MIN);
    expect_value("RECOVERY_STEPS_MAX", RECOVERY_MAX);
    expect_value("BYTE_SHIFT_MASK", field_mask(BYTE_SHIFT_W, 0));
    expect_value("BYTE_SHIFT_MIN", BYTE_SHIFT_MIN);
    expect_value("BYTE_SHIFT_MAX", BYTE_SHIFT_MAX);
    expect_value("HOLD_TICKS_MASK", field_mask(HOLD_W, 0));
    expect_value("HOLD_TICKS_MIN", HOLD_MIN);
    expect_value("IRQ_DOORBELL_DROP", longint'(1) << IRQ_DOORBELL_DROP);
    expect_value("IRQ_FEEDBACK_DROP", longint'(1) << IRQ_FEEDBACK_DROP);
    expect_value("IRQ_PATH_DOWN", longint'(1) << IRQ_PATH_DOWN);
    expect_value("IRQ_ALL", field_mask(IRQ_W, 0));

    $display("frb_cc_regs.h: register fields against the package");
    expect_value("FLOW_CONFIG_PATHS_SHIFT", CONFIG_PATHS_LSB);
    expect_value("FLOW_CONFIG_PATHS_MASK", field_mask(PATHS_W, CONFIG_PATHS_LSB));
    expect_value("FLOW_CONFIG_FIXED", longint'(1) << CONFIG_FIXED_BIT);
    expect_value("FLOW_CONFIG_MSS_SHIFT", CONFIG_MSS_LSB);
    expect_value("FLOW_CONFIG_MSS_MASK", field_mask(MSS_W, CONFIG_MSS_LSB));
    expect_value("MSS_MIN", MSS_MIN);
    expect_value("MSS_MAX", MSS_MAX);
    expect_value("FLOW_MAX_RATE_MASK", field_mask(RATE_W, 0));
    expect_value("FLOW_STATUS_ENABLED", longint'(1) << STATUS_ENABLED_BIT);
    expect_value("FLOW_STATUS_BUSY", longint'(1) << STATUS_BUSY_BIT);
    expect_value("FLOW_STATUS_PATHS_UP_SHIFT", STATUS_PATHS_UP_LSB);
    expect_value("FLOW_STATUS_PATHS_UP_MASK", field_mask(PATHS, STATUS_PATHS_UP_LSB));
    expect_value("STATE_SELECT_FLOW_SHIFT", SELECT_FLOW_LSB);
    expect_value("STATE_SELECT_FLOW_MASK", field_mask(FLOW_W, SELECT_FLOW_LSB));
    expect_value("STATE_SELECT_PATH_SHIFT", SELECT_PATH_LSB);
    expect_value("STATE_SELECT_PATH_MASK", field_mask(PATH_W, SELECT_PATH_LSB));
    expect_value("STATE_RATE_MASK", field_mask(RATE_W, 0));
    expect_value("STATE_ALPHA_MASK", field_mask(ALPHA_W, 0));
    expect_value("STATE_BYTES_MASK", field_mask(BYTES_W, 0));
    expect_value("STATE_PATH_UP", longint'(1) << STATE_PATH_UP_BIT);
    expect_value("STATE_PATH_HOLD_SHIFT", STATE_PATH_HOLD_LSB);
    expect_value("STATE_PATH_HOLD_MASK", field_mask(HOLD_W, STATE_PATH_HOLD_LSB));
    expect_value("STATE_PATH_I_SHIFT", STATE_PATH_I_LSB);
    expect_value("STATE_PATH_I_MASK", field_mask(STEP_W, STATE_PATH_I_LSB));
    expect_value("STATE_PATH_J_SHIFT", STATE_PATH_J_LSB);
    expect_value("STATE_PATH_J_MASK", field_mask(STEP_W, STATE_PATH_J_LSB));
    for (int draw = 0; draw < 100; draw++) begin
      int unsigned  paths;
      int unsigned  fixed;
      int unsigned  mss;
      int unsigned  flow;
      int unsigned  path;
      flow_config_t config_fields;
      paths = $urandom_range(PATHS, 1);
      fixed = $urandom_range(1, 0);
      mss = $urandom_range(MSS_MAX, MSS_MIN);
      flow = $urandom_range(FLOWS - 1, 0);
      path = $urandom_range(PATHS - 1, 0);
      config_fields = '0;
      config_fields.paths = PATHS_W'(paths);
      config_fields.fixed = fixed[0];
      config_fields.mss = MSS_W'(mss);
      expect_equal("FRB_CC_FLOW_CONFIG", frb_cc_h_flow_config(paths, fixed, mss),
                   (longint'(config_fields.paths) << CONFIG_PATHS_LSB) |
                   (longint'(config_fields.fixed) << CONFIG_FIXED_BIT) |
                   (longint'(config_fields.mss) << CONFIG_MSS_LSB));
      expect_equal("FRB_CC_STATE_SELECT", frb_cc_h_state_select(flow, path),
                   (longint'(flow) << SELECT_FLOW_LSB) | (longint'(path) << SELECT_PATH_LSB));
    end

    $display("frb_cc_regs.h: stream words against the package");
    expect_value("DB_FLOW_SHIFT", DB_FLOW_LSB);
    expect_value("DB_FLOW_MASK", field_mask(FLOW_W, DB_FLOW_LSB));
    expect_value("DB_BYTES_SHIFT", DB_BYTES_LSB);
    expect_value("DB_BYTES_MASK", field_mask(UNSENT_W, DB_BYTES_LSB));
    expect_value("FB_FLOW_SHIFT", FB_FLOW_LSB);
    expect_value("FB_FLOW_MASK", field_mask(FLOW_W, FB_FLOW_LSB));
    expect_value("FB_PATH_SHIFT", FB_PATH_LSB);
    expect_value("FB_PATH_MASK", field_mask(PATH_W, FB_PATH_LSB));
    expect_value("FB_KIND_SHIFT", FB_KIND_LSB);
    expect_value("FB_KIND_MASK", field_mask($bits(kind_e), FB_KIND_LSB));
    expect_value("KIND_CNP", KIND_CNP);
    expect_value("KIND_LOSS", KIND_LOSS);
    expect_value("KIND_TIMEOUT", KIND_TIMEOUT);
    expect_value("GR_FLOW_SHIFT", GR_FLOW_LSB);
    expect_value("GR_FLOW_MASK", field_mask(FLOW_W, GR_FLOW_LSB));
    expect_value("GR_PATH_SHIFT", GR_PATH_LSB);
    expect_value("GR_PATH_MASK", field_mask(PATH_W, GR_PATH_LSB));
    expect_value("GR_LENGTH_SHIFT", GR_LENGTH_LSB);
    expect_value("GR_LENGTH_MASK", field_mask(MSS_W, GR_LENGTH_LSB));
    expect_value("GR_SEQUENCE_WORD", GR_SEQUENCE_LSB / 32);
    expect_value("GR_TIME_WORD", GR_TIME_LSB / 32);
    for (int draw = 0; draw < 200; draw++) begin
      grant_t              fields;
      kind_e               kind;
      logic   [FLOW_W-1:0] flow;
      logic   [PATH_W-1:0] path;
      logic   [      31:0] bytes;
      fields = grant_t'({$urandom, $urandom, $urandom});
      flow = FLOW_W'($urandom);
      path = PATH_W'($urandom);
      bytes = $urandom;
      kind = kind_e'($urandom_range(3, 1));
      doorbell = '0;
      doorbell[DB_FLOW_LSB+:FLOW_W] = flow;
      doorbell[DB_BYTES_LSB+:UNSENT_W] = bytes;
      expect_equal("frb_cc_doorbell", frb_cc_h_doorbell(flow, bytes), doorbell);
      feedback = '0;
      feedback[FB_FLOW_LSB+:FLOW_W] = flow;
      feedback[FB_PATH_LSB+:PATH_W] = path;
      feedback[FB_KIND_LSB+:2] = kind;
      expect_equal("frb_cc_feedback", frb_cc_h_feedback(flow, path, kind), feedback);
      grant = '0;
      grant[GR_FLOW_LSB+:FLOW_W] = fields.flow;
      grant[GR_PATH_LSB+:PATH_W] = fields.path;
      grant[GR_LENGTH_LSB+:MSS_W] = fields.length;
      grant[GR_SEQUENCE_LSB+:SEQ_W] = fields.byte_sequence;
      grant[GR_TIME_LSB+:TIME_W] = fields.time_stamp;
      expect_equal("frb_cc_grant_flow", frb_cc_h_grant_field(
                   0, grant[31:0], grant[63:32], grant[95:64], grant[127:96]), fields.flow);
      expect_equal("frb_cc_grant_path", frb_cc_h_grant_field(
                   1, grant[31:0], grant[63:32], grant[95:64], grant[127:96]), fields.path);
      expect_equal("frb_cc_grant_length", frb_cc_h_grant_field(
                   2, grant[31:0], grant[63:32], grant[95:64], grant[127:96]), fields.length);
      expect_equal("frb_cc_grant_sequence", frb_cc_h_grant_field(
                   3, grant[31:0], grant[63:32], grant[95:64], grant[127:96]),
                   fields.byte_sequence);
      expect_equal("frb_cc_grant_time", frb_cc_h_grant_field(
                   4, grant[31:0], grant[63:32], grant[95:64], grant[127:96]), fields.time_stamp);
    end

    $display("frb_cc_regs.h: frb_cc_rate_share against the package's rate_share");
    for (int draw = 0; draw < 4000; draw++) begin
      logic [RATE_W-1:0] max_rate;
      int unsigned paths;
      max_rate = (draw < 8) ? RATE_W'(RATE_W'('1) - RATE_W'(draw)) : RATE_W'($urandom);
      paths = $urandom_range(PATHS, 1);
      expect_equal($sformatf("frb_cc_rate_share(0x%0h, %0d)", max_rate, paths), frb_cc_h_rate_share(
                   max_rate, paths), rate_share(max_rate, PATHS_W'(paths)));
    end
  endtask

  // Check one parameter register through the register block
  task automatic check_parameter(input string name, input string mask_name, input longint low,
                                 input longint high, input logic [31:0] params_value_after);
    logic [31:0] address;
    logic [31:0] mask;
    logic [31:0] data;
    address = frb_cc_h_value({"REG_", name});
    mask = frb_cc_h_value(mask_name);
    apb_read(address, data);
    expect_equal({name, " after reset"}, data, frb_cc_h_value({name, "_RESET"}));
    apb_write(address, 32'(high) | ~mask, 1'b0);
    apb_read(address, data);
    expect_equal({name, " at its top with reserved bits set"}, data, high);
    apb_write(address, 32'(low), 1'b0);
    apb_read(address, data);
    expect_equal({name, " at its bottom"}, data, low);
    if (low > 0) begin
      apb_write(address, 32'(low - 1), 1'b1);
    end
    if (high < longint'(mask)) begin
      apb_write(address, 32'(high + 1), 1'b1);
    end
    apb_read(address, data);
    expect_equal({name, " after refused writes"}, data, low);
    apb_write(address, params_value_after, 1'b0);
  endtask

  // Check the registers through the header's offsets and fields
  task automatic check_registers();
    logic        [31:0] data;
    logic               error;
    int                 waits;
    int                 flow;
    int unsigned        word;
    logic        [11:0] unmapped[6] = '{12'h038, 12'h03C, 12'h06C, 12'h07C, 12'h0A4, 12'h800};

    $display("frb_cc_regs.h: ID, TIME and unmapped addresses");
    apb_read(frb_cc_h_value("REG_ID"), data);
    expect_equal("ID", data, frb_cc_h_value("BLOCK_ID"));
    apb_access(1'b0, frb_cc_h_value("REG_TIME"), '0, '0, data, error, waits);
    expect_equal("time after a TIME read less its value", tick_time - data, 2);
    apb_write(frb_cc_h_value("REG_ID"), '1, 1'b1);
    for (int draw = 0; draw < 6; draw++) begin
      apb_access(1'b0, unmapped[draw], '0, '0, data, error, waits);
      expect_equal($sformatf("PSLVERR of a read of 0x%03h", unmapped[draw]), error, 1);
      expect_equal($sformatf("read of 0x%03h", unmapped[draw]), data, 0);
    end

    $display("frb_cc_regs.h: parameter fields, reserved bits and ranges");
    check_parameter("PERIOD", "PERIOD_MASK", frb_cc_h_value("PERIOD_MIN"), frb_cc_h_value(
                    "PERIOD_MAX"), frb_cc_h_value("PERIOD_RESET"));
    check_parameter("BURST", "BURST_MASK", frb_cc_h_value("BURST_MIN"), frb_cc_h_value("BURST_MASK"
                    ), frb_cc_h_value("BURST_RESET"));
    check_parameter("RATE_AI", "RATE_MASK", 0, frb_cc_h_value("RATE_MASK"), 32'h00777);
    check_parameter("RATE_HAI", "RATE_MASK", 0, frb_cc_h_value("RATE_MASK"), 32'h03333);
    check_parameter("RATE_INIT", "RATE_MASK", 1, frb_cc_h_value("RATE_MASK"), 32'h12345);
    check_parameter("ALPHA_SHIFT", "ALPHA_SHIFT_MASK", frb_cc_h_value("ALPHA_SHIFT_MIN"),
                    frb_cc_h_value("ALPHA_SHIFT_MAX"), 32'd6);
    check_parameter("RECOVERY_STEPS", "RECOVERY_STEPS_MASK", frb_cc_h_value("RECOVERY_STEPS_MIN"),
                    frb_cc_h_value("RECOVERY_STEPS_MAX"), 32'd3);
    check_parameter("BYTE_SHIFT", "BYTE_SHIFT_MASK", frb_cc_h_value("BYTE_SHIFT_MIN"),
                    frb_cc_h_value("BYTE_SHIFT_MAX"), 32'd20);
    check_parameter("HOLD_TICKS", "HOLD_TICKS_MASK", frb_cc_h_value("HOLD_TICKS_MIN"),
                    frb_cc_h_value("HOLD_TICKS_MASK"), 32'd9);
    check_parameter("LINE_RATE", "RATE_MASK", frb_cc_h_value("RATE_MIN_RESET"), frb_cc_h_value(
                    "RATE_MASK"), 32'h80000);
    check_parameter("RATE_MIN", "RATE_MASK", 1, 32'h80000, 32'h00200);
    apb_write(frb_cc_h_value("REG_LINE_RATE"), 32'h001FF, 1'b1);
    expect_equal("PERIOD field", regs_params.period, 12);
    expect_equal("BURST field", regs_params.burst, frb_cc_h_value("BURST_RESET"));
    expect_equal("RATE_AI field", regs_params.rate_ai, 32'h00777);
    expect_equal("RATE_HAI field", regs_params.rate_hai, 32'h03333);
    expect_equal("RATE_INIT field", regs_params.rate_init, 32'h12345);
    expect_equal("ALPHA_SHIFT field", regs_params.alpha_shift, 6);
    expect_equal("RECOVERY_STEPS field", regs_params.recovery_steps, 3);
    expect_equal("BYTE_SHIFT field", regs_params.byte_shift, 20);
    expect_equal("HOLD_TICKS field", regs_params.hold_ticks, 9);
    expect_equal("LINE_RATE field", regs_params.line_rate, 32'h80000);
    expect_equal("RATE_MIN field", regs_params.rate_min, 32'h00200);

    $display("frb_cc_regs.h: a parameter written during a tick reaches the engine after it");
    pipe_regs_tick_active = 1'b1;
    apb_access(1'b1, frb_cc_h_value("REG_RATE_AI"), 32'h00400, 4'hF, data, error, waits);
    expect_equal("wait states of RATE_AI during a tick", waits, 0);
    apb_read(frb_cc_h_value("REG_RATE_AI"), data);
    expect_equal("RATE_AI read during the tick", data, 32'h00400);
    expect_equal("RATE_AI field during the tick", regs_params.rate_ai, 32'h00777);
    fork
      begin
        repeat (6) @(negedge clk);
        pipe_regs_tick_active = 1'b0;
      end
      apb_access(1'b0, frb_cc_h_flow_reg(FLOW_MAX_RATE, 3), '0, '0, data, error, waits);
    join
    expect_equal("RATE_AI field after the tick", regs_params.rate_ai, 32'h00400);
    expect_equal("a flow register read held back by the tick",
                 (waits >= 5) && (last_access.kind == ACCESS_READ_MAX) && !error, 1);

    $display("frb_cc_regs.h: flow registers through the pipeline");
    for (int draw = 0; draw < 24; draw++) begin
      int unsigned paths;
      int unsigned mss;
      flow  = $urandom_range(FLOWS - 1, 0);
      paths = $urandom_range(PATHS, 1);
      mss   = $urandom_range(MSS_MAX, MSS_MIN);
      word  = frb_cc_h_flow_config(paths, draw % 2, mss);
      apb_read(frb_cc_h_flow_reg(FLOW_CONFIG, flow), data);
      expect_equal("FLOW_CONFIG before its write", data, config_store[flow]);
      apb_access(1'b1, frb_cc_h_flow_reg(FLOW_CONFIG, flow), word, 4'hF, data, error, waits);
      expect_equal("flow of a FLOW_CONFIG write", last_access.flow, flow);
      expect_equal("kind of a FLOW_CONFIG write", last_access.kind, ACCESS_WRITE_CONFIG);
      apb_read(frb_cc_h_flow_reg(FLOW_CONFIG, flow), data);
      expect_equal("FLOW_CONFIG read back", data, word);
      apb_write(frb_cc_h_flow_reg(FLOW_MAX_RATE, flow), frb_cc_h_value("FLOW_MAX_RATE_MASK"), 1'b0);
      expect_equal("kind of a FLOW_MAX_RATE write", last_access.kind, ACCESS_WRITE_MAX);
      apb_read(frb_cc_h_flow_reg(FLOW_MAX_RATE, flow), data);
      expect_equal("FLOW_MAX_RATE read back", data, frb_cc_h_value("FLOW_MAX_RATE_MASK"));
    end

    $display("frb_cc_regs.h: FLOW_CONTROL and FLOW_STATUS on flow 37");
    flow = 37;
    apb_write(frb_cc_h_value("REG_IRQ_ENABLE"), frb_cc_h_value("IRQ_ALL"), 1'b0);
    apb_access(1'b1, frb_cc_h_flow_reg(FLOW_CONTROL, flow), frb_cc_h_value("FLOW_CONTROL_ENABLE"),
               4'hF, data, error, waits);
    expect_equal("PSLVERR of the enable", error, 0);
    expect_equal("kind of the enable", last_access.kind, ACCESS_ENABLE);
    expect_equal("flow of the enable", last_access.flow, flow);
    expect_equal("enabled flows", sched_enabled, longint'(1) << flow);
    apb_read(frb_cc_h_flow_reg(FLOW_CONTROL, flow), data);
    expect_equal("FLOW_CONTROL read", data, frb_cc_h_value("FLOW_CONTROL_ENABLE"));
    apb_read(frb_cc_h_flow_reg(FLOW_STATUS, flow), data);
    expect_equal("FLOW_STATUS read", data & frb_cc_h_value("FLOW_STATUS_ENABLED"), frb_cc_h_value(
                 "FLOW_STATUS_ENABLED"));
    apb_access(1'b1, frb_cc_h_flow_reg(FLOW_CONTROL, flow), frb_cc_h_value("FLOW_CONTROL_ENABLE"),
               4'hF, data, error, waits);
    expect_equal("PSLVERR of an enable of an enabled flow", error, 1);
    expect_equal("wait states of an enable of an enabled flow", waits, 0);
    apb_write(frb_cc_h_value("REG_PERIOD"), frb_cc_h_value("PERIOD_MAX"), 1'b1);
    apb_write(frb_cc_h_value("REG_RATE_AI"), 32'h00500, 1'b0);
    apb_access(1'b1, frb_cc_h_flow_reg(FLOW_CONTROL, flow), 32'h0, 4'hF, data, error, waits);
    expect_equal("PSLVERR of a disable", error, 0);
    expect_equal("wait states of a disable", waits, 0);
    expect_equal("disables", disables, 1);
    expect_equal("disabled flow", disabled_flow, flow);
    expect_equal("enabled flows after the disable", sched_enabled, 0);
    apb_write(frb_cc_h_flow_reg(FLOW_CONTROL, flow), 32'h0, 1'b0);
    expect_equal("disables after a disable of a disabled flow", disables, 1);

    $display("frb_cc_regs.h: STATE_SELECT and the state reads");
    for (int draw = 0; draw < 8; draw++) begin
      int unsigned path;
      int unsigned state;
      flow = $urandom_range(FLOWS - 1, 0);
      path = $urandom_range(PATHS - 1, 0);
      word = frb_cc_h_state_select(flow, path);
      apb_write(frb_cc_h_value("REG_STATE_SELECT"), word | 32'hFFFF_0000, 1'b0);
      apb_read(frb_cc_h_value("REG_STATE_SELECT"), data);
      expect_equal("STATE_SELECT read back", data, word);
      for (state = 0; state < 8; state++) begin
        apb_read(frb_cc_h_value("REG_STATE_UNSENT") + 4 * state, data);
        expect_equal("state read", data, STATE_PATTERN | (state << 16) | (path << 8) | flow);
      end
      apb_write(frb_cc_h_value("REG_STATE_TOKENS"), '0, 1'b1);
    end

    $display("frb_cc_regs.h: counter offsets and interrupt bits");
    pulse(EVENTS'(1) << EVENT_DOORBELL, 3, '0);
    pulse(EVENTS'(1) << EVENT_DOORBELL_DROP, 2, '0);
    pulse((EVENTS'(1) << EVENT_DOORBELL_DROP) | (EVENTS'(1) << EVENT_OVERFLOW_DROP), 2, '0);
    pulse(EVENTS'(1) << EVENT_OVERFLOW_DROP, 1, '0);
    pulse(EVENTS'(1) << EVENT_GRANT, 2, 14'd1500);
    pulse(EVENTS'(1) << EVENT_GRANT, 1, 14'd64);
    pulse(EVENTS'(1) << EVENT_CNP, 4, '0);
    pulse(EVENTS'(1) << EVENT_LOSS, 5, '0);
    pulse(EVENTS'(1) << EVENT_TIMEOUT, 6, '0);
    pulse(EVENTS'(1) << EVENT_FEEDBACK_DROP, 7, '0);
    pulse(EVENTS'(1) << EVENT_CUT, 8, '0);
    pulse(EVENTS'(1) << EVENT_PATH_DOWN, 9, '0);
    apb_read(frb_cc_h_value("REG_CNT_DOORBELLS"), data);
    expect_equal("CNT_DOORBELLS", data, 3);
    apb_read(frb_cc_h_value("REG_CNT_DOORBELL_DROPS"), data);
    expect_equal("CNT_DOORBELL_DROPS", data, 7);
    apb_read(frb_cc_h_value("REG_CNT_GRANTS"), data);
    expect_equal("CNT_GRANTS", data, 3);
    apb_read(frb_cc_h_value("REG_CNT_GRANTED_BYTES"), data);
    expect_equal("CNT_GRANTED_BYTES", data, 3064);
    apb_read(frb_cc_h_value("REG_CNT_CNPS"), data);
    expect_equal("CNT_CNPS", data, 4);
    apb_read(frb_cc_h_value("REG_CNT_LOSSES"), data);
    expect_equal("CNT_LOSSES", data, 5);
    apb_read(frb_cc_h_value("REG_CNT_TIMEOUTS"), data);
    expect_equal("CNT_TIMEOUTS", data, 6);
    apb_read(frb_cc_h_value("REG_CNT_FEEDBACK_DROPS"), data);
    expect_equal("CNT_FEEDBACK_DROPS", data, 7);
    apb_read(frb_cc_h_value("REG_CNT_CUTS"), data);
    expect_equal("CNT_CUTS", data, 8);
    apb_read(frb_cc_h_value("REG_CNT_PATHS_DOWN"), data);
    expect_equal("CNT_PATHS_DOWN", data, 9);
    apb_read(frb_cc_h_value("REG_IRQ_STATUS"), data);
    expect_equal("IRQ_STATUS after events", data, frb_cc_h_value("IRQ_ALL"));
    expect_equal("irq", irq, 1);
    apb_write(frb_cc_h_value("REG_IRQ_STATUS"), frb_cc_h_value("IRQ_DOORBELL_DROP"
              ) | frb_cc_h_value("IRQ_PATH_DOWN"), 1'b0);
    apb_read(frb_cc_h_value("REG_IRQ_STATUS"), data);
    expect_equal("IRQ_STATUS after a clear", data, frb_cc_h_value("IRQ_FEEDBACK_DROP"));
    apb_write(frb_cc_h_value("REG_IRQ_ENABLE"), frb_cc_h_value("IRQ_PATH_DOWN"), 1'b0);
    expect_equal("irq with FEEDBACK_DROP masked", irq, 0);
    pulse(EVENTS'(1) << EVENT_PATH_DOWN, 1, '0);
    expect_equal("irq after PATH_DOWN", irq, 1);
    apb_write(frb_cc_h_value("REG_CNT_CUTS"), '0, 1'b1);
  endtask

  initial begin
    errors                = 0;
    cycles                = 0;
    disables              = 0;
    disabled_flow         = '0;
    rst_n                 = 1'b0;
    apb_psel              = 1'b0;
    apb_penable           = 1'b0;
    apb_pwrite            = 1'b0;
    apb_paddr             = '0;
    apb_pwdata            = '0;
    apb_pstrb             = '0;
    pipe_regs_tick_active = 1'b0;
    events                = '0;
    grant_regs_length     = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int f = 0; f < FLOWS; f++) begin
      config_store[f] = frb_cc_h_value("FLOW_CONFIG_RESET");
      max_store[f] = frb_cc_h_value("FLOW_MAX_RATE_RESET");
    end
    check_constants();
    check_registers();

    errors += frb_cc_h_unasked();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
