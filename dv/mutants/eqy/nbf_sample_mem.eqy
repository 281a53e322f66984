# nbf_sample_mem with its SRAM model and lane readers against its mutated copy
[gold]
read_slang @GOLD@/nbf_pkg.sv @GOLD@/nbf_rst_retime.sv @GOLD@/nbf_sram_2p.sv @GOLD@/nbf_lane_reader.sv @GOLD@/nbf_sample_mem.sv +incdir+@GOLD@ --top nbf_sample_mem -G NCH=2 -G NBEAM=4
prep -top nbf_sample_mem
flatten
opt -full

[gate]
read_slang @GATE@/nbf_pkg.sv @GATE@/nbf_rst_retime.sv @GATE@/nbf_sram_2p.sv @GATE@/nbf_lane_reader.sv @GATE@/nbf_sample_mem.sv +incdir+@GATE@ --top nbf_sample_mem -G NCH=2 -G NBEAM=4
prep -top nbf_sample_mem
flatten
opt -full

# Ports of the lane readers and the ring are copies of nets one level up
[match *]
gold-nomatch *.u_lane.*_i*
gate-nomatch *.u_lane.*_i*
gold-nomatch *.u_lane.*_o*
gate-nomatch *.u_lane.*_o*
gold-nomatch *.u_ring.*_i*
gate-nomatch *.u_ring.*_i*

[strategy sat]
use sat
depth 10

# Partitions that hold the ring memory
[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
