// CRC-32 as zlib computes it, one byte per table lookup
class nbf_tx_crc;
  static bit [31:0] table_[256];
  static bit ready;

  static function void build();
    for (int b = 0; b < 256; b++) begin
      bit [31:0] c = 32'(b);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
      table_[b] = c;
    end
    ready = 1'b1;
  endfunction

  // Words 0 to count - 1 in address order, each little endian
  static function bit [31:0] words(const ref bit [63:0] w[22], input int count);
    bit [31:0] c = 32'hFFFF_FFFF;
    if (!ready) build();
    for (int j = 0; j < count; j++) begin
      for (int b = 0; b < 8; b++) begin
        bit [7:0] byte_ = w[j][8*b+:8];
        c = table_[(c[7:0] ^ byte_)] ^ (c >> 8);
      end
    end
    return ~c;
  endfunction

  // "123456789" must give 0xCBF43926
  static function bit self_check();
    bit [31:0] c = 32'hFFFF_FFFF;
    string s = "123456789";
    if (!ready) build();
    for (int j = 0; j < s.len(); j++) c = table_[(c[7:0] ^ s[j])] ^ (c >> 8);
    return ~c == 32'hCBF4_3926;
  endfunction
endclass
