// Flow testbench build size
`ifndef NBF_FLOWTB_DEFS_SVH
`define NBF_FLOWTB_DEFS_SVH

`ifndef NBF_FLOWTB_NBEAM
`define NBF_FLOWTB_NBEAM 4
`endif

`endif
