// Reduction engine testbench classes

package frb_reduce_tb_pkg;
  import frb_reduce_pkg::*;

  `include "frb_reduce_model_dpi.svh"

  localparam int CLK_PERIOD = 10;
  localparam int WATCHDOG_CYCLES = 30000;

  // Progress and performance figures, kept by the port observer
  longint last_progress = 0;
  longint last_in_at = 0;
  longint in_headers = 0;
  bit perf_window;
  int perf_low;
  int perf_beats;

  function automatic longint now();
    return longint'($time / CLK_PERIOD);
  endfunction

  `include "frb_reduce_tb_lanes.svh"
  `include "frb_reduce_tb_ports.svh"
  `include "frb_reduce_tb_workers.svh"
  `include "frb_reduce_tb_env.svh"
  `include "frb_reduce_tb_directed.svh"
  `include "frb_reduce_tb_rules.svh"
  `include "frb_reduce_tb_random.svh"

endpackage
