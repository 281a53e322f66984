+incdir+rtl
rtl/nbf_flow_pkg.sv
rtl/nbf_rst_sync.sv
rtl/nbf_rst_retime.sv
rtl/nbf_fifo.sv
rtl/nbf_sram_1p.sv
rtl/nbf_flow_regs.sv
rtl/nbf_flow_remainder.sv
rtl/nbf_flow_framer.sv
rtl/nbf_flow_sincos.sv
rtl/nbf_flow_mixer.sv
rtl/nbf_flow_fir_lane.sv
rtl/nbf_flow_decimator.sv
rtl/nbf_flow_corr.sv
rtl/nbf_flow_log2.sv
rtl/nbf_flow_cordic.sv
rtl/nbf_flow_estimator.sv
rtl/nbf_flow_output.sv
rtl/nbf_flow_top.sv
