# Beat and burst accounting of the table fetch reader against an abstract
# slave with free latency, bursts of four beats and four outstanding. The
# proof is unbounded by k-induction of length 2. The wrapper states the
# reader's counters in terms of the slave's bursts, which makes the
# properties inductive.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS nbf_pkg.sv nbf_tf_reader.sv nbf_fv_reader.sv --top nbf_fv_reader
prep -top nbf_fv_reader

[files]
../../rtl/nbf_pkg.sv
../../rtl/nbf_tf_reader.sv
../../rtl/nbf_assert.svh
nbf_fv_reader.sv
