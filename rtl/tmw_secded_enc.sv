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
  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned b = 0; b < HamW; b++) begin
        if (((data_position(i) >> b) & 1) != 0) begin
          hamming[b] ^= data_i[i];
        end
      end
    end
    parity = ^{data_i, hamming};
  end

  // Inverted checks make all-zero and all-one words uncorrectable
  assign code_o = {~parity, ~hamming, data_i};

endmodule
