# Line tags of the table fetch: results, the good mark and lane parameter
# writes belong to the fetch that produced them. The slave has free latency and
# responses, bursts of two beats and two outstanding. The CRC and the segment
# buffers are cut out with free outputs.
#
# Bounded proof of depth 16. The shortest good table has three words and is
# answered about 11 cycles after reset at the earliest. The cover statement in the
# wrapper (a good result for a fetch started while the cancelled one before it
# had both bursts in flight) is reached at step 13 in cover mode, so 16 cycles
# hold a cancel with every burst in flight, the drain of its beats and a whole
# good table after it. With four outstanding the same case needs about 20
# cycles, and each cycle past 14 took about three times longer than the one
# before, so the count of four is left to fetch_reader, which proves the beat
# accounting without a bound.
[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS nbf_pkg.sv nbf_rst_retime.sv nbf_fv_crc32.sv nbf_tf_reader.sv nbf_tf_parser.sv nbf_fv_buffers.sv nbf_table_fetch.sv nbf_fv_fetch.sv --top nbf_fv_fetch
prep -top nbf_fv_fetch

[files]
../../rtl/nbf_pkg.sv
../../rtl/nbf_rst_retime.sv
../../rtl/nbf_assert.svh
nbf_fv_crc32.sv
../../rtl/nbf_tf_reader.sv
../../rtl/nbf_tf_parser.sv
nbf_fv_buffers.sv
../../rtl/nbf_table_fetch.sv
nbf_fv_fetch.sv
