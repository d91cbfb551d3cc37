rtl/frb_pkg.sv
rtl/frb_maint_walker.sv
rtl/frb_maint.sv
rtl/chk/frb_maint_order_ref.sv
rtl/chk/frb_maint_chk.sv
dv/unit/maint/tb_maint.sv
