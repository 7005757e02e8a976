// Gate-level stand-in for the router: the synthesized netlist behind the name and ports of the RTL.
module tmw_router
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  parameter tile_t Tile = 0
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  link_fwd_t      [NumDirs-1:0] fwd_i,
  output link_fwd_t      [NumDirs-1:0] fwd_o,
  input  link_bwd_t      [NumDirs-1:0] bwd_i,
  output link_bwd_t      [NumDirs-1:0] bwd_o,
  input  link_mirror_t   [NumDirs-1:0] mirror_i,
  output link_mirror_t   [NumDirs-1:0] mirror_o,
  input  flit_bus_t                    local_in_i,
  output logic           [ NumVcs-1:0] local_in_credit_o,
  output flit_bus_t                    local_out_o,
  input  logic           [ NumVcs-1:0] local_out_credit_i,
  output dr_set_t                      dr_o,
  output logic                         local_dead_o,
  input  router_ctrl_t                 ctrl_i,
  output router_status_t               status_o,
  output router_events_t               events_o
);

  // Synthesis builds the router with its default parameters, so a bench
  // that asks for another tile or configuration is stopped here.
  if (Cfg != TmwCfgDefault || Tile != tile_t'(0)) begin : g_bad_parameters
    $error("the router netlist is built for tile 0 and the default configuration");
  end

  tmw_router_netlist u_netlist (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .fwd_i             (fwd_i),
    .fwd_o             (fwd_o),
    .bwd_i             (bwd_i),
    .bwd_o             (bwd_o),
    .mirror_i          (mirror_i),
    .mirror_o          (mirror_o),
    .local_in_i        (local_in_i),
    .local_in_credit_o (local_in_credit_o),
    .local_out_o       (local_out_o),
    .local_out_credit_i(local_out_credit_i),
    .dr_o              (dr_o),
    .local_dead_o      (local_dead_o),
    .ctrl_i            (ctrl_i),
    .status_o          (status_o),
    .events_o          (events_o)
  );

endmodule
