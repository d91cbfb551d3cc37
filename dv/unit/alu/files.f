rtl/frb_pkg.sv
rtl/frb_atomic_alu.sv
rtl/chk/frb_atomic_alu_chk.sv
dv/unit/alu/tb_alu.sv
