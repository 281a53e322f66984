+incdir+rtl
rtl/nbf_pkg.sv
rtl/nbf_rst_retime.sv
rtl/nbf_delay_lane.sv
rtl/nbf_delay_beam.sv
rtl/nbf_delay_gen.sv
dv/unit/delay_gen/tb_delay_gen_if.sv
dv/unit/delay_gen/tb_delay_gen_pkg.sv
dv/unit/delay_gen/tb_delay_gen.sv
