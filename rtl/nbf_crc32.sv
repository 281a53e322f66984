// CRC-32 (IEEE 802.3, reflected) advanced by one little-endian 64-bit word
module nbf_crc32
  import nbf_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [        31:0] crc_i,
    input  logic [AxiDataW-1:0] data_i,
    output logic [        31:0] crc_o
);

  `include "nbf_assert.svh"

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // Bit-serial update, bit 0 of byte 0 first
  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [AxiDataW-1:0] data);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < AxiDataW; bit_index++) begin
      value = (value[0] ^ data[bit_index]) ? ((value >> 1) ^ Poly) : (value >> 1);
    end
    return value;
  endfunction

  assign crc_o = crc_step(crc_i, data_i);

`ifndef SYNTHESIS
  // Byte-table form as an independent reference
  function automatic logic [31:0] table_entry(logic [7:0] index);
    logic [31:0] value;
    value = {24'd0, index};
    for (int step = 0; step < 8; step++) begin
      value = value[0] ? ((value >> 1) ^ Poly) : (value >> 1);
    end
    return value;
  endfunction

  function automatic logic [31:0] crc_bytewise(logic [31:0] crc, logic [AxiDataW-1:0] data);
    logic [31:0] value;
    value = crc;
    for (int byte_index = 0; byte_index < AxiDataW / 8; byte_index++) begin
      value = table_entry(value[7:0] ^ data[8*byte_index+:8]) ^ (value >> 8);
    end
    return value;
  endfunction

  // zlib.crc32 of bytes 01 02 .. 08 and of eight zero bytes
  initial begin
    assert (~crc_step(32'hFFFF_FFFF, 64'h0807_0605_0403_0201) == 32'h3FCA_88C5)
    else $error("%m: CRC-32 known answer 1 failed");
    assert (~crc_step(32'hFFFF_FFFF, 64'h0) == 32'h6522_DF69)
    else $error("%m: CRC-32 known answer 2 failed");
  end
`endif

  `NBF_ASSERT(MatchesBytewise, crc_o == crc_bytewise(crc_i, data_i))

endmodule
