# nbf_sum at the reduced size against its mutated copy
[gold]
read_slang @GOLD@/nbf_pkg.sv @GOLD@/nbf_rst_retime.sv @GOLD@/nbf_sum_tree.sv @GOLD@/nbf_token_delay.sv @GOLD@/nbf_sum.sv +incdir+@GOLD@ --top nbf_sum -G NCH=16 -G NBEAM=2
prep -top nbf_sum
flatten

[gate]
read_slang @GATE@/nbf_pkg.sv @GATE@/nbf_rst_retime.sv @GATE@/nbf_sum_tree.sv @GATE@/nbf_token_delay.sv @GATE@/nbf_sum.sv +incdir+@GATE@ --top nbf_sum -G NCH=16 -G NBEAM=2
prep -top nbf_sum
flatten

# The tree inputs are plain copies of the ports and only add partitions. The
# active-count tree carries different values in the two designs, so its nets
# are left inside the partition of the count it feeds.
[match *]
gold-nomatch *.data_i*
gate-nomatch *.data_i*
gold-nomatch *.gen_level.0.*
gate-nomatch *.gen_level.0.*
gate-nomatch *active_bits*
gate-nomatch *u_active_tree*
gate-nomatch *active_count*

[strategy sat]
use sat
depth 10
