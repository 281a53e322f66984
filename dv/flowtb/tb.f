+incdir+dv/flowtb
dv/flowtb/nbf_flowtb_pkg.sv
dv/flowtb/nbf_flowtb_if.sv
dv/flowtb/nbf_flowtb.sv
