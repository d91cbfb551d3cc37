rtl/frb_pkg.sv
rtl/frb_fifo.sv
rtl/frb_rr_arb.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/frb_ram_1r1w.sv
rtl/frb_ing_rsplit.sv
rtl/frb_ing_wgather.sv
rtl/frb_axi_ingress.sv
rtl/frb_order_tracker.sv
rtl/chk/frb_axi_ingress_chk.sv
rtl/chk/frb_trk_watch_ref.sv
rtl/chk/frb_order_tracker_chk.sv
dv/unit/ports/tb_ports.sv
