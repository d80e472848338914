// CRC-32 hash model

package kac_crc_pkg;

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // Fold one byte into a running CRC, LSB first as zlib does
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'h0, data};
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      value = value[0] ? ((value >> 1) ^ Poly) : (value >> 1);
    end
    return value;
  endfunction

  // Clear every address bit below the top len bits of a width-bit address
  function automatic logic [127:0] mask_addr(logic [127:0] addr, int len, int width);
    logic [127:0] mask;
    if (len <= 0) return '0;
    if (len > width) len = width;
    mask = {128{1'b1}} << (width - len);
    if (width < 128) mask = mask & ((128'h1 << width) - 1);
    return addr & mask;
  endfunction

  // Hash of (table, masked source, length), zlib CRC-32 of the message bytes
  function automatic logic [31:0] prefix_hash(logic [2:0] table_id, logic ipv6, logic [127:0] src,
                                              int len);
    logic [31:0] crc;
    logic [127:0] masked;
    int width;
    width = ipv6 ? 128 : 32;
    masked = mask_addr(src, len, width);
    crc = 32'hFFFF_FFFF;
    crc = crc_byte(crc, {5'b0, table_id});
    for (int byte_idx = width / 8 - 1; byte_idx >= 0; byte_idx--) begin
      crc = crc_byte(crc, masked[byte_idx*8+:8]);
    end
    crc = crc_byte(crc, len[7:0]);
    return ~crc;
  endfunction

  // CRC-32 of the ASCII string, for the standard check value
  function automatic logic [31:0] crc_string(string text);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int idx = 0; idx < text.len(); idx++) begin
      crc = crc_byte(crc, text[idx]);
    end
    return ~crc;
  endfunction

endpackage
