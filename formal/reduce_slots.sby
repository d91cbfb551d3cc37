# Slot table: S1 decides on the current state of the watched slot, a rank
# already seen changes nothing, the count stays below N and a RESULT leaves
# the count at zero
# Two jobs with constant, disjoint configurations, and the package's 64
# slots, 32 ranks and two versions. Both register-file models keep one
# symbolic row, the watched slot, which is compared with a reference that
# follows the slot protocol table. Three lemmas (table row equals the
# reference, S1 holds a checked descriptor, the owner's counts stay below
# N) make the property inductive. Proved by k-induction at depth 4.
# Checker assertions: a_state_current, a_seen_rank_kept, a_count_below_n,
# a_result_leaves_zero

[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top frb_fv_reduce_slots frb_reduce_pkg.sv frb_fv_held_stream.sv frb_fifo.sv frb_ram_1r1w.sv fakeregfile_64x64_watch.sv frb_reduce_slots.sv frb_fv_reduce_slots.sv
prep -top frb_fv_reduce_slots

[files]
../rtl/reduce/frb_reduce_pkg.sv
frb_fv_held_stream.sv
../rtl/frb_fifo.sv
../rtl/frb_ram_1r1w.sv
fakeregfile_64x64_watch.sv
../rtl/reduce/frb_reduce_slots.sv
frb_fv_reduce_slots.sv
