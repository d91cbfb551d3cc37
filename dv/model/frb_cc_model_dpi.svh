// Congestion-control engine model imports

import "DPI-C" function void frb_cc_model_reset();
import "DPI-C" function void frb_cc_model_doorbell(
  input int unsigned cycle,
  input int unsigned flow,
  input int unsigned bytes
);
import "DPI-C" function void frb_cc_model_feedback(
  input int unsigned cycle,
  input int unsigned tdata
);
import "DPI-C" function void frb_cc_model_apb(
  input int unsigned setup,
  input int unsigned complete,
  input int write,
  input int unsigned addr,
  input int unsigned wdata,
  input int unsigned wstrb,
  input int unsigned prdata,
  input int pslverr
);
import "DPI-C" function void frb_cc_model_grant(
  input int unsigned shown,
  input int unsigned w0,
  input int unsigned w1,
  input int unsigned w2,
  input int unsigned w3
);
import "DPI-C" function void frb_cc_model_finish(
  input int unsigned cycle,
  input int drained
);
import "DPI-C" function void frb_cc_model_cycle(input int unsigned cycle);
import "DPI-C" function int frb_cc_model_errors();
import "DPI-C" function int frb_cc_model_checks();
import "DPI-C" function int unsigned frb_cc_model_expected_rate(
  input int unsigned flow,
  input int unsigned path,
  input int target
);
import "DPI-C" function int unsigned frb_cc_model_unsent(
  input int unsigned flow,
  input int unsigned cycle,
  input int most
);
import "DPI-C" function int unsigned frb_cc_model_wait(
  input int unsigned deficit,
  input int unsigned rate
);
import "DPI-C" function void frb_cc_model_print_errors(input int on);
