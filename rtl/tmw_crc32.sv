// One step of the reflected CRC-32 of zlib over a whole number of bytes.
module tmw_crc32 #(
  parameter int unsigned Bytes = 16
) (
  input  logic [       31:0] crc_i,
  input  logic [8*Bytes-1:0] data_i,  // byte 0 in bits 7:0 goes first
  output logic [       31:0] crc_o
);

  localparam int unsigned InW = 32 + 8 * Bytes;

  typedef logic [31:0][InW-1:0] matrix_t;

  // The step is linear in the register and the data, so each output bit is
  // the parity of a fixed set of input bits. The sets are worked out at
  // elaboration from the bit-serial step applied to every unit input. The
  // trees then balance, where the serial form left a chain through all
  // the data bits.
  function automatic logic [31:0] serial_step(logic [InW-1:0] in);
    logic [31:0] crc;
    crc = in[31:0];
    for (int unsigned i = 0; i < 8 * Bytes; i++) begin
      crc = (crc >> 1) ^ (32'hEDB8_8320 & {32{crc[0] ^ in[32+i]}});
    end
    return crc;
  endfunction

  function automatic matrix_t step_matrix();
    matrix_t m;
    logic [31:0] column;
    for (int unsigned j = 0; j < InW; j++) begin
      column = serial_step(InW'(1) << j);
      for (int unsigned k = 0; k < 32; k++) m[k][j] = column[k];
    end
    return m;
  endfunction

  localparam matrix_t Matrix = step_matrix();

  logic [InW-1:0] in;

  assign in = {data_i, crc_i};

  always_comb begin
    for (int unsigned k = 0; k < 32; k++) crc_o[k] = ^(Matrix[k] & in);
  end

endmodule
