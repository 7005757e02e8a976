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

  // POSITION TABLE
  // The positions are looked up once at elaboration, because a search in every
  // evaluation dominates the simulation time of the fabric.
  typedef logic [HamW-1:0] position_t;
  typedef position_t [DataW-1:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_value;
    for (int unsigned i = 0; i < DataW; i++) table_value[i] = position_t'(data_position(i));
    return table_value;
  endfunction

  localparam position_table_t Position = position_table();

  // CHECK BITS
  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned b = 0; b < HamW; b++) begin
        if (Position[i][b]) begin
          hamming[b] ^= data_i[i];
        end
      end
    end
    parity = ^{data_i, hamming};
  end

  // Inverted checks make all-zero and all-one words uncorrectable
  assign code_o = {~parity, ~hamming, data_i};

endmodule
