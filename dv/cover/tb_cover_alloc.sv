// Cover point of the config bypass, bound into every tmw_sw_alloc.
module tb_cover_alloc
  import tmw_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input vc_front_t [NumPorts-1:0][NumVcs-1:0] front_i,
  input logic      [NumPorts-1:0][NumVcs-1:0] vc_ready_i,
  input logic      [NumPorts-1:0][NumVcs-1:0] credit_ok,
  input logic      [NumPorts-1:0][NumVcs-1:0] bypass_block
);

  logic data_held;

  always_comb begin
    data_held = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        data_held |= front_i[p][v].valid && vc_ready_i[p][v] && credit_ok[p][v]
            && bypass_block[p][v];
      end
    end
  end

  // A config flit takes its output ahead of a data flit that could have gone
  cp_config_bypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_held);

endmodule
