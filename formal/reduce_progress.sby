# Accumulator: the first slot of the head op, with a credit when it sends,
# is held at most 2 cycles. Slot table: a descriptor waits at most 1 cycle
# while the op FIFO drains (the accumulator takes every op it is offered).
# Package sizes, with the accumulator's ops on slots 0 to 3 only; the bank
# and register-file models keep one symbolic row. Both bounds are tight:
# a bound one lower fails.
# Checker assertions: a_first_slot_wait, a_desc_take_wait

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top frb_fv_reduce_progress frb_reduce_pkg.sv frb_fv_held_stream.sv frb_fifo.sv frb_ram_1p.sv frb_ram_1r1w.sv fakeram7_256x256_watch.sv fakeregfile_64x64_watch.sv frb_reduce_alu.sv frb_reduce_accum.sv frb_reduce_slots.sv frb_fv_reduce_progress.sv
prep -top frb_fv_reduce_progress
cutpoint w:accum.alu_result_x w:accum.alu_saturated_x

[files]
../rtl/reduce/frb_reduce_pkg.sv
frb_fv_held_stream.sv
../rtl/frb_fifo.sv
../rtl/frb_ram_1p.sv
../rtl/frb_ram_1r1w.sv
fakeram7_256x256_watch.sv
fakeregfile_64x64_watch.sv
../rtl/reduce/frb_reduce_alu.sv
../rtl/reduce/frb_reduce_accum.sv
../rtl/reduce/frb_reduce_slots.sv
frb_fv_reduce_progress.sv
