rtl/frb_pkg.sv
rtl/frb_stash.sv
rtl/chk/frb_stash_chk.sv
dv/unit/stash/tb_stash.sv
