+incdir+dv/txtb
dv/txtb/nbf_txtb_pkg.sv
dv/txtb/nbf_txtb_if.sv
dv/txtb/nbf_txtb.sv
