# Maintenance controller: completion order and start bound; walkers and the
# empty-range test are cut free

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top frb_fv_maint frb_pkg.sv frb_maint_walker.sv frb_maint.sv frb_maint_order_ref.sv frb_fv_maint.sv
prep -top frb_fv_maint
cutpoint w:dut.wlk_done w:dut.wlk_err w:dut.src_empty

[files]
../rtl/frb_pkg.sv
../rtl/frb_maint_walker.sv
../rtl/frb_maint.sv
../rtl/chk/frb_maint_order_ref.sv
frb_fv_maint.sv
