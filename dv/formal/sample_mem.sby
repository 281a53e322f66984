# Sample memory at 1 channel and 4 beams under legal line timing, with the
# harness in nbf_sample_mem_formal.sv. Unbounded proof by k-induction. The
# depth of 20 cycles is what the helper invariants need: an idle lane fills
# its lookahead within 8 periods (16 cycles) of its last output, and a read
# returns 2 cycles after its slot.
[options]
mode prove
depth 20
multiclock off

[engines]
smtbmc yices

[script]
read_slang -I . nbf_pkg.sv nbf_sram_2p.sv nbf_lane_reader.sv nbf_sample_mem.sv nbf_sample_mem_formal.sv --top nbf_sample_mem_formal
prep -top nbf_sample_mem_formal
flatten
opt_clean

[files]
../../rtl/nbf_assert.svh
../../rtl/nbf_pkg.sv
../../rtl/nbf_sram_2p.sv
../../rtl/nbf_lane_reader.sv
../../rtl/nbf_sample_mem.sv
nbf_sample_mem_formal.sv
