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
  output logic           [NumDirs-1:0] vcs_empty_o,
  input  logic           [NumDirs-1:0] neighbor_vcs_empty_i,
  input  router_ctrl_t                 ctrl_i,
  output router_status_t               status_o,
  output router_events_t               events_o
);

  // Synthesis builds one netlist a tile with the default configuration,
  // named after its tile, so a bench that asks for another configuration is
  // stopped here.
  if (Cfg != TmwCfgDefault || int'(Tile) >= NumTiles) begin : g_bad_parameters
    $error("the router netlists are built for the default configuration");
  end

`define TMW_GATE_ROUTER(netlist) \
  netlist u_netlist ( \
    .clk_i             (clk_i), \
    .rst_ni            (rst_ni), \
    .fwd_i             (fwd_i), \
    .fwd_o             (fwd_o), \
    .bwd_i             (bwd_i), \
    .bwd_o             (bwd_o), \
    .mirror_i          (mirror_i), \
    .mirror_o          (mirror_o), \
    .local_in_i        (local_in_i), \
    .local_in_credit_o (local_in_credit_o), \
    .local_out_o       (local_out_o), \
    .local_out_credit_i(local_out_credit_i), \
    .dr_o              (dr_o), \
    .local_dead_o      (local_dead_o), \
    .vcs_empty_o       (vcs_empty_o), \
    .neighbor_vcs_empty_i(neighbor_vcs_empty_i), \
    .ctrl_i            (ctrl_i), \
    .status_o          (status_o), \
    .events_o          (events_o) \
  );

  // NETLIST OF THE TILE
  case (int'(Tile))
    0:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile0_netlist) end
    1:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile1_netlist) end
    2:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile2_netlist) end
    3:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile3_netlist) end
    4:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile4_netlist) end
    5:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile5_netlist) end
    6:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile6_netlist) end
    7:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile7_netlist) end
    8:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile8_netlist) end
    9:  begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile9_netlist) end
    10: begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile10_netlist) end
    11: begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile11_netlist) end
    12: begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile12_netlist) end
    13: begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile13_netlist) end
    14: begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile14_netlist) end
    15: begin : g_tile `TMW_GATE_ROUTER(tmw_router_tile15_netlist) end
    default: ;
  endcase

`undef TMW_GATE_ROUTER

endmodule
