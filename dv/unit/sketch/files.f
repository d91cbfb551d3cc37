rtl/frb_pkg.sv
rtl/frb_fifo.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/frb_ram_1r1w.sv
rtl/frb_sketch_hash.sv
rtl/frb_sketch_slots.sv
rtl/frb_sketch.sv
rtl/chk/frb_sketch_chk.sv
dv/unit/sketch/tb_sketch.sv
