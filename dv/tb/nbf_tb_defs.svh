// Testbench build sizes
`ifndef NBF_TB_DEFS_SVH
`define NBF_TB_DEFS_SVH

`ifndef NBF_TB_NCH
`define NBF_TB_NCH 64
`endif

`ifndef NBF_TB_NBEAM
`define NBF_TB_NBEAM 4
`endif

`endif
