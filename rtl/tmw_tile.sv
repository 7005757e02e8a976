// One tile: both network interfaces, their clock and width conversion, and the local port arbiter.
module tmw_tile
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  parameter tile_t Tile = 0,
  parameter int unsigned ConfirmCap = (1 << (SeqW - 1)) - 1,  // lowered in test builds only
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
  // FABRIC CLOCK, reset already synchronized
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic [InstW-1:0]        instance_id_i,
  // ENDPOINT CLOCK, reset as it comes from the pin
  input  logic                    ep_clk_i,
  input  logic                    ep_rst_ni,
  // INITIATOR PORT, only the one of the tile's width is used
  /* verilator lint_off UNUSEDSIGNAL */
  input  ini64_req_t              ini64_req_i,
  output ini64_rsp_t              ini64_rsp_o,
  input  ini128_req_t             ini128_req_i,
  output ini128_rsp_t             ini128_rsp_o,
  input  ini256_req_t             ini256_req_i,
  output ini256_rsp_t             ini256_rsp_o,
  // TARGET PORT, only the one of the tile's width is used
  output tgt64_req_t              tgt64_req_o,
  input  tgt64_rsp_t              tgt64_rsp_i,
  output tgt128_req_t             tgt128_req_o,
  input  tgt128_rsp_t             tgt128_rsp_i,
  output tgt256_req_t             tgt256_req_o,
  input  tgt256_rsp_t             tgt256_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // ROUTER LOCAL PORT
  output flit_bus_t               local_in_o,
  input  logic [NumVcs-1:0]       local_in_credit_i,
  input  flit_bus_t               local_out_i,
  output logic [NumVcs-1:0]       local_out_credit_o,
  input  dr_set_t                 dr_i,
  input  logic                    local_dead_i,
  // CONTROL AND EVENTS
  input  ni_ctrl_t                ini_ctrl_i,
  input  ni_ctrl_t                tgt_ctrl_i,
  input  logic                    restore_i,
  output ni_events_t              ini_events_o,
  output ni_events_t              tgt_events_o
);

  localparam width_e IniWidth = Cfg.ini_width[Tile];
  localparam width_e TgtWidth = Cfg.tgt_width[Tile];

  logic ep_rst_n;

  tmw_rst_sync u_ep_rst_sync (
    .clk_i (ep_clk_i),
    .rst_ni(ep_rst_ni),
    .rst_no(ep_rst_n)
  );

  // INITIATOR WIDTH CONVERSION
  tmw_axi_pkg::ini128_req_t ini_ep_req;
  tmw_axi_pkg::ini128_rsp_t ini_ep_rsp;
  logic                     ini_aw_cont;  // pieces of a burst that the downsizer splits
  logic                     ini_ar_cont;
  logic                     ini_ep_open;  // the crossing takes new requests

  if (IniWidth == Width64) begin : g_ini_up
    tmw_axi_upsize #(
      .NarrowW     (64),
      .WideW       (128),
      .IdW         (IdW),
      .NumIdLanes  (1 << IdW),
      .narrow_req_t(ini64_req_t),
      .narrow_rsp_t(ini64_rsp_t),
      .wide_req_t  (tmw_axi_pkg::ini128_req_t),
      .wide_rsp_t  (tmw_axi_pkg::ini128_rsp_t)
    ) u_upsize (
      .clk_i       (ep_clk_i),
      .rst_ni      (ep_rst_n),
      .narrow_req_i(ini64_req_i),
      .narrow_rsp_o(ini64_rsp_o),
      .wide_req_o  (ini_ep_req),
      .wide_rsp_i  (ini_ep_rsp)
    );
    assign ini128_rsp_o = '0;
    assign ini256_rsp_o = '0;
    assign ini_aw_cont  = 1'b0;
    assign ini_ar_cont  = 1'b0;
  end else if (IniWidth == Width256) begin : g_ini_down
    tmw_axi_downsize #(
      .WideW       (256),
      .NarrowW     (128),
      .IdW         (IdW),
      .AwRegister  (1'b1),
      .wide_req_t  (ini256_req_t),
      .wide_rsp_t  (ini256_rsp_t),
      .narrow_req_t(tmw_axi_pkg::ini128_req_t),
      .narrow_rsp_t(tmw_axi_pkg::ini128_rsp_t)
    ) u_downsize (
      .clk_i        (ep_clk_i),
      .rst_ni       (ep_rst_n),
      .wide_req_i   (ini256_req_i),
      .wide_rsp_o   (ini256_rsp_o),
      .narrow_req_o (ini_ep_req),
      .narrow_rsp_i (ini_ep_rsp),
      .aw_cont_o    (ini_aw_cont),
      .ar_cont_o    (ini_ar_cont),
      .narrow_open_i(ini_ep_open)
    );
    assign ini64_rsp_o  = '0;
    assign ini128_rsp_o = '0;
  end else begin : g_ini_direct
    assign ini_ep_req   = ini128_req_i;
    assign ini128_rsp_o = ini_ep_rsp;
    assign ini64_rsp_o  = '0;
    assign ini256_rsp_o = '0;
    assign ini_aw_cont  = 1'b0;
    assign ini_ar_cont  = 1'b0;
  end

  // INITIATOR CROSSING AND INTERFACE
  tmw_axi_pkg::ini128_req_t ini_fab_req;
  tmw_axi_pkg::ini128_rsp_t ini_fab_rsp;
  logic                     ep_reset;
  logic                     ini_ep_down;
  logic                     ini_b_stray;  // the initiator flavour flags no response
  logic                     ini_r_stray;
  logic                     ini_fabric_reset;
  logic                     ini_fabric_open;
  flit_bus_t                ini_inj;
  logic                     ini_inj_ready;
  logic [1:0]               ini_ej_credit;

  tmw_axi_cdc #(
    .Target(1'b0),
    .IdW   (IdW),
    .req_t (tmw_axi_pkg::ini128_req_t),
    .rsp_t (tmw_axi_pkg::ini128_rsp_t)
  ) u_ini_cdc (
    .slv_clk_i      (ep_clk_i),
    .slv_rst_ni     (ep_rst_n),
    .slv_req_i      (ini_ep_req),
    .slv_rsp_o      (ini_ep_rsp),
    .slv_aw_cont_i  (ini_aw_cont),
    .slv_ar_cont_i  (ini_ar_cont),
    .slv_down_o     (ini_ep_down),
    .slv_far_reset_o(ini_fabric_reset),
    .slv_open_o     (ini_ep_open),
    .slv_b_stray_o  (ini_b_stray),
    .slv_r_stray_o  (ini_r_stray),
    .mst_clk_i      (clk_i),
    .mst_rst_ni     (rst_ni),
    .mst_req_o      (ini_fab_req),
    .mst_rsp_i      (ini_fab_rsp),
    .mst_down_o     (ep_reset),
    .mst_open_o     (ini_fabric_open)
  );

  tmw_ini_ni #(
    .Cfg       (Cfg),
    .Tile      (Tile),
    .ConfirmCap(ConfirmCap)
  ) u_ini_ni (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .instance_id_i(instance_id_i),
    .axi_req_i    (ini_fab_req),
    .axi_rsp_o    (ini_fab_rsp),
    .ep_reset_i   (ep_reset),
    .inj_o        (ini_inj),
    .inj_ready_i  (ini_inj_ready),
    .inj_credit_i (local_in_credit_i[VcReq1:VcReq0]),
    .ej_i         (local_out_i),
    .ej_credit_o  (ini_ej_credit),
    .dr_i         (dr_i),
    .local_dead_i (local_dead_i),
    .restore_i    (restore_i),
    .ctrl_i       (ini_ctrl_i),
    .events_o     (ini_events_o)
  );

  // TARGET INTERFACE AND CROSSING
  tmw_axi_pkg::tgt128_req_t tgt_fab_req;
  tmw_axi_pkg::tgt128_rsp_t tgt_fab_rsp;
  tmw_axi_pkg::tgt128_req_t tgt_ep_req;
  tmw_axi_pkg::tgt128_rsp_t tgt_ep_rsp;
  logic                     slave_reset;
  logic                     tgt_fabric_down;
  logic                     tgt_ep_down;
  logic                     tgt_fabric_open;
  logic                     tgt_ep_open;  // the crossing offers new requests to the slave
  logic                     tgt_b_stray;  // the response matched no request at the slave
  logic                     tgt_r_stray;
  flit_bus_t                tgt_inj;
  logic                     tgt_inj_ready;
  logic [1:0]               tgt_ej_credit;

  tmw_tgt_ni #(
    .Cfg (Cfg),
    .Tile(Tile)
  ) u_tgt_ni (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .instance_id_i(instance_id_i),
    .axi_req_o    (tgt_fab_req),
    .axi_rsp_i    (tgt_fab_rsp),
    .b_stray_i    (tgt_b_stray),
    .r_stray_i    (tgt_r_stray),
    .slave_reset_i(slave_reset),
    .inj_o        (tgt_inj),
    .inj_ready_i  (tgt_inj_ready),
    .inj_credit_i (local_in_credit_i[VcRsp1:VcRsp0]),
    .ej_i         (local_out_i),
    .ej_credit_o  (tgt_ej_credit),
    .dr_i         (dr_i),
    .local_dead_i (local_dead_i),
    .ctrl_i       (tgt_ctrl_i),
    .events_o     (tgt_events_o)
  );

  tmw_axi_cdc #(
    .Target(1'b1),
    .IdW   (SlaveIdW),
    .req_t (tmw_axi_pkg::tgt128_req_t),
    .rsp_t (tmw_axi_pkg::tgt128_rsp_t)
  ) u_tgt_cdc (
    .slv_clk_i      (clk_i),
    .slv_rst_ni     (rst_ni),
    .slv_req_i      (tgt_fab_req),
    .slv_rsp_o      (tgt_fab_rsp),
    .slv_aw_cont_i  (1'b0),
    .slv_ar_cont_i  (1'b0),
    .slv_down_o     (tgt_fabric_down),
    .slv_far_reset_o(slave_reset),
    .slv_open_o     (tgt_fabric_open),
    .slv_b_stray_o  (tgt_b_stray),
    .slv_r_stray_o  (tgt_r_stray),
    .mst_clk_i      (ep_clk_i),
    .mst_rst_ni     (ep_rst_n),
    .mst_req_o      (tgt_ep_req),
    .mst_rsp_i      (tgt_ep_rsp),
    .mst_down_o     (tgt_ep_down),
    .mst_open_o     (tgt_ep_open)
  );

  // TARGET WIDTH CONVERSION AND PORT SLICES
  // AW, W and AR of every target port leave from register slices, so a slave sees its
  // requests straight from flops. The slices also cut every request that the converters
  // still hold when a fabric reset arrives.
  // Split pieces need no flag toward the slave
  /* verilator lint_off UNUSEDSIGNAL */
  logic tgt_aw_cont;
  logic tgt_ar_cont;
  /* verilator lint_on UNUSEDSIGNAL */

  if (TgtWidth == Width64) begin : g_tgt_down
    tgt64_req_t port_req;
    tgt64_rsp_t port_rsp;

    tmw_axi_downsize #(
      .WideW       (128),
      .NarrowW     (64),
      .IdW         (SlaveIdW),
      .wide_req_t  (tmw_axi_pkg::tgt128_req_t),
      .wide_rsp_t  (tmw_axi_pkg::tgt128_rsp_t),
      .narrow_req_t(tgt64_req_t),
      .narrow_rsp_t(tgt64_rsp_t)
    ) u_downsize (
      .clk_i        (ep_clk_i),
      .rst_ni       (ep_rst_n),
      .wide_req_i   (tgt_ep_req),
      .wide_rsp_o   (tgt_ep_rsp),
      .narrow_req_o (port_req),
      .narrow_rsp_i (port_rsp),
      .aw_cont_o    (tgt_aw_cont),
      .ar_cont_o    (tgt_ar_cont),
      .narrow_open_i(1'b1)
    );

    tmw_axi_req_slice #(
      .req_t(tgt64_req_t),
      .rsp_t(tgt64_rsp_t)
    ) u_port_slice (
      .clk_i    (ep_clk_i),
      .rst_ni   (ep_rst_n),
      .open_i   (tgt_ep_open),
      .slv_req_i(port_req),
      .slv_rsp_o(port_rsp),
      .mst_req_o(tgt64_req_o),
      .mst_rsp_i(tgt64_rsp_i)
    );

    assign tgt128_req_o = '0;
    assign tgt256_req_o = '0;
  end else if (TgtWidth == Width256) begin : g_tgt_up
    tgt256_req_t port_req;
    tgt256_rsp_t port_rsp;

    tmw_axi_upsize #(
      .NarrowW     (128),
      .WideW       (256),
      .IdW         (SlaveIdW),
      .NumIdLanes  (8),
      .PackBytes   (PieceBytes),
      .narrow_req_t(tmw_axi_pkg::tgt128_req_t),
      .narrow_rsp_t(tmw_axi_pkg::tgt128_rsp_t),
      .wide_req_t  (tgt256_req_t),
      .wide_rsp_t  (tgt256_rsp_t)
    ) u_upsize (
      .clk_i       (ep_clk_i),
      .rst_ni      (ep_rst_n),
      .narrow_req_i(tgt_ep_req),
      .narrow_rsp_o(tgt_ep_rsp),
      .wide_req_o  (port_req),
      .wide_rsp_i  (port_rsp)
    );

    tmw_axi_req_slice #(
      .req_t(tgt256_req_t),
      .rsp_t(tgt256_rsp_t)
    ) u_port_slice (
      .clk_i    (ep_clk_i),
      .rst_ni   (ep_rst_n),
      .open_i   (tgt_ep_open),
      .slv_req_i(port_req),
      .slv_rsp_o(port_rsp),
      .mst_req_o(tgt256_req_o),
      .mst_rsp_i(tgt256_rsp_i)
    );

    assign tgt64_req_o  = '0;
    assign tgt128_req_o = '0;
    assign tgt_aw_cont  = 1'b0;
    assign tgt_ar_cont  = 1'b0;
  end else begin : g_tgt_direct
    tmw_axi_req_slice #(
      .req_t(tgt128_req_t),
      .rsp_t(tgt128_rsp_t)
    ) u_port_slice (
      .clk_i    (ep_clk_i),
      .rst_ni   (ep_rst_n),
      .open_i   (tgt_ep_open),
      .slv_req_i(tgt_ep_req),
      .slv_rsp_o(tgt_ep_rsp),
      .mst_req_o(tgt128_req_o),
      .mst_rsp_i(tgt128_rsp_i)
    );

    assign tgt64_req_o  = '0;
    assign tgt256_req_o = '0;
    assign tgt_aw_cont  = 1'b0;
    assign tgt_ar_cont  = 1'b0;
  end

  // LOCAL PORT ARBITER
  // One flit a cycle into the router, round robin between the two interfaces. Requests
  // and responses use disjoint VCs, so flits of the two may interleave.
  logic ini_grant;
  logic tgt_grant;
  logic prefer_tgt_q;

  assign tgt_grant = tgt_inj.ctrl.valid && (!ini_inj.ctrl.valid || prefer_tgt_q);
  assign ini_grant = ini_inj.ctrl.valid && !tgt_grant;
  assign ini_inj_ready = ini_grant;
  assign tgt_inj_ready = tgt_grant;

  always_comb begin
    local_in_o = tgt_grant ? tgt_inj : ini_inj;
    local_in_o.ctrl.valid = ini_grant || tgt_grant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_tgt_q <= 1'b0;
    end else if (ini_grant) begin
      prefer_tgt_q <= 1'b1;
    end else if (tgt_grant) begin
      prefer_tgt_q <= 1'b0;
    end
  end

  assign local_out_credit_o[VcReq0] = tgt_ej_credit[0];
  assign local_out_credit_o[VcReq1] = tgt_ej_credit[1];
  assign local_out_credit_o[VcRsp0] = ini_ej_credit[0];
  assign local_out_credit_o[VcRsp1] = ini_ej_credit[1];

  // The target interface treats its slave as in reset only for a reset of the endpoint. In
  // the round that follows a fabric reset the crossing is down too, but it then takes no
  // request and the interface waits. The other flags are kept for debug visibility only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_down;
  assign unused_down = ini_ep_down ^ ini_fabric_reset ^ ini_ep_open ^ ini_fabric_open
      ^ tgt_fabric_down ^ tgt_ep_down ^ tgt_fabric_open ^ ini_b_stray ^ ini_r_stray;
  /* verilator lint_on UNUSEDSIGNAL */

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_ini_request_vcs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ini_inj.ctrl.valid |-> ini_inj.ctrl.vc inside {VcReq0, VcReq1});
  a_tgt_response_vcs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tgt_inj.ctrl.valid |-> tgt_inj.ctrl.vc inside {VcRsp0, VcRsp1});
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ini_grant && tgt_grant));
  a_no_starvation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ini_inj.ctrl.valid && !ini_grant |=> ini_grant || !ini_inj.ctrl.valid);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
