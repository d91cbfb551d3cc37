// Event pipeline register access

module frb_cc_pipe_access
  import frb_cc_pkg::*;
  import frb_cc_pipe_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             access_take,
    input  access_e                          access_kind,
    input  logic        [       PATH_W-1:0]  access_path,
    input  state_e                           access_state,
    input  logic        [             31:0]  access_wdata,
    input  logic        [              3:0]  access_wstrb,
    input  logic                             access_enabled,
    input  logic                             access_busy,
    input  logic                             response_valid,
    input  logic        [       RATE_W-1:0]  rate_min,
    input  logic                             setup_s1,
    input  logic                             read_s1,
    input  flow_config_t                     settings_s1,
    input  logic        [        PATHS-1:0]  up_s1,
    input  logic        [PATHS-1:0][RATE_W-1:0] rate_s1,
    input  seq_row_t                         seq_s1,
    input  logic                             check_s2,
    input  logic                             read_s3,
    input  path_row_t                        path_s3,
    input  logic        [        PATHS-1:0]  up_s3,
    input  logic        [PATHS-1:0][TOKEN_W-1:0] refilled_s3,
    output logic                             access_open,
    output logic                             writes_settings,
    output logic                             writes_paths,
    output flow_config_t                     settings,
    output logic                             error,
    output logic        [             31:0]  rdata
);

  logic                  open_q;
  access_e               kind_q;
  logic [  PATH_W-1:0]   path_q;
  state_e                state_q;
  logic [        31:0]   wdata_q;
  logic [         3:0]   wstrb_q;
  logic                  enabled_q;
  logic                  busy_q;
  flow_config_t          settings_q;
  logic                  error_q;
  logic [        31:0]   rdata_q;
  logic [        31:0]   stored_word;
  logic [        31:0]   strobe_mask;
  logic [        31:0]   merged;
  flow_config_t          merged_settings;
  logic [RATE_W+1:0]     rate_floor;
  logic                  settings_bad;
  // The reciprocal is not readable through the registers
  /* verilator lint_off UNUSEDSIGNAL */
  path_state_t           state_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  // FLOW_CONFIG as software sees it
  function automatic logic [31:0] config_word(input logic [PATHS_W-1:0] paths, input logic fixed,
                                              input logic [MSS_W-1:0] mss);
    logic [31:0] word;
    word = '0;
    word[CONFIG_PATHS_LSB+:PATHS_W] = paths;
    word[CONFIG_FIXED_BIT] = fixed;
    word[CONFIG_MSS_LSB+:MSS_W] = mss;
    return word;
  endfunction

  // Keep the one access in flight until its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (access_take) begin
      open_q <= 1'b1;
    end else if (response_valid) begin
      open_q <= 1'b0;
    end
  end

  // Sample enabled and busy before the access makes the flow active
  always_ff @(posedge clk) begin
    if (access_take) begin
      kind_q    <= access_kind;
      path_q    <= access_path;
      state_q   <= access_state;
      wdata_q   <= access_wdata;
      wstrb_q   <= access_wstrb;
      enabled_q <= access_enabled;
      busy_q    <= access_busy;
    end
  end

  // Merge a write with the stored fields
  assign stored_word = (kind_q == ACCESS_WRITE_MAX) ? 32'(settings_s1.max_rate) :
      config_word(settings_s1.paths, settings_s1.fixed, settings_s1.mss);

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{wstrb_q[b]}};
  end

  assign merged = (wdata_q & strobe_mask) | (stored_word & ~strobe_mask);

  always_comb begin
    merged_settings = settings_s1;
    if (kind_q == ACCESS_WRITE_CONFIG) begin
      merged_settings.paths = merged[CONFIG_PATHS_LSB+:PATHS_W];
      merged_settings.fixed = merged[CONFIG_FIXED_BIT];
      merged_settings.mss   = merged[CONFIG_MSS_LSB+:MSS_W];
    end else if (kind_q == ACCESS_WRITE_MAX) begin
      merged_settings.max_rate = merged[RATE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (setup_s1) begin
      settings_q <= merged_settings;
    end
  end

  // Check the fields, and that the maximum covers the minimum rate on each path
  always_comb begin
    case (settings_q.paths)
      3'd1:    rate_floor = (RATE_W + 2)'(rate_min);
      3'd2:    rate_floor = (RATE_W + 2)'(rate_min) << 1;
      3'd3:    rate_floor = ((RATE_W + 2)'(rate_min) << 1) + (RATE_W + 2)'(rate_min);
      default: rate_floor = (RATE_W + 2)'(rate_min) << 2;
    endcase
  end

  assign settings_bad = (settings_q.paths == '0) || (settings_q.paths > PATHS_W'(PATHS)) ||
      (settings_q.mss < MSS_W'(MSS_MIN)) || (settings_q.mss > MSS_W'(MSS_MAX)) ||
      ((RATE_W + 2)'(settings_q.max_rate) < rate_floor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else if (check_s2) begin
      case (kind_q)
        ACCESS_WRITE_CONFIG, ACCESS_WRITE_MAX: error_q <= enabled_q || busy_q || settings_bad;
        ACCESS_ENABLE:                         error_q <= busy_q || settings_bad;
        default:                               error_q <= 1'b0;
      endcase
    end
  end

  // Build the read data as the fields arrive
  assign state_s3 = path_s3[path_q];

  always_ff @(posedge clk) begin
    if (setup_s1) begin
      rdata_q <= '0;
      if (read_s1) begin
        case (kind_q)
          ACCESS_READ_CONFIG: begin
            rdata_q <= config_word(settings_s1.paths, settings_s1.fixed, settings_s1.mss);
          end
          ACCESS_READ_MAX: begin
            rdata_q <= 32'(settings_s1.max_rate);
          end
          ACCESS_READ_STATUS: begin
            rdata_q[STATUS_ENABLED_BIT] <= enabled_q;
            rdata_q[STATUS_BUSY_BIT] <= busy_q;
            rdata_q[STATUS_PATHS_UP_LSB+:PATHS] <= up_s1;
          end
          ACCESS_READ_STATE: begin
            case (state_q)
              STATE_UNSENT:       rdata_q <= seq_s1.unsent;
              STATE_SEQUENCE:     rdata_q <= seq_s1.byte_sequence;
              STATE_RATE_CURRENT: rdata_q <= 32'(rate_s1[path_q]);
              default: begin
              end
            endcase
          end
          default: begin
          end
        endcase
      end
    end else if (read_s3 && (kind_q == ACCESS_READ_STATE)) begin
      case (state_q)
        STATE_RATE_TARGET: rdata_q <= 32'(state_s3.rate_target);
        STATE_ALPHA:       rdata_q <= 32'(state_s3.alpha);
        STATE_TOKENS:      rdata_q <= 32'($signed(refilled_s3[path_q]));
        STATE_BYTES:       rdata_q <= 32'(state_s3.bytes);
        STATE_PATH: begin
          rdata_q                                   <= '0;
          rdata_q[STATE_PATH_UP_BIT]                <= up_s3[path_q];
          rdata_q[STATE_PATH_HOLD_LSB+:HOLD_W]      <= state_s3.hold;
          rdata_q[STATE_PATH_I_LSB+:STEP_W]         <= state_s3.step_i;
          rdata_q[STATE_PATH_J_LSB+:STEP_W]         <= state_s3.step_j;
        end
        default: begin
        end
      endcase
    end
  end

  assign access_open = open_q;
  assign writes_settings = (kind_q == ACCESS_WRITE_CONFIG) || (kind_q == ACCESS_WRITE_MAX);
  assign writes_paths = kind_q == ACCESS_WRITE_CONFIG;
  assign settings = settings_q;
  assign error = error_q;
  assign rdata = rdata_q;

endmodule
