// Five-port mesh router with a three-stage pipeline and lookahead routing.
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
  output logic           [NumDirs-1:0] vcs_empty_o,           // to the neighbour on each link
  input  logic           [NumDirs-1:0] neighbor_vcs_empty_i,  // the neighbour's facing port
  input  router_ctrl_t                 ctrl_i,
  output router_status_t               status_o,
  output router_events_t               events_o
);

  // FAULT MANAGER SIGNALS
  cfg_msg_t     [NumDirs-1:0] cfg_rx;
  cfg_msg_t     [NumDirs-1:0] cfg_tx;
  logic         [NumDirs-1:0] cfg_sent;
  logic         [NumDirs-1:0] link_dead;
  logic                       router_dead;
  dr_set_t                    own_dr;
  dead_reason_e [NumDirs-1:0] dead_reason;
  logic                       epoch;
  logic         [NumDirs-1:0] port_died;

  // PER-PORT SIGNALS
  logic         [NumPorts-1:0] port_dead;  // a killed router silences every port, the local one too
  vc_front_t    [NumPorts-1:0][NumVcs-1:0] front;
  vc_front_t    [NumPorts-1:0][NumVcs-1:0] front_chosen;  // output VC class chosen
  logic         [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs/2-1:0] front_dest;
  logic         [NumPorts-1:0][NumVcs-1:0] out_class;
  flit_bus_t    [NumPorts-1:0] xbar_in;
  flit_bus_t    [NumPorts-1:0] xbar_out;
  logic         [NumPorts-1:0][NumVcs-1:0] has_credit;
  logic         [NumPorts-1:0] cfg_pending;
  dr_set_t      [NumDirs-1:0]  neighbor_dr;
  logic         [NumPorts-1:0] in_vcs_empty;
  logic         [NumPorts-1:0] out_vcs_empty;
  logic         [NumPorts-1:0] drained;

  logic         [NumDirs-1:0]  word_ok;
  logic         [NumDirs-1:0]  credit_ok;
  logic         [NumDirs-1:0]  ctrl_corrected;
  logic         [NumDirs-1:0]  flit_corrected;
  logic         [NumDirs-1:0]  credit_corrected;
  logic         [NumDirs-1:0]  mirror_corrected;
  logic         [NumDirs-1:0]  uncorrectable;
  logic         [NumDirs-1:0]  mirror_uncorrectable;
  logic         [NumDirs-1:0]  hb_missed;
  logic         [NumDirs-1:0]  credit_hb_missed;
  logic         [NumDirs-1:0]  in_fatal;
  logic         [NumDirs-1:0]  credit_fatal;
  logic         [NumDirs-1:0]  head_swallowed;

  // ALLOCATOR SIGNALS
  logic         [NumPorts-1:0][NumVcs-1:0] vc_ready;
  logic         [NumPorts-1:0][NumVcs-1:0] vc_grant;
  logic         [NumPorts-1:0]             in_grant;
  logic         [NumPorts-1:0][   VcW-1:0] in_grant_vc;
  logic         [NumPorts-1:0]             out_grant;
  logic         [NumPorts-1:0][   VcW-1:0] out_grant_vc;
  logic         [NumPorts-1:0]             xbar_sel_valid;
  port_e        [NumPorts-1:0]             xbar_sel;

  // AGE PULSE
  // One pulse every 2**TimeoutW cycles for the slot ages of the input units.
  // The pulse leaves a register because it enables some 240 flops.
  logic [TimeoutW-1:0] age_count_q;
  logic                age_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= '0;
      age_pulse_q <= 1'b0;
    end else begin
      age_count_q <= age_count_q + 1'b1;
      age_pulse_q <= age_count_q == '1;
    end
  end

  // INPUT UNITS
  for (genvar p = 0; p < NumPorts; p++) begin : g_input
    localparam bit IsLink = p < NumDirs;

    link_fwd_t fwd;
    link_bwd_t bwd;
    flit_bus_t local_flit;
    cfg_msg_t  cfg;
    logic [NumVcs-1:0] local_credit;
    logic      word_ok_port;
    logic      ctrl_corrected_port;
    logic      flit_corrected_port;
    logic      uncorrectable_port;
    logic      hb_missed_port;
    logic      fatal_port;
    logic      head_swallowed_port;

    if (IsLink) begin : g_link
      assign fwd = fwd_i[p];
      assign bwd_o[p] = bwd;
      assign cfg_rx[p] = cfg;
      assign word_ok[p] = word_ok_port;
      assign ctrl_corrected[p] = ctrl_corrected_port;
      assign flit_corrected[p] = flit_corrected_port;
      assign uncorrectable[p] = uncorrectable_port;
      assign hb_missed[p] = hb_missed_port;
      assign in_fatal[p] = fatal_port;
      assign head_swallowed[p] = head_swallowed_port;
      assign local_flit = '0;

      logic unused_local;
      assign unused_local = ^local_credit;
    end else begin : g_local
      assign fwd = '0;
      assign local_flit = local_in_i;
      assign local_in_credit_o = local_credit;

      // The local port has no link, its link outputs are constant
      logic unused_link;
      assign unused_link = ^{bwd, cfg, word_ok_port, ctrl_corrected_port, flit_corrected_port,
                             uncorrectable_port, hb_missed_port, fatal_port, head_swallowed_port};
    end

    tmw_input_unit #(
      .Cfg     (Cfg),
      .LinkPort(IsLink),
      .Port    (port_e'(p)),
      .Tile    (Tile)
    ) u_input (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fwd_i           (fwd),
      .bwd_o           (bwd),
      .local_i         (local_flit),
      .local_credit_o  (local_credit),
      .neighbor_dr_i   (neighbor_dr),
      .front_o         (front[p]),
      .front_dest_o    (front_dest[p]),
      .grant_i         (in_grant[p]),
      .grant_vc_i      (in_grant_vc[p]),
      .vc_grant_i      (vc_grant[p]),
      .out_class_i     (out_class[p]),
      .xbar_o          (xbar_in[p]),
      .cfg_o           (cfg),
      .dead_i          (port_dead[p]),
      .age_pulse_i     (age_pulse_q),
      .word_ok_o       (word_ok_port),
      .ctrl_corrected_o(ctrl_corrected_port),
      .flit_corrected_o(flit_corrected_port),
      .uncorrectable_o (uncorrectable_port),
      .hb_missed_o     (hb_missed_port),
      .fatal_o         (fatal_port),
      .head_swallowed_o(head_swallowed_port),
      .vcs_empty_o     (in_vcs_empty[p])
    );
  end

  // RESTORE HOLD
  // The fault manager acts on a restore one cycle late, and in that cycle no
  // flit is granted to a link output. A dead port that was empty in the cycle
  // before stays empty, so both ends of a link see the same registered flags.
  // A flit granted to a dead output in the restore cycle would otherwise
  // leave on the revived link without taking a credit. The local output
  // needs no hold, because it takes a credit for every grant, also while
  // the router is dead, so the allocator is not told that it is dead.
  logic                            restore_q;
  router_ctrl_t                    fault_ctrl;
  logic [NumPorts-1:0][NumVcs-1:0] alloc_credit;
  logic [NumPorts-1:0]             alloc_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= 1'b0;
    end else begin
      restore_q <= ctrl_i.restore;
    end
  end

  always_comb begin
    fault_ctrl = ctrl_i;
    fault_ctrl.restore = restore_q;
    alloc_credit = has_credit;
    alloc_dead = port_dead;
    alloc_dead[PortL] = 1'b0;
    for (int d = 0; d < NumDirs; d++) begin
      if (restore_q) begin
        alloc_credit[d] = '0;
        alloc_dead[d] = 1'b0;
      end
    end
  end

  // ALLOCATORS
  always_comb begin
    for (int d = 0; d < NumDirs; d++) begin
      cfg_pending[d] = cfg_tx[d].valid;
    end
    cfg_pending[PortL] = 1'b0;
  end

  tmw_vc_alloc u_vc_alloc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .front_i     (front),
    .dest_i      (front_dest),
    .has_credit_i(has_credit),
    .front_o     (front_chosen),
    .out_class_o (out_class),
    .vc_grant_i  (vc_grant),
    .vc_ready_o  (vc_ready)
  );

  tmw_sw_alloc u_sw_alloc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .front_i         (front_chosen),
    .dest_i          (front_dest),
    .has_credit_i    (alloc_credit),
    .out_dead_i      (alloc_dead),
    .cfg_pending_i   (cfg_pending),
    .age_threshold_i (ctrl_i.age_threshold),
    .vc_ready_i      (vc_ready),
    .vc_grant_o      (vc_grant),
    .in_grant_o      (in_grant),
    .in_grant_vc_o   (in_grant_vc),
    .out_grant_o     (out_grant),
    .out_grant_vc_o  (out_grant_vc),
    .xbar_sel_valid_o(xbar_sel_valid),
    .xbar_sel_o      (xbar_sel)
  );

  // CROSSBAR
  tmw_crossbar #(
    .Cfg(Cfg)
  ) u_crossbar (
    .in_i       (xbar_in),
    .sel_valid_i(xbar_sel_valid),
    .sel_i      (xbar_sel),
    .out_o      (xbar_out)
  );

  // OUTPUT UNITS
  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    localparam bit IsLink = o < NumDirs;

    cfg_msg_t     cfg;
    logic         cfg_sent_port;
    link_fwd_t    fwd;
    link_bwd_t    bwd;
    link_mirror_t mirror_out;
    link_mirror_t mirror_in;
    dr_set_t      neighbor_dr_port;
    flit_bus_t    local_flit;
    logic [NumVcs-1:0] local_credit;
    logic         credit_ok_port;
    logic         credit_fatal_port;
    logic         hb_missed_port;
    logic         corrected_port;
    logic         mirror_corrected_port;
    logic         mirror_uncorrectable_port;

    if (IsLink) begin : g_link
      assign cfg = cfg_tx[o];
      assign cfg_sent[o] = cfg_sent_port;
      assign fwd_o[o] = fwd;
      assign bwd = bwd_i[o];
      assign mirror_o[o] = mirror_out;
      assign mirror_in = mirror_i[o];
      assign neighbor_dr[o] = neighbor_dr_port;
      assign credit_ok[o] = credit_ok_port;
      assign credit_fatal[o] = credit_fatal_port;
      assign credit_hb_missed[o] = hb_missed_port;
      assign credit_corrected[o] = corrected_port;
      assign mirror_corrected[o] = mirror_corrected_port;
      assign mirror_uncorrectable[o] = mirror_uncorrectable_port;
      assign local_credit = '0;

      logic unused_local;
      assign unused_local = ^local_flit;
    end else begin : g_local
      assign cfg = '0;
      assign bwd = '0;
      assign mirror_in = '0;
      assign local_out_o = local_flit;
      assign local_credit = local_out_credit_i;

      logic unused_link;
      assign unused_link = ^{cfg_sent_port, fwd, mirror_out, neighbor_dr_port, credit_ok_port,
                             credit_fatal_port, hb_missed_port, corrected_port,
                             mirror_corrected_port, mirror_uncorrectable_port};
    end

    tmw_output_unit #(
      .Cfg     (Cfg),
      .LinkPort(IsLink),
      .Port    (port_e'(o))
    ) u_output (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .xbar_i        (xbar_out[o]),
      .grant_i       (out_grant[o]),
      .grant_vc_i    (out_grant_vc[o]),
      .has_credit_o  (has_credit[o]),
      .cfg_i         (cfg),
      .cfg_sent_o    (cfg_sent_port),
      .own_dr_i      (own_dr),
      .fwd_o         (fwd),
      .bwd_i         (bwd),
      .mirror_o      (mirror_out),
      .mirror_i      (mirror_in),
      .neighbor_dr_o (neighbor_dr_port),
      .local_o       (local_flit),
      .local_credit_i(local_credit),
      .dead_i        (port_dead[o]),
      .credit_ok_o   (credit_ok_port),
      .credit_fatal_o(credit_fatal_port),
      .hb_missed_o   (hb_missed_port),
      .corrected_o   (corrected_port),
      .mirror_corrected_o(mirror_corrected_port),
      .mirror_uncorrectable_o(mirror_uncorrectable_port),
      .drained_o     (drained[o]),
      .vcs_empty_o   (out_vcs_empty[o])
    );
  end

  // FAULT MANAGER
  // Both ends of a link judge a revival on the same pair of registered flags,
  // the input VCs of their own port and of the neighbour's facing port, so
  // they decide alike in the same cycle. A dead port takes nothing from its
  // link, so once its input VCs are empty they stay empty until the restore.
  // The output VCs need not be empty, because the output unit discards the
  // rest of every packet cut by the death.
  logic [NumDirs-1:0] link_fatal;
  logic [NumDirs-1:0] in_empty_q;
  logic [NumDirs-1:0] link_vcs_empty;

  always_comb begin
    for (int d = 0; d < NumDirs; d++) begin
      link_fatal[d] = in_fatal[d] || credit_fatal[d];
      link_vcs_empty[d] = in_empty_q[d] && neighbor_vcs_empty_i[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_empty_q <= '1;
    end else begin
      in_empty_q <= in_vcs_empty[NumDirs-1:0];
    end
  end

  assign vcs_empty_o = in_empty_q;

  tmw_fault_mgr #(
    .Cfg (Cfg),
    .Tile(Tile)
  ) u_fault_mgr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_rx),
    .word_ok_i      (word_ok),
    .credit_ok_i    (credit_ok),
    .uncorrectable_i(uncorrectable),
    .fatal_i        (link_fatal),
    .vcs_empty_i    (link_vcs_empty),
    .ctrl_i         (fault_ctrl),
    .dead_o         (link_dead),
    .router_dead_o  (router_dead),
    .port_dead_o    (port_dead),
    .dr_o           (own_dr),
    .cfg_o          (cfg_tx),
    .cfg_sent_i     (cfg_sent),
    .reason_o       (dead_reason),
    .epoch_o        (epoch),
    .port_died_o    (port_died)
  );

  // STATUS AND EVENTS
  assign dr_o = own_dr;
  assign local_dead_o = router_dead;

  always_comb begin
    status_o.dead = link_dead;
    status_o.reason = dead_reason;
    status_o.dr = own_dr;
    status_o.epoch = epoch;
    status_o.router_dead = router_dead;
    status_o.vcs_empty = in_vcs_empty;
    status_o.vcs_empty[PortL] = in_vcs_empty[PortL] && out_vcs_empty[PortL];
  end

  // A link port revives on its input VCs alone
  logic unused_out_empty;
  assign unused_out_empty = ^out_vcs_empty[NumDirs-1:0];

  // EVENT COUNTS
  // Every word of a port is counted in its own cycle, so a port reports up to
  // four corrected words, two uncorrectable words and two missed heartbeats
  // at once. The credit and mirror words are decoded straight from the link,
  // so the events leave from a register and hold still for the whole cycle.
  router_events_t events;

  always_comb begin
    for (int d = 0; d < NumDirs; d++) begin
      events.corrected[d] = CorrectedW'(ctrl_corrected[d]) + CorrectedW'(flit_corrected[d])
          + CorrectedW'(credit_corrected[d]) + CorrectedW'(mirror_corrected[d]);
      events.uncorrectable[d] = WordEventW'(uncorrectable[d])
          + WordEventW'(mirror_uncorrectable[d]);
      events.hb_missed[d] = WordEventW'(hb_missed[d]) + WordEventW'(credit_hb_missed[d]);
    end
    events.head_swallowed = head_swallowed;
    events.port_died = port_died;
    events.drained = drained;
    events.unreachable = local_out_o.ctrl.valid && is_head(local_out_o.ctrl.ftype)
        && local_out_o.ctrl.unreachable;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= events;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < NumPorts; p++) begin : g_checks
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      // No route leaves the mesh or turns back where it came from
      a_port_in_mesh :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front[p][v].valid && front[p][v].out_port != PortL
            |-> mesh_edge_distance(
          tile_coord(Tile), front[p][v].out_port, Cfg.mesh_x, Cfg.mesh_y
      ) != '0);

      if (p < NumDirs) begin : g_link
        a_no_u_turn :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          front[p][v].valid |-> front[p][v].out_port != port_e'(p));
      end
    end
  end

  // The crossbar has no clock, its selects are checked here
  for (genvar o = 0; o < NumPorts; o++) begin : g_xbar_checks
    a_select_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xbar_sel_valid[o] |-> int'(xbar_sel[o]) < NumPorts);

    for (genvar other = o + 1; other < NumPorts; other++) begin : g_other
      a_input_used_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        xbar_sel_valid[o] && xbar_sel_valid[other] |-> xbar_sel[o] != xbar_sel[other]);
    end
  end

  a_grant_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      in_grant
  ) == $countones(
      out_grant
  ));

  a_local_credit_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(local_in_credit_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
