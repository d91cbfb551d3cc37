rtl/reduce/frb_reduce_pkg.sv
rtl/reduce/frb_reduce_alu.sv
rtl/reduce/chk/frb_reduce_alu_chk.sv
dv/unit/reduce_alu/tb_reduce_alu.sv
