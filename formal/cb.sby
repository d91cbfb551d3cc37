# Coalescing buffer with the data stage: no array read of a line while a
# dirty entry holds it, and one entry a line; T2 is modelled by its rules.
# Bounded: checked for the first 13 cycles after reset only

[options]
mode bmc
depth 13
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --top frb_fv_cb frb_pkg.sv frb_fifo.sv frb_ram_1p.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeram7_256x32.sv fakeram7_128x64.sv fakeram7_2048x39.sv frb_atomic_alu.sv frb_atomic_unit.sv frb_data_array.sv frb_cb_hazard_ref.sv frb_fv_cb.sv
prep -top frb_fv_cb

[files]
../rtl/frb_pkg.sv
../rtl/frb_fifo.sv
../rtl/frb_ram_1p.sv
../rtl/sim/fakeram7_256x256.sv
../rtl/sim/fakeram7_64x256.sv
../rtl/sim/fakeram7_256x32.sv
../rtl/sim/fakeram7_128x64.sv
../rtl/sim/fakeram7_2048x39.sv
../rtl/frb_atomic_alu.sv
../rtl/frb_atomic_unit.sv
../rtl/frb_data_array.sv
../rtl/chk/frb_cb_hazard_ref.sv
frb_fv_cb.sv
