rtl/frb_pkg.sv
rtl/frb_rr_arb.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/frb_ram_1r1w.sv
rtl/frb_op_pool.sv
rtl/chk/frb_op_pool_ref.sv
rtl/chk/frb_op_pool_wait_ref.sv
rtl/chk/frb_op_pool_chk.sv
dv/unit/op_pool/tb_op_pool.sv
