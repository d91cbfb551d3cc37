# Scheduler progress: a flow that is ready at every grant attempt is passed
# over by fewer than 64 attempts, attempts name a ready, unlocked flow and
# come only with a credit, and an attempt is offered whenever a flow is
# ready and a credit is free
# Package sizes (64 flows), with every input free: updates, enables,
# disables, the doorbell, pipeline and grant masks, the lock, the credit
# and the pipeline's ready. Readiness is the scheduler's own, which the
# readiness proof ties to the checker's reference. A lemma ties
# each flow's count of passes to its distance from the start of the
# round-robin search. Proved by k-induction at depth 2.
# Checker assertions: a_round_robin, a_attempt_ready_flow,
# a_attempt_with_credit, a_attempt_when_ready, a_attempt_never_locked
# (readiness taken from the scheduler, not from the checker's reference)

[options]
mode prove
depth 2
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_cc_progress frb_cc_pkg.sv frb_cc_sched.sv frb_fv_cc_progress.sv
prep -top frb_fv_cc_progress

[files]
../rtl/cc/frb_cc_pkg.sv
../rtl/cc/frb_cc_sched.sv
frb_fv_cc_progress.sv
