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

  logic [DataW-1:0] data;
  logic [HamW-1:0]  hamming;
  logic             parity;
  logic [HamW-1:0]  syndrome;
  logic             parity_error;

  assign data = code_i[DataW-1:0];
  assign hamming = ~code_i[DataW+:HamW];
  assign parity = ~code_i[CodeW-1];

  // SYNDROME
  always_comb begin
    syndrome = hamming;
    for (int unsigned i = 0; i < DataW; i++) begin
      for (int unsigned b = 0; b < HamW; b++) begin
        if (Position[i][b]) begin
          syndrome[b] ^= data[i];
        end
      end
    end
    parity_error = ^{data, hamming, parity};
  end

  // CORRECTION
  always_comb begin
    data_o = data;
    for (int unsigned i = 0; i < DataW; i++) begin
      if (parity_error && syndrome == Position[i]) begin
        data_o[i] = ~data[i];
      end
    end
  end

  // An odd count with a syndrome past the last position is at least three errors
  assign corrected_o = parity_error && (int'(syndrome) <= LastPos);
  assign uncorrectable_o = (!parity_error && syndrome != '0) || (parity_error && int'(syndrome) > LastPos);

endmodule
