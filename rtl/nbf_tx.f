+incdir+rtl
rtl/nbf_pkg.sv
rtl/nbf_tx_pkg.sv
rtl/nbf_rst_sync.sv
rtl/nbf_rst_retime.sv
rtl/nbf_sync.sv
rtl/nbf_fifo.sv
rtl/nbf_crc32.sv
rtl/nbf_tx_regs.sv
rtl/nbf_tx_check.sv
rtl/nbf_tx_fetch.sv
rtl/nbf_tx_seq.sv
rtl/nbf_tx_channel.sv
rtl/nbf_tx_array.sv
rtl/nbf_tx_top.sv
