# Scheduler readiness: a flow is offered to the pipeline exactly when it is
# enabled, has unsent bytes and an up path, its eligibility time has come,
# and no doorbell, pass, grant or tick lock holds it
# Package sizes (64 flows, 12-bit eligibility waits), with one watched flow,
# any of the 64, and every other input free. The environment sends an
# update with every enable, as the pipeline does, and at least one for an
# enabled flow in every 2^18 cycles, which its tick's refresh pass gives
# once a period. Lemmas tie the watched flow's due bit and deadline to the
# reference's eligibility time. Proved by k-induction at depth 2.
# Checker assertions: a_enabled, a_attempt_ready_flow, a_attempt_when_ready
# (for the watched flow)

[options]
mode prove
depth 2
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_cc_ready frb_cc_pkg.sv frb_cc_sched.sv frb_fv_cc_ready.sv
prep -top frb_fv_cc_ready
memory_map

[files]
../rtl/cc/frb_cc_pkg.sv
../rtl/cc/frb_cc_sched.sv
frb_fv_cc_ready.sv
