# Output FIFO and line status queue storage (nbf_fifo at 4 bits by 4 words): no word is lost,
# duplicated or reordered, and the count equals the words in flight. Unbounded proof by induction.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS nbf_fifo.sv nbf_fifo_check.sv --top nbf_fifo_check
prep -top nbf_fifo_check
async2sync

[files]
../../rtl/nbf_fifo.sv
../../rtl/nbf_assert.svh
nbf_fifo_check.sv
