+incdir+dv/tb
+incdir+dv/pair
dv/tb/nbf_tb_pkg.sv
dv/tb/nbf_tb_if.sv
dv/pair/nbf_pair_if.sv
dv/pair/nbf_pair_pkg.sv
dv/pair/nbf_pair_tb.sv
