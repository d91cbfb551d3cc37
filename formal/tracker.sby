# Order tracker, read side: per-ID order and every beat of a visit in its
# place, once, with its data; two IDs, slots 0 to 3, data compared on four
# bits. Bounded: checked for the first 11 cycles after reset only

[options]
mode bmc
depth 11
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_tracker frb_pkg.sv frb_fifo.sv frb_rr_arb.sv frb_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv frb_order_tracker.sv frb_trk_watch_ref.sv frb_fv_tracker.sv
prep -top frb_fv_tracker

[files]
../rtl/frb_pkg.sv
../rtl/frb_fifo.sv
../rtl/frb_rr_arb.sv
../rtl/frb_ram_1r1w.sv
../rtl/sim/fakeregfile_32x46.sv
../rtl/sim/fakeregfile_64x64.sv
../rtl/sim/fakeregfile_128x64.sv
../rtl/frb_order_tracker.sv
../rtl/chk/frb_trk_watch_ref.sv
frb_fv_tracker.sv
