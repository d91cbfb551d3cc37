rtl/frb_pkg.sv
rtl/frb_regs.sv
rtl/chk/frb_regs_chk.sv
dv/unit/regs/tb_regs.sv
