// CRC cut out of the fetch line-tag proof, its next value is free
module nbf_crc32
  import nbf_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [        31:0] crc_i,
    input  logic [AxiDataW-1:0] data_i,
    output logic [        31:0] crc_o
);

  (* anyseq *) logic [31:0] crc;

  assign crc_o = crc;

endmodule
