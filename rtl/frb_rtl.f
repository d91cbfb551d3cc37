rtl/frb_pkg.sv
rtl/frb_fifo.sv
rtl/frb_rr_arb.sv
rtl/frb_ram_1p.sv
rtl/frb_ram_1r1w.sv
rtl/frb_atomic_alu.sv
rtl/frb_axi_ingress.sv
rtl/frb_atomic_unit.sv
rtl/frb_data_array.sv
rtl/frb_ing_rsplit.sv
rtl/frb_ing_wgather.sv
rtl/frb_maint_walker.sv
rtl/frb_maint.sv
rtl/frb_mem_if.sv
rtl/frb_mshr.sv
rtl/frb_op_pool.sv
rtl/frb_order_tracker.sv
rtl/frb_regs.sv
rtl/frb_sketch_hash.sv
rtl/frb_sketch_slots.sv
rtl/frb_sketch.sv
rtl/frb_slice.sv
rtl/frb_stash.sv
rtl/frb_tag_pipe.sv
rtl/frb_victim_sel.sv
rtl/frb_wbb.sv
rtl/frb_xbar.sv
rtl/frb_top.sv
