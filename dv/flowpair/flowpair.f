+incdir+dv/tb
+incdir+dv/flowtb
+incdir+dv/flowpair
dv/tb/nbf_tb_pkg.sv
dv/tb/nbf_tb_if.sv
dv/flowtb/nbf_flowtb_pkg.sv
dv/flowtb/nbf_flowtb_if.sv
dv/flowpair/nbf_flowpair_pkg.sv
dv/flowpair/nbf_flowpair_tb.sv
