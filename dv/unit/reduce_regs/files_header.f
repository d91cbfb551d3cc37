rtl/reduce/frb_reduce_pkg.sv
rtl/reduce/frb_reduce_regs.sv
rtl/reduce/chk/frb_reduce_regs_chk.sv
dv/unit/reduce_regs/tb_reduce_regs_header.sv
