# FIFO: in order, nothing lost or duplicated, at depth 3

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang --top frb_fv_fifo frb_pkg.sv frb_fifo.sv frb_fv_fifo.sv
prep -top frb_fv_fifo

[files]
../rtl/frb_pkg.sv
../rtl/frb_fifo.sv
frb_fv_fifo.sv
