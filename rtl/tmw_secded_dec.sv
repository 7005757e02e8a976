// Extended Hamming decoder: corrects one bit, flags two.
module tmw_secded_dec
  import tmw_secded_pkg::*;
#(
  parameter int unsigned DataW = 8,
  localparam int unsigned HamW = hamming_bits(DataW),
  localparam int unsigned CodeW = DataW + HamW + 1
) (
  input  logic [CodeW-1:0] code_i,
  output logic [DataW-1:0] data_o,
  output logic             corrected_o,
  output logic             uncorrectable_o
);

  localparam int unsigned LastPos = DataW + HamW;
  localparam int unsigned PosW = 1 << HamW;

  logic [DataW-1:0] data;
  logic [HamW-1:0]  hamming;
  logic             parity;
  logic [HamW-1:0]  syndrome;
  logic             parity_error;
  logic [PosW-1:0]  position_hit;
  logic [DataW-1:0] flip;

  assign data = code_i[DataW-1:0];
  assign hamming = ~code_i[DataW+:HamW];
  assign parity = ~code_i[CodeW-1];

  // SYNDROME
  for (genvar b = 0; b < HamW; b++) begin : g_syndrome
    localparam logic [DataW-1:0] Mask = DataW'(check_mask(DataW, b));

    assign syndrome[b] = hamming[b] ^ (^(data & Mask));
  end

  assign parity_error = ^{data, hamming, parity};

  // CORRECTION
  assign position_hit = parity_error ? PosW'(1) << syndrome : '0;

  // Data bits fill the positions between two powers of two in order, so
  // the positions 2^b+1 to 2^(b+1)-1 map to one run of data bits.
  for (genvar b = 1; b < HamW; b++) begin : g_run
    localparam int unsigned First = (1 << b) - b - 1;
    localparam int unsigned Count = (1 << b) - 1;
    localparam int unsigned Length = (First + Count <= DataW) ? Count : DataW - First;

    assign flip[First+:Length] = position_hit[(1<<b)+1+:Length];
  end

  assign data_o = data ^ flip;

  // Check bit positions and those past the last data bit flip nothing
  logic unused_positions;
  assign unused_positions = ^position_hit;

  // An odd count with a syndrome past the last position is at least three errors
  assign corrected_o = parity_error && (int'(syndrome) <= LastPos);
  assign uncorrectable_o = (!parity_error && syndrome != '0) || (parity_error && int'(syndrome) > LastPos);

endmodule
