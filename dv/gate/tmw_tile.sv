// Gate-level stand-in for the tile: the netlist of one tile behind the name and ports of the RTL.
module tmw_tile
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  parameter tile_t Tile = 0,
  parameter int unsigned ConfirmCap = (1 << (SeqW - 1)) - 1,
  parameter type ini64_req_t = tmw_axi_pkg::ini64_req_t,
  parameter type ini64_rsp_t = tmw_axi_pkg::ini64_rsp_t,
  parameter type ini128_req_t = tmw_axi_pkg::ini128_req_t,
  parameter type ini128_rsp_t = tmw_axi_pkg::ini128_rsp_t,
  parameter type ini256_req_t = tmw_axi_pkg::ini256_req_t,
  parameter type ini256_rsp_t = tmw_axi_pkg::ini256_rsp_t,
  parameter type tgt64_req_t = tmw_axi_pkg::tgt64_req_t,
  parameter type tgt64_rsp_t = tmw_axi_pkg::tgt64_rsp_t,
  parameter type tgt128_req_t = tmw_axi_pkg::tgt128_req_t,
  parameter type tgt128_rsp_t = tmw_axi_pkg::tgt128_rsp_t,
  parameter type tgt256_req_t = tmw_axi_pkg::tgt256_req_t,
  parameter type tgt256_rsp_t = tmw_axi_pkg::tgt256_rsp_t
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [InstW-1:0]  instance_id_i,
  input  logic              ep_clk_i,
  input  logic              ep_rst_ni,
  input  ini64_req_t        ini64_req_i,
  output ini64_rsp_t        ini64_rsp_o,
  input  ini128_req_t       ini128_req_i,
  output ini128_rsp_t       ini128_rsp_o,
  input  ini256_req_t       ini256_req_i,
  output ini256_rsp_t       ini256_rsp_o,
  output tgt64_req_t        tgt64_req_o,
  input  tgt64_rsp_t        tgt64_rsp_i,
  output tgt128_req_t       tgt128_req_o,
  input  tgt128_rsp_t       tgt128_rsp_i,
  output tgt256_req_t       tgt256_req_o,
  input  tgt256_rsp_t       tgt256_rsp_i,
  output flit_bus_t         local_in_o,
  input  logic [NumVcs-1:0] local_in_credit_i,
  input  flit_bus_t         local_out_i,
  output logic [NumVcs-1:0] local_out_credit_o,
  input  dr_set_t           dr_i,
  input  logic              local_dead_i,
  input  ni_ctrl_t          ini_ctrl_i,
  input  ni_ctrl_t          tgt_ctrl_i,
  input  logic              restore_i,
  output ni_events_t        ini_events_o,
  output ni_events_t        tgt_events_o
);

  // Tile whose netlist stands in; every other tile keeps the RTL, renamed
  // tmw_tile_rtl by make gate-netlists.
  localparam int GateTile = 0;

  // The netlist is built with the default configuration and port types, so
  // a bench that asks for others is stopped here.
  if (Cfg != TmwCfgDefault) begin : g_bad_config
    $error("the tile netlist is built for the default configuration");
  end
  if (int'(Tile) == GateTile && ConfirmCap != (1 << (SeqW - 1)) - 1) begin : g_bad_cap
    $error("the tile netlist is built for the default confirmation cap");
  end
  if ($bits(ini64_req_t) != $bits(tmw_axi_pkg::ini64_req_t)
      || $bits(ini128_req_t) != $bits(tmw_axi_pkg::ini128_req_t)
      || $bits(ini256_req_t) != $bits(tmw_axi_pkg::ini256_req_t)
      || $bits(tgt64_rsp_t) != $bits(tmw_axi_pkg::tgt64_rsp_t)
      || $bits(tgt128_rsp_t) != $bits(tmw_axi_pkg::tgt128_rsp_t)
      || $bits(tgt256_rsp_t) != $bits(tmw_axi_pkg::tgt256_rsp_t)) begin : g_bad_types
    $error("the tile netlist is built for the default AXI port types");
  end

  if (int'(Tile) == GateTile) begin : g_netlist
    tmw_tile_tile0_netlist u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instance_id_i     (instance_id_i),
      .ep_clk_i          (ep_clk_i),
      .ep_rst_ni         (ep_rst_ni),
      .ini64_req_i       (ini64_req_i),
      .ini64_rsp_o       (ini64_rsp_o),
      .ini128_req_i      (ini128_req_i),
      .ini128_rsp_o      (ini128_rsp_o),
      .ini256_req_i      (ini256_req_i),
      .ini256_rsp_o      (ini256_rsp_o),
      .tgt64_req_o       (tgt64_req_o),
      .tgt64_rsp_i       (tgt64_rsp_i),
      .tgt128_req_o      (tgt128_req_o),
      .tgt128_rsp_i      (tgt128_rsp_i),
      .tgt256_req_o      (tgt256_req_o),
      .tgt256_rsp_i      (tgt256_rsp_i),
      .local_in_o        (local_in_o),
      .local_in_credit_i (local_in_credit_i),
      .local_out_i       (local_out_i),
      .local_out_credit_o(local_out_credit_o),
      .dr_i              (dr_i),
      .local_dead_i      (local_dead_i),
      .ini_ctrl_i        (ini_ctrl_i),
      .tgt_ctrl_i        (tgt_ctrl_i),
      .restore_i         (restore_i),
      .ini_events_o      (ini_events_o),
      .tgt_events_o      (tgt_events_o)
    );
  end else begin : g_rtl
    tmw_tile_rtl #(
      .Cfg         (Cfg),
      .Tile        (Tile),
      .ConfirmCap  (ConfirmCap),
      .ini64_req_t (ini64_req_t),
      .ini64_rsp_t (ini64_rsp_t),
      .ini128_req_t(ini128_req_t),
      .ini128_rsp_t(ini128_rsp_t),
      .ini256_req_t(ini256_req_t),
      .ini256_rsp_t(ini256_rsp_t),
      .tgt64_req_t (tgt64_req_t),
      .tgt64_rsp_t (tgt64_rsp_t),
      .tgt128_req_t(tgt128_req_t),
      .tgt128_rsp_t(tgt128_rsp_t),
      .tgt256_req_t(tgt256_req_t),
      .tgt256_rsp_t(tgt256_rsp_t)
    ) u_rtl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .instance_id_i     (instance_id_i),
      .ep_clk_i          (ep_clk_i),
      .ep_rst_ni         (ep_rst_ni),
      .ini64_req_i       (ini64_req_i),
      .ini64_rsp_o       (ini64_rsp_o),
      .ini128_req_i      (ini128_req_i),
      .ini128_rsp_o      (ini128_rsp_o),
      .ini256_req_i      (ini256_req_i),
      .ini256_rsp_o      (ini256_rsp_o),
      .tgt64_req_o       (tgt64_req_o),
      .tgt64_rsp_i       (tgt64_rsp_i),
      .tgt128_req_o      (tgt128_req_o),
      .tgt128_rsp_i      (tgt128_rsp_i),
      .tgt256_req_o      (tgt256_req_o),
      .tgt256_rsp_i      (tgt256_rsp_i),
      .local_in_o        (local_in_o),
      .local_in_credit_i (local_in_credit_i),
      .local_out_i       (local_out_i),
      .local_out_credit_o(local_out_credit_o),
      .dr_i              (dr_i),
      .local_dead_i      (local_dead_i),
      .ini_ctrl_i        (ini_ctrl_i),
      .tgt_ctrl_i        (tgt_ctrl_i),
      .restore_i         (restore_i),
      .ini_events_o      (ini_events_o),
      .tgt_events_o      (tgt_events_o)
    );
  end

endmodule
