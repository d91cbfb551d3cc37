rtl/cc/frb_cc_pkg.sv
rtl/cc/frb_cc_regs.sv
rtl/cc/chk/frb_cc_regs_chk.sv
dv/unit/cc_regs/tb_cc_regs_header.sv
