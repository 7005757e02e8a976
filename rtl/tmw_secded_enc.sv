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

  typedef logic [HamW-1:0][DataW-1:0] mask_table_t;

  // Data bits of each check bit
  function automatic mask_table_t check_masks();
    mask_table_t masks = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned b = 0; b < HamW; b++) begin
        masks[b][i] = ((data_position(i) >> b) & 1) != 0;
      end
    end
    return masks;
  endfunction

  localparam mask_table_t CheckMask = check_masks();

  logic [HamW-1:0] hamming;
  logic            parity;

  // CHECK BITS
  // Each check bit is one reduction of a masked word, which simulates a
  // machine word at a time instead of a bit at a time.
  always_comb begin
    for (int unsigned b = 0; b < HamW; b++) begin
      hamming[b] = ^(data_i & CheckMask[b]);
    end
  end

  assign parity = ^{data_i, hamming};

  // Inverted checks make all-zero and all-one words uncorrectable
  assign code_o = {~parity, ~hamming, data_i};

endmodule
