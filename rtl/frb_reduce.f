rtl/frb_fifo.sv
rtl/frb_ram_1p.sv
rtl/frb_ram_1r1w.sv
rtl/reduce/frb_reduce_pkg.sv
rtl/reduce/frb_reduce_alu.sv
rtl/reduce/frb_reduce_ingress.sv
rtl/reduce/frb_reduce_slots.sv
rtl/reduce/frb_reduce_accum.sv
rtl/reduce/frb_reduce_egress.sv
rtl/reduce/frb_reduce_regs.sv
rtl/reduce/frb_reduce.sv
