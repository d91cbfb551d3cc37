// Reduction engine model imports

import "DPI-C" function void frb_reduce_model_init();
import "DPI-C" function void frb_reduce_model_reset(input longint t);
import "DPI-C" function void frb_reduce_model_in_beat(
  input longint t,
  input bit [255:0] data,
  input int last,
  input int user
);
import "DPI-C" function void frb_reduce_model_out_beat(
  input longint t,
  input bit [255:0] data,
  input int last
);
import "DPI-C" function void frb_reduce_model_apb(
  input longint t,
  input int write,
  input int addr,
  input int wdata,
  input int strb,
  input int rdata,
  input int slverr
);
import "DPI-C" function void frb_reduce_model_irq(
  input longint t,
  input int irq
);
import "DPI-C" function int frb_reduce_model_errors();
import "DPI-C" function int frb_reduce_model_checks();
import "DPI-C" function int frb_reduce_model_exact_checks();
import "DPI-C" function int frb_reduce_model_pending_outputs();
import "DPI-C" function int frb_reduce_model_quiet(input longint t);
import "DPI-C" function int frb_reduce_model_job_busy(
  input int job,
  input longint t
);
import "DPI-C" function int frb_reduce_model_job_clearing(
  input int job,
  input longint t
);
import "DPI-C" function int frb_reduce_model_job_enabled(input int job);
import "DPI-C" function int frb_reduce_model_job_clean(input int job);
import "DPI-C" function int frb_reduce_model_counter(input int index);
import "DPI-C" function int frb_reduce_model_slot_count(
  input int slot,
  input int version
);
import "DPI-C" function int frb_reduce_model_slot_seen(
  input int slot,
  input int version
);
import "DPI-C" function void frb_reduce_model_report();
