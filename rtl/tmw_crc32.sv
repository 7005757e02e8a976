// One step of the reflected CRC-32 of zlib over a whole number of bytes.
module tmw_crc32 #(
  parameter int unsigned Bytes = 16
) (
  input  logic [31:0]        crc_i,
  input  logic [8*Bytes-1:0] data_i,  // byte 0 in bits 7:0 goes first
  output logic [31:0]        crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  always_comb begin
    crc_o = crc_i;
    for (int unsigned i = 0; i < 8 * Bytes; i++) begin
      crc_o = (crc_o >> 1) ^ (Poly & {32{crc_o[0] ^ data_i[i]}});
    end
  end

endmodule
