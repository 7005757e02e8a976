// Extended Hamming encoder with inverted check bits.
module tmw_secded_enc
  import tmw_secded_pkg::*;
#(
  parameter int unsigned DataW = 8,
  localparam int unsigned HamW = hamming_bits(DataW),
  localparam int unsigned CodeW = DataW + HamW + 1
) (
  input  logic [DataW-1:0] data_i,
  output logic [CodeW-1:0] code_o
);

  logic [HamW-1:0] hamming;
  logic            parity;

  // CHECK BITS
  // Each check bit is one reduction of a masked word, which simulates a
  // machine word at a time instead of a bit at a time.
  for (genvar b = 0; b < HamW; b++) begin : g_check
    localparam logic [DataW-1:0] Mask = DataW'(check_mask(DataW, b));

    assign hamming[b] = ^(data_i & Mask);
  end

  assign parity = ^{data_i, hamming};

  // Inverted checks make all-zero and all-one words uncorrectable
  assign code_o = {~parity, ~hamming, data_i};

endmodule
