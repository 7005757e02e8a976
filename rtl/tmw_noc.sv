// Top of the fabric: the mesh, sixteen tiles and the register block.
module tmw_noc
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  // Confirmation cap of every tile, lowered in test builds only
  parameter logic [NumTiles-1:0][SeqW-1:0] ConfirmCap = {NumTiles{SeqW'((1 << (SeqW - 1)) - 1)}},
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
  parameter type tgt256_rsp_t = tmw_axi_pkg::tgt256_rsp_t,
  localparam int unsigned NumIni64 = at_least_one(count_width(Cfg.ini_width, Width64)),
  localparam int unsigned NumIni128 = at_least_one(count_width(Cfg.ini_width, Width128)),
  localparam int unsigned NumIni256 = at_least_one(count_width(Cfg.ini_width, Width256)),
  localparam int unsigned NumTgt64 = at_least_one(count_width(Cfg.tgt_width, Width64)),
  localparam int unsigned NumTgt128 = at_least_one(count_width(Cfg.tgt_width, Width128)),
  localparam int unsigned NumTgt256 = at_least_one(count_width(Cfg.tgt_width, Width256))
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic        [InstW-1:0]         instance_id_i,
  input  logic        [NumTiles-1:0]      ep_clk_i,
  input  logic        [NumTiles-1:0]      ep_rst_ni,
  // INITIATOR PORTS
  input  ini64_req_t  [NumIni64-1:0]      ini64_req_i,
  output ini64_rsp_t  [NumIni64-1:0]      ini64_rsp_o,
  input  ini128_req_t [NumIni128-1:0]     ini128_req_i,
  output ini128_rsp_t [NumIni128-1:0]     ini128_rsp_o,
  input  ini256_req_t [NumIni256-1:0]     ini256_req_i,
  output ini256_rsp_t [NumIni256-1:0]     ini256_rsp_o,
  // TARGET PORTS
  output tgt64_req_t  [NumTgt64-1:0]      tgt64_req_o,
  input  tgt64_rsp_t  [NumTgt64-1:0]      tgt64_rsp_i,
  output tgt128_req_t [NumTgt128-1:0]     tgt128_req_o,
  input  tgt128_rsp_t [NumTgt128-1:0]     tgt128_rsp_i,
  output tgt256_req_t [NumTgt256-1:0]     tgt256_req_o,
  input  tgt256_rsp_t [NumTgt256-1:0]     tgt256_rsp_i,
  // APB4
  input  logic                            psel_i,
  input  logic                            penable_i,
  input  logic                            pwrite_i,
  input  logic        [15:0]              paddr_i,
  input  logic        [31:0]              pwdata_i,
  input  logic        [3:0]               pstrb_i,
  input  logic        [2:0]               pprot_i,
  output logic        [31:0]              prdata_o,
  output logic                            pready_o,
  output logic                            pslverr_o,
  // INTERRUPTS
  output logic                            irq_fault_o,
  output logic                            irq_corr_o
);

  logic rst_n;

  tmw_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // MESH
  flit_bus_t      [NumTiles-1:0]             local_in;
  logic           [NumTiles-1:0][NumVcs-1:0] local_in_credit;
  flit_bus_t      [NumTiles-1:0]             local_out;
  logic           [NumTiles-1:0][NumVcs-1:0] local_out_credit;
  dr_set_t        [NumTiles-1:0]             dr;
  logic           [NumTiles-1:0]             local_dead;
  router_ctrl_t   [NumTiles-1:0]             router_ctrl;
  router_status_t [NumTiles-1:0]             router_status;
  router_events_t [NumTiles-1:0]             router_events;
  ni_ctrl_t       [NumTiles-1:0]             ini_ctrl;
  ni_ctrl_t       [NumTiles-1:0]             tgt_ctrl;
  ni_events_t     [NumTiles-1:0]             ini_events;
  ni_events_t     [NumTiles-1:0]             tgt_events;
  logic                                      restore;

  tmw_mesh #(
    .Cfg(Cfg)
  ) u_mesh (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .local_in_i        (local_in),
    .local_in_credit_o (local_in_credit),
    .local_out_o       (local_out),
    .local_out_credit_i(local_out_credit),
    .dr_o              (dr),
    .local_dead_o      (local_dead),
    .ctrl_i            (router_ctrl),
    .status_o          (router_status),
    .events_o          (router_events)
  );

  // TILES
  // Each tile is given the port of its width class and zeros on the other two.
  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    localparam int unsigned IniIndex = group_index(Cfg.ini_width, t);
    localparam int unsigned TgtIndex = group_index(Cfg.tgt_width, t);

    // A tile drives zeros on the ports of the two width classes it does not have
    /* verilator lint_off UNUSEDSIGNAL */
    ini64_req_t  ini64_req;
    ini64_rsp_t  ini64_rsp;
    ini128_req_t ini128_req;
    ini128_rsp_t ini128_rsp;
    ini256_req_t ini256_req;
    ini256_rsp_t ini256_rsp;
    tgt64_req_t  tgt64_req;
    tgt64_rsp_t  tgt64_rsp;
    tgt128_req_t tgt128_req;
    tgt128_rsp_t tgt128_rsp;
    tgt256_req_t tgt256_req;
    tgt256_rsp_t tgt256_rsp;
    /* verilator lint_on UNUSEDSIGNAL */

    if (Cfg.ini_width[t] == Width64) begin : g_ini64
      assign ini64_req = ini64_req_i[IniIndex];
      assign ini64_rsp_o[IniIndex] = ini64_rsp;
    end else begin : g_no_ini64
      assign ini64_req = '0;
    end
    if (Cfg.ini_width[t] == Width128) begin : g_ini128
      assign ini128_req = ini128_req_i[IniIndex];
      assign ini128_rsp_o[IniIndex] = ini128_rsp;
    end else begin : g_no_ini128
      assign ini128_req = '0;
    end
    if (Cfg.ini_width[t] == Width256) begin : g_ini256
      assign ini256_req = ini256_req_i[IniIndex];
      assign ini256_rsp_o[IniIndex] = ini256_rsp;
    end else begin : g_no_ini256
      assign ini256_req = '0;
    end
    if (Cfg.tgt_width[t] == Width64) begin : g_tgt64
      assign tgt64_req_o[TgtIndex] = tgt64_req;
      assign tgt64_rsp = tgt64_rsp_i[TgtIndex];
    end else begin : g_no_tgt64
      assign tgt64_rsp = '0;
    end
    if (Cfg.tgt_width[t] == Width128) begin : g_tgt128
      assign tgt128_req_o[TgtIndex] = tgt128_req;
      assign tgt128_rsp = tgt128_rsp_i[TgtIndex];
    end else begin : g_no_tgt128
      assign tgt128_rsp = '0;
    end
    if (Cfg.tgt_width[t] == Width256) begin : g_tgt256
      assign tgt256_req_o[TgtIndex] = tgt256_req;
      assign tgt256_rsp = tgt256_rsp_i[TgtIndex];
    end else begin : g_no_tgt256
      assign tgt256_rsp = '0;
    end

    tmw_tile #(
      .Cfg         (Cfg),
      .Tile        (tile_t'(t)),
      .ConfirmCap  (32'(ConfirmCap[t])),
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
    ) u_tile (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .instance_id_i     (instance_id_i),
      .ep_clk_i          (ep_clk_i[t]),
      .ep_rst_ni         (ep_rst_ni[t]),
      .ini64_req_i       (ini64_req),
      .ini64_rsp_o       (ini64_rsp),
      .ini128_req_i      (ini128_req),
      .ini128_rsp_o      (ini128_rsp),
      .ini256_req_i      (ini256_req),
      .ini256_rsp_o      (ini256_rsp),
      .tgt64_req_o       (tgt64_req),
      .tgt64_rsp_i       (tgt64_rsp),
      .tgt128_req_o      (tgt128_req),
      .tgt128_rsp_i      (tgt128_rsp),
      .tgt256_req_o      (tgt256_req),
      .tgt256_rsp_i      (tgt256_rsp),
      .local_in_o        (local_in[t]),
      .local_in_credit_i (local_in_credit[t]),
      .local_out_i       (local_out[t]),
      .local_out_credit_o(local_out_credit[t]),
      .dr_i              (dr[t]),
      .local_dead_i      (local_dead[t]),
      .ini_ctrl_i        (ini_ctrl[t]),
      .tgt_ctrl_i        (tgt_ctrl[t]),
      .restore_i         (restore),
      .ini_events_o      (ini_events[t]),
      .tgt_events_o      (tgt_events[t])
    );
  end

  // Width classes no tile has still get one port, which is tied off
  if (count_width(Cfg.ini_width, Width64) == 0) begin : g_tie_ini64
    assign ini64_rsp_o = '0;
  end
  if (count_width(Cfg.ini_width, Width128) == 0) begin : g_tie_ini128
    assign ini128_rsp_o = '0;
  end
  if (count_width(Cfg.ini_width, Width256) == 0) begin : g_tie_ini256
    assign ini256_rsp_o = '0;
  end
  if (count_width(Cfg.tgt_width, Width64) == 0) begin : g_tie_tgt64
    assign tgt64_req_o = '0;
  end
  if (count_width(Cfg.tgt_width, Width128) == 0) begin : g_tie_tgt128
    assign tgt128_req_o = '0;
  end
  if (count_width(Cfg.tgt_width, Width256) == 0) begin : g_tie_tgt256
    assign tgt256_req_o = '0;
  end

  // REGISTERS AND ERRORS
  ni_ctrl_t [NumTiles-1:0] ni_ctrl;

  tmw_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .instance_id_i  (instance_id_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .router_ctrl_o  (router_ctrl),
    .router_status_i(router_status),
    .router_events_i(router_events),
    .ni_ctrl_o      (ni_ctrl),
    .restore_o      (restore),
    .ini_events_i   (ini_events),
    .tgt_events_i   (tgt_events),
    .irq_fault_o    (irq_fault_o),
    .irq_corr_o     (irq_corr_o)
  );

  assign ini_ctrl = ni_ctrl;
  assign tgt_ctrl = ni_ctrl;

  // ELABORATION CHECKS
  if ($bits(head_t) != PayloadW) begin : g_head_size
    $error("tmw_noc: the header takes %0d bits, a flit carries %0d", $bits(head_t), PayloadW);
  end
  if (Cfg.addr_w != AddrW || Cfg.id_w != IdW || Cfg.seq_w != SeqW || Cfg.tick_w != TickW)
  begin : g_header_widths
    $error("tmw_noc: configured address, ID, sequence or tick width differs from the header");
  end

endmodule
