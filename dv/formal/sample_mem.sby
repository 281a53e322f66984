# Sample memory at 1 channel and 4 beams under legal line timing, with the
# harness in nbf_sample_mem_formal.sv. Bounded proof of 80 cycles from a full
# ring with no lane started. A line can start in period 1 and computes from
# 15 periods later, so 80 cycles hold a whole first line of up to 24 outputs
# (three rotations of the 8-period slot pattern), or a short first line, its
# lookahead refill in the idle periods after it and the start and first
# outputs of a second line. Every start period, slot offset, delay and step
# sequence is free within those cycles.
[options]
mode bmc
depth 80
multiclock off

[engines]
abc bmc3

[script]
read_slang -I . nbf_pkg.sv nbf_rst_retime.sv nbf_sram_2p.sv nbf_lane_reader.sv nbf_sample_mem.sv nbf_sample_mem_formal.sv --top nbf_sample_mem_formal
prep -top nbf_sample_mem_formal
flatten
opt_clean

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_sram_2p.sv
../../rtl/nbf_lane_reader.sv
../../rtl/nbf_sample_mem.sv
nbf_sample_mem_formal.sv
