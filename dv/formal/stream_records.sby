# Line status queue and merge counter of nbf_stream_out at product size: every line of every
# record enters the output FIFO as exactly one end-of-line beat, in line order, under any TREADY.
# Records are assumed to arrive in line order, as line control sends them, and
# the merge counter to stay below 2^23 lines. Unbounded proof by induction with the helper
# invariants of nbf_stream_check.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS nbf_pkg.sv nbf_rst_retime.sv nbf_fifo.sv nbf_stream_out.sv nbf_stream_check.sv --top nbf_stream_check
prep -top nbf_stream_check
async2sync

[files]
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_fifo.sv
../../rtl/nbf_stream_out.sv
../../rtl/nbf_assert.svh
nbf_stream_check.sv
