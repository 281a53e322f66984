// Segment buffers cut out of the fetch proofs, their busy flag is free
module nbf_tf_buffers
  import nbf_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NBEAM = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       activate_i,
    input  logic [                1:0] beams_log2_i,
    input  logic                       half_i,
    input  logic [                5:0] first_i,
    input  logic [                6:0] width_i,
    output logic                       busy_o,
    input  logic                       code_valid_i,
    input  logic [                1:0] code_beam_i,
    input  logic [        SegIdxW-1:0] code_seg_i,
    input  logic [     2*AxiDataW-1:0] code_relative_i,
    input  logic                       bnd_valid_i,
    input  logic [                1:0] bnd_beam_i,
    input  logic [        SegIdxW-3:0] bnd_word_i,
    input  logic [         4*BndW-1:0] bnd_fields_i,
    input  logic [          NBEAM-1:0] seg_rd_i,
    input  logic [  NBEAM*SegIdxW-1:0] seg_idx_i,
    output logic [          NBEAM-1:0] seg_valid_o,
    output logic [     NBEAM*BndW-1:0] seg_bnd_o,
    output logic [NBEAM*CodeW*NCH-1:0] seg_codes_o
);

  (* anyseq *) logic busy;

  assign busy_o = busy;
  assign seg_valid_o = '0;
  assign seg_bnd_o = '0;
  assign seg_codes_o = '0;

endmodule
