# laypnr hook: align the port clock with the slice's tree

# Keep the virtual clock of the port delays at the arrival of the clock at the registers
align_virtual_clocks -follow
