# Accumulator write queue and bypasses: no overflow, one write a bank a
# cycle, each owed beat of a row written once and in order, the newest value
# of a row at X, and an egress push only with a free entry
# Package sizes (4 banks, a 2-entry queue, P from 1 to 8), with ops on slots
# 0 to 3 only. Their beats 0 lie in all four banks, and 16 rows a bank stay
# in use, so rows collide often.
# Each bank model keeps one symbolic row and one bank row is watched. Only
# data bits 1:0 of that row are compared, and the lane ALU output is cut
# free, because the proof is about where the data goes, not its value.
# Checker assertions: a_wq_no_overflow, a_one_write_per_bank,
# a_write_in_bank_order, a_wq_matches_pending, a_operand_newest (checked
# against every row, one cycle late), a_push_with_room

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top frb_fv_reduce_wq frb_reduce_pkg.sv frb_fv_held_stream.sv frb_ram_1p.sv fakeram7_256x256_watch.sv frb_reduce_alu.sv frb_reduce_accum.sv frb_fv_reduce_wq.sv
prep -top frb_fv_reduce_wq
cutpoint w:dut.alu_result_x w:dut.alu_saturated_x

[files]
../rtl/reduce/frb_reduce_pkg.sv
frb_fv_held_stream.sv
../rtl/frb_ram_1p.sv
fakeram7_256x256_watch.sv
../rtl/reduce/frb_reduce_alu.sv
../rtl/reduce/frb_reduce_accum.sv
frb_fv_reduce_wq.sv
