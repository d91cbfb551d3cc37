// Congestion-control engine testbench classes

package frb_cc_tb_pkg;
  import frb_cc_pkg::*;

  `include "frb_cc_model_dpi.svh"

  localparam int CLK_PERIOD = 8;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int ERROR_LIMIT = 30;
  localparam longint TOKEN_ONE = 4096;
  localparam int CLEAR_CYCLES = 80;
  localparam int PIPE_WAIT_MAX = 64;

  // Engine time as the ports show it, kept by the port observer
  longint cycle_now = 0;
  longint last_progress = 0;

  function automatic longint now();
    return cycle_now;
  endfunction

  function automatic logic [11:0] flow_reg(int flow, logic [3:0] offset);
    return REG_FLOW_BASE + 12'(REG_FLOW_STRIDE * flow) + 12'(offset);
  endfunction

  function automatic logic [31:0] config_word(int paths, bit fixed, int mss);
    return 32'(paths) | (32'(fixed) << CONFIG_FIXED_BIT) | (32'(mss) << CONFIG_MSS_LSB);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic longint share(longint max_rate, int paths);
    case (paths)
      2: return max_rate >> 1;
      3: return (max_rate * 699051) >> 21;
      4: return max_rate >> 2;
      default: return max_rate;
    endcase
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      1: return "CNP";
      2: return "LOSS";
      3: return "TIMEOUT";
      default: return "reserved";
    endcase
  endfunction

  `include "frb_cc_tb_ports.svh"
  `include "frb_cc_tb_score.svh"
  `include "frb_cc_tb_rates.svh"
  `include "frb_cc_tb_env.svh"
  `include "frb_cc_tb_directed.svh"
  `include "frb_cc_tb_corner.svh"
  `include "frb_cc_tb_random.svh"

endpackage
