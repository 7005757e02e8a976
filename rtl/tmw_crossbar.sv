// Five-by-five crossbar steered by the registered switch allocation.
module tmw_crossbar
  import tmw_pkg::*;
#(
  // The crossbar has no configuration, the parameter keeps the router's list uniform
  /* verilator lint_off UNUSEDPARAM */
  parameter tmw_cfg_t Cfg = TmwCfgDefault
  /* verilator lint_on UNUSEDPARAM */
) (
  input  flit_bus_t [NumPorts-1:0] in_i,
  input  logic      [NumPorts-1:0] sel_valid_i,
  input  port_e     [NumPorts-1:0] sel_i,
  output flit_bus_t [NumPorts-1:0] out_o
);

  // An output without a selection carries an all-zero bus, so its valid is low
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      out_o[o] = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (sel_valid_i[o] && sel_i[o] == port_e'(p)) out_o[o] = in_i[p];
      end
    end
  end

endmodule
