// Transmit testbench build size
`ifndef NBF_TXTB_DEFS_SVH
`define NBF_TXTB_DEFS_SVH

`ifndef NBF_TXTB_NCH
`define NBF_TXTB_NCH 64
`endif

`endif
