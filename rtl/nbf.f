+incdir+rtl
rtl/nbf_pkg.sv
rtl/nbf_rst_sync.sv
rtl/nbf_rst_retime.sv
rtl/nbf_sram_1p.sv
rtl/nbf_sram_2p.sv
rtl/nbf_fifo.sv
rtl/nbf_ingest.sv
rtl/nbf_sample_mem.sv
rtl/nbf_lane_reader.sv
rtl/nbf_crc32.sv
rtl/nbf_tf_reader.sv
rtl/nbf_tf_parser.sv
rtl/nbf_tf_buffers.sv
rtl/nbf_table_fetch.sv
rtl/nbf_delay_lane.sv
rtl/nbf_delay_beam.sv
rtl/nbf_delay_gen.sv
rtl/nbf_token_delay.sv
rtl/nbf_interp_engine.sv
rtl/nbf_interp.sv
rtl/nbf_sum_tree.sv
rtl/nbf_sum.sv
rtl/nbf_line_trigger.sv
rtl/nbf_line_records.sv
rtl/nbf_line_timing.sv
rtl/nbf_line_window.sv
rtl/nbf_line_fetch.sv
rtl/nbf_line_ctrl.sv
rtl/nbf_stream_out.sv
rtl/nbf_regs.sv
rtl/nbf_top.sv
