# Tick walker: every flow ticked exactly once a period, on the cycle with
# tau mod T = f x T/64, the lock window and its flow before every tick, and
# the rotation of each tick
# Package sizes (64 flows, 32-bit time), with any legal period, which may
# change in any cycle. Lemmas tie the walker's registered schedule and its
# period-modulo-3 counters to the time counter, and the checker's tick
# spacing to the phase. Proved by k-induction at depth 2.
# Checker assertions: a_time_zero_after_reset, a_time_advance,
# a_tick_on_its_cycle, a_tick_flow, a_tick_spacing, a_tick_not_missed,
# a_tick_rotation, a_lock_window, a_lock_flow, a_lock_before_tick,
# a_lock_names_tick (a_period_legal is assumed here)

[options]
mode prove
depth 2
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_cc_tick frb_cc_pkg.sv frb_cc_tick.sv frb_fv_cc_tick.sv
prep -top frb_fv_cc_tick

[files]
../rtl/cc/frb_cc_pkg.sv
../rtl/cc/frb_cc_tick.sv
frb_fv_cc_tick.sv
