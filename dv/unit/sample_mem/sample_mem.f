+incdir+rtl
rtl/nbf_pkg.sv
rtl/nbf_rst_retime.sv
rtl/nbf_sram_2p.sv
rtl/nbf_lane_reader.sv
rtl/nbf_sample_mem.sv
dv/unit/sample_mem/sample_mem_tb_pkg.sv
dv/unit/sample_mem/tb_sample_mem.sv
