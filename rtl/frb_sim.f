-f rtl/frb_rtl.f
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/sim/fakeregfile_64x64.sv
rtl/chk/frb_atomic_alu_chk.sv
rtl/chk/frb_cb_hazard_ref.sv
rtl/chk/frb_atomic_unit_chk.sv
rtl/chk/frb_axi_ingress_chk.sv
rtl/chk/frb_data_array_chk.sv
rtl/chk/frb_fifo_chk.sv
rtl/chk/frb_mem_if_chk.sv
rtl/chk/frb_mshr_replay_ref.sv
rtl/chk/frb_mshr_chk.sv
rtl/chk/frb_op_pool_ref.sv
rtl/chk/frb_op_pool_wait_ref.sv
rtl/chk/frb_op_pool_chk.sv
rtl/chk/frb_trk_watch_ref.sv
rtl/chk/frb_order_tracker_chk.sv
rtl/chk/frb_regs_chk.sv
rtl/chk/frb_slice_fill_chk.sv
rtl/chk/frb_sketch_chk.sv
rtl/chk/frb_stash_chk.sv
rtl/chk/frb_tag_pipe_chk.sv
rtl/chk/frb_top_chk.sv
rtl/chk/frb_wbb_chk.sv
rtl/chk/frb_slice_chk.sv
rtl/chk/frb_maint_order_ref.sv
rtl/chk/frb_maint_chk.sv
