# Op pool: no op lost, duplicated or reordered, and the entries in use match
# the ops held; a bounded check of 8 cycles from reset, not a proof

[options]
mode bmc
depth 8
timeout 480

[engines]
abc bmc3

[script]
read_slang --top frb_fv_op_pool frb_pkg.sv frb_rr_arb.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv frb_ram_1r1w.sv frb_op_pool.sv frb_op_pool_ref.sv frb_fv_op_pool.sv
prep -top frb_fv_op_pool

[files]
../rtl/frb_pkg.sv
../rtl/frb_rr_arb.sv
../rtl/sim/fakeregfile_32x46.sv
../rtl/sim/fakeregfile_64x64.sv
../rtl/sim/fakeregfile_128x64.sv
../rtl/frb_ram_1r1w.sv
../rtl/frb_op_pool.sv
../rtl/chk/frb_op_pool_ref.sv
frb_fv_op_pool.sv
