# Write-back buffer: ordering, ownership, nothing lost or duplicated

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top frb_fv_wbb frb_pkg.sv frb_fifo.sv frb_rr_arb.sv frb_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv frb_wbb.sv frb_fv_wbb.sv
prep -top frb_fv_wbb

[files]
../rtl/frb_pkg.sv
../rtl/frb_fifo.sv
../rtl/frb_rr_arb.sv
../rtl/frb_ram_1r1w.sv
../rtl/sim/fakeregfile_32x46.sv
../rtl/sim/fakeregfile_64x64.sv
../rtl/sim/fakeregfile_128x64.sv
../rtl/frb_wbb.sv
frb_fv_wbb.sv
