# nbf_flow_estimator with its reset retiming flop, CORDIC, log2 units and line-end queue against its mutated copy.
# The stage arrays are mapped to flops, so that every stage register is matched by name.
[gold]
read_slang @GOLD@/nbf_flow_pkg.sv @GOLD@/nbf_rst_retime.sv @GOLD@/nbf_fifo.sv @GOLD@/nbf_flow_log2.sv @GOLD@/nbf_flow_cordic.sv @GOLD@/nbf_flow_estimator.sv +incdir+@GOLD@ --top nbf_flow_estimator -G NBEAM=4
prep -top nbf_flow_estimator
flatten
memory_map
opt -full

[gate]
read_slang @GATE@/nbf_flow_pkg.sv @GATE@/nbf_rst_retime.sv @GATE@/nbf_fifo.sv @GATE@/nbf_flow_log2.sv @GATE@/nbf_flow_cordic.sv @GATE@/nbf_flow_estimator.sv +incdir+@GATE@ --top nbf_flow_estimator -G NBEAM=4
prep -top nbf_flow_estimator
flatten
memory_map
opt -full

# Ports of the submodules are copies of nets one level up. Nets that yosys
# names itself are left unmatched, because a mutation renumbers them.
[match *]
gold-nomatch \$*
gate-nomatch \$*
gold-nomatch *.u_cordic.*_i*
gate-nomatch *.u_cordic.*_i*
gold-nomatch *.u_cordic.*_o*
gate-nomatch *.u_cordic.*_o*
gold-nomatch *.u_log_*.*_i*
gate-nomatch *.u_log_*.*_i*
gold-nomatch *.u_log_*.*_o*
gate-nomatch *.u_log_*.*_o*

[strategy sat]
use sat
depth 10
