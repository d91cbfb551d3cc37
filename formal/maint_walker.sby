# Maintenance walker: done only after every acknowledgement and the drain of
# the write-back entries busy at the end of the walk

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top frb_fv_maint_walker frb_pkg.sv frb_maint_walker.sv frb_fv_maint_walker.sv
prep -top frb_fv_maint_walker

[files]
../rtl/frb_pkg.sv
../rtl/frb_maint_walker.sv
frb_fv_maint_walker.sv
