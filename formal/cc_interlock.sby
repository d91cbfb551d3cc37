# Event pipeline issue and stage control: never two events of one flow in
# the pipeline at once, and a tick of an enabled flow taken in its cycle
# Package sizes (64 flows, six stages). The flow-state RAMs are cut out,
# so every read returns any value, except that a row's path count is
# legal (1 to 4). Ticks come in flow order at least 16 cycles apart, each
# behind a lock of TICK_LEAD cycles, which covers every period. The enable
# flags follow the pipeline's enables, and disables come at any time.
# Register accesses come one at a time and an ENABLE only for a disabled
# flow; grant attempts name a flow that is enabled, outside the pipeline
# and not locked, only with a credit. Lemmas tie the held flags to the
# passes and operations in flight, the passes of a tick or enable to its
# counters, and the passes of a locked flow to the age of the lock.
# Proved by k-induction at depth 3.
# Checker assertions: a_interlock_stages, a_own_slot_op,
# a_interlock_active, a_interlock_lock, a_take_flows, a_active_after_take,
# a_doorbell_pass, a_doorbell_pass_flow, a_tick_taken, a_age_taken, and
# a_tick_alone, a_own_single and a_enable_clear_of_tick of the issue checker

[options]
mode prove
depth 3
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_cc_interlock frb_cc_pkg.sv frb_cc_pipe_pkg.sv frb_fv_held_stream.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv frb_ram_1r1w.sv frb_cc_refill.sv frb_cc_wait.sv frb_cc_pipe_issue.sv frb_cc_pipe_access.sv frb_cc_pipe.sv frb_fv_cc_interlock.sv
prep -top frb_fv_cc_interlock
cutpoint w:dut.head_rdata w:dut.seq_rdata
memory_map
opt_clean

[files]
../rtl/cc/frb_cc_pkg.sv
../rtl/cc/frb_cc_pipe_pkg.sv
frb_fv_held_stream.sv
../rtl/sim/fakeregfile_128x64.sv
../rtl/sim/fakeregfile_64x64.sv
../rtl/sim/fakeregfile_32x46.sv
../rtl/frb_ram_1r1w.sv
../rtl/cc/frb_cc_refill.sv
../rtl/cc/frb_cc_wait.sv
../rtl/cc/frb_cc_pipe_issue.sv
../rtl/cc/frb_cc_pipe_access.sv
../rtl/cc/frb_cc_pipe.sv
frb_fv_cc_interlock.sv
