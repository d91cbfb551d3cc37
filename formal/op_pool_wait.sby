# Op pool: a waiting source is passed by at most four round-robin grants;
# the sources' ready terms are cut free

[options]
mode prove
depth 1
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top frb_fv_op_pool_wait frb_pkg.sv frb_rr_arb.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv frb_ram_1r1w.sv frb_op_pool.sv frb_op_pool_wait_ref.sv frb_fv_op_pool_wait.sv
prep -top frb_fv_op_pool_wait
cutpoint w:dut.src_ready

[files]
../rtl/frb_pkg.sv
../rtl/frb_rr_arb.sv
../rtl/sim/fakeregfile_32x46.sv
../rtl/sim/fakeregfile_64x64.sv
../rtl/sim/fakeregfile_128x64.sv
../rtl/frb_ram_1r1w.sv
../rtl/frb_op_pool.sv
../rtl/chk/frb_op_pool_wait_ref.sv
frb_fv_op_pool_wait.sv
