+incdir+dv/tb
dv/tb/nbf_tb_pkg.sv
dv/tb/nbf_tb_if.sv
dv/tb/nbf_cover.sv
dv/tb/nbf_tb.sv
