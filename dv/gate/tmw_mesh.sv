// Gate-level stand-in for the mesh: the synthesized netlist behind the name and ports of the RTL.
module tmw_mesh
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  parameter int unsigned MeshCols = Cfg.mesh_x,
  parameter int unsigned MeshRows = Cfg.mesh_y,
  localparam int unsigned MeshTiles = MeshCols * MeshRows
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  flit_bus_t      [MeshTiles-1:0]             local_in_i,
  output logic           [MeshTiles-1:0][NumVcs-1:0] local_in_credit_o,
  output flit_bus_t      [MeshTiles-1:0]             local_out_o,
  input  logic           [MeshTiles-1:0][NumVcs-1:0] local_out_credit_i,
  output dr_set_t        [MeshTiles-1:0]             dr_o,
  output logic           [MeshTiles-1:0]             local_dead_o,
  input  router_ctrl_t   [MeshTiles-1:0]             ctrl_i,
  output router_status_t [MeshTiles-1:0]             status_o,
  output router_events_t [MeshTiles-1:0]             events_o
);

  // Synthesis builds the mesh with its default parameters, so a bench that
  // asks for another size or configuration is stopped here.
  if (Cfg != TmwCfgDefault || MeshCols != MeshX || MeshRows != MeshY) begin : g_bad_parameters
    $error("the mesh netlist is built for the default %0dx%0d configuration", MeshX, MeshY);
  end

  tmw_mesh_netlist u_netlist (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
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
