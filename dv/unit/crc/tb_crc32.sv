// CRC-32 steps against zlib vectors.
module tb_crc32;

  localparam int unsigned MaxBytes = 96;

  logic [31:0]  wide_crc_in;
  logic [127:0] wide_data;
  logic [31:0]  wide_crc_out;
  logic [31:0]  byte_crc_in;
  logic [7:0]   byte_data;
  logic [31:0]  byte_crc_out;

  tmw_crc32 #(.Bytes(16)) u_wide (
    .crc_i (wide_crc_in),
    .data_i(wide_data),
    .crc_o (wide_crc_out)
  );

  tmw_crc32 #(.Bytes(1)) u_byte (
    .crc_i (byte_crc_in),
    .data_i(byte_data),
    .crc_o (byte_crc_out)
  );

  initial begin
    int fd;
    int length;
    logic [8*MaxBytes-1:0] message;
    logic [31:0] expected;
    logic [31:0] crc;
    automatic int vectors = 0;
    automatic int errors = 0;
    int pos;

    fd = $fopen("dv/tests/fixtures/crc32_vectors.hex", "r");
    if (fd == 0) $fatal(1, "FAIL tb_crc32: vector file missing");
    while ($fscanf(fd, "%h %h %h\n", length, message, expected) == 3) begin
      crc = 32'hFFFF_FFFF;
      pos = 0;
      while (length - pos >= 16) begin
        wide_crc_in = crc;
        wide_data = message[8*pos+:128];
        #1;
        crc = wide_crc_out;
        pos += 16;
      end
      while (pos < length) begin
        byte_crc_in = crc;
        byte_data = message[8*pos+:8];
        #1;
        crc = byte_crc_out;
        pos++;
      end
      crc = ~crc;
      if (crc !== expected) begin
        errors++;
        $error("length %0d: expected %08h, seen %08h", length, expected, crc);
      end
      vectors++;
    end
    $fclose(fd);
    if (vectors < 60) $error("FAIL tb_crc32: only %0d vectors read", vectors);
    else if (errors == 0) $display("PASS tb_crc32 (%0d vectors)", vectors);
    $finish;
  end

endmodule
