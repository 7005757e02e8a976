// Dead-port declaration, domain registers and config flits of one router.
module tmw_fault_mgr
  import tmw_pkg::*;
#(
  parameter tmw_pkg::tmw_cfg_t Cfg  = tmw_pkg::TmwCfgDefault,
  parameter tmw_pkg::tile_t    Tile = 0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  cfg_msg_t     [NumDirs-1:0] cfg_i,
  input  logic         [NumDirs-1:0] word_ok_i,
  input  logic         [NumDirs-1:0] credit_ok_i,
  input  logic         [NumDirs-1:0] uncorrectable_i,
  input  logic         [NumDirs-1:0] fatal_i,
  input  logic         [NumDirs-1:0] vcs_empty_i,
  input  router_ctrl_t               ctrl_i,
  output logic         [NumDirs-1:0] dead_o,
  output logic                       router_dead_o,
  output logic         [NumDirs:0]   port_dead_o,    // local port last
  output dr_set_t                    dr_o,
  output cfg_msg_t     [NumDirs-1:0] cfg_o,
  input  logic         [NumDirs-1:0] cfg_sent_i,
  output dead_reason_e [NumDirs-1:0] reason_o,
  output logic                       epoch_o,
  output logic         [NumDirs-1:0] port_died_o
);

  localparam int unsigned CountW = DrW + 1;
  localparam int unsigned ErrorCountW = $bits(ctrl_i.ue_threshold);
  localparam int unsigned MissCountW = $bits(ctrl_i.hb_timeout);

  typedef logic [CountW-1:0] count_t;
  typedef logic [ErrorCountW-1:0] error_count_t;
  typedef logic [MissCountW-1:0] miss_count_t;

  // TILE CONSTANTS
  localparam coord_t Here = tile_coord(Tile);
  localparam dr_set_t EdgeDist = {
    mesh_edge_distance(Here, PortW, Cfg.mesh_x, Cfg.mesh_y),
    mesh_edge_distance(Here, PortS, Cfg.mesh_x, Cfg.mesh_y),
    mesh_edge_distance(Here, PortE, Cfg.mesh_x, Cfg.mesh_y),
    mesh_edge_distance(Here, PortN, Cfg.mesh_x, Cfg.mesh_y)
  };
  localparam logic [NumDirs-1:0] IsEdge = {
    EdgeDist[PortW] == '0, EdgeDist[PortS] == '0, EdgeDist[PortE] == '0, EdgeDist[PortN] == '0
  };

  // The allocators read the age threshold of the same control word
  logic unused_ctrl;
  assign unused_ctrl = ^ctrl_i.age_threshold;

  if (Cfg.mesh_x > MeshX || Cfg.mesh_y > MeshY || int'(Here.x) >= Cfg.mesh_x
      || int'(Here.y) >= Cfg.mesh_y) begin : g_bad_cfg
    $error("fault manager: tile %0d lies outside the %0dx%0d mesh", Tile, Cfg.mesh_x, Cfg.mesh_y);
  end

  // STATE
  logic         [NumDirs-1:0] dead_q;
  dead_reason_e [NumDirs-1:0] reason_q;
  dr_set_t                    dr_q;
  logic                       epoch_q;
  logic                       router_dead_q;
  logic         [NumDirs:0]   port_dead_q;
  logic         [NumDirs-1:0] pending_q;
  count_t       [NumDirs-1:0] pending_count_q;
  logic         [NumDirs-1:0] died_q;
  error_count_t [NumDirs-1:0] error_count_q;
  miss_count_t  [NumDirs-1:0] word_miss_q;
  miss_count_t  [NumDirs-1:0] credit_miss_q;

  logic         [NumDirs-1:0] dead_d;
  dead_reason_e [NumDirs-1:0] reason_d;
  dr_set_t                    dr_d;
  logic                       router_dead_d;
  logic         [NumDirs-1:0] pending_d;
  count_t       [NumDirs-1:0] pending_count_d;
  error_count_t [NumDirs-1:0] error_count_d;
  miss_count_t  [NumDirs-1:0] word_miss_d;
  miss_count_t  [NumDirs-1:0] credit_miss_d;

  logic         [NumDirs-1:0] live;
  logic         [NumDirs-1:0] killed;
  logic         [NumDirs-1:0] revive;
  logic         [NumDirs-1:0] error_limit;
  logic         [NumDirs-1:0] word_timeout;
  logic         [NumDirs-1:0] credit_timeout;
  logic         [NumDirs-1:0] die;
  dead_reason_e [NumDirs-1:0] die_reason;
  logic         [NumDirs-1:0] accept;
  logic         [NumDirs-1:0] lower;
  logic         [NumDirs-1:0] announce;
  logic         [NumDirs-1:0] can_send;

  // DETECTION
  for (genvar d = 0; d < NumDirs; d++) begin : g_detect
    logic [ErrorCountW:0] errors_next;
    logic [ MissCountW:0] word_miss_next;
    logic [ MissCountW:0] credit_miss_next;

    assign live[d] = !IsEdge[d] && !dead_q[d];
    assign killed[d] = !IsEdge[d]
        && (ctrl_i.kill_router || ctrl_i.kill_port[d] || ctrl_i.neighbor_killed[d]);

    assign errors_next = {1'b0, error_count_q[d]} + 1'b1;
    assign word_miss_next = {1'b0, word_miss_q[d]} + 1'b1;
    assign credit_miss_next = {1'b0, credit_miss_q[d]} + 1'b1;

    // A zero threshold or timeout turns that detector off
    assign error_limit[d] = uncorrectable_i[d] && ctrl_i.ue_threshold != '0
        && errors_next >= {1'b0, ctrl_i.ue_threshold};
    assign word_timeout[d] = !word_ok_i[d] && ctrl_i.hb_timeout != '0
        && word_miss_next >= {1'b0, ctrl_i.hb_timeout};
    assign credit_timeout[d] = !credit_ok_i[d] && ctrl_i.hb_timeout != '0
        && credit_miss_next >= {1'b0, ctrl_i.hb_timeout};

    assign die[d] = live[d]
        && (killed[d] || fatal_i[d] || error_limit[d] || word_timeout[d] || credit_timeout[d]);

    always_comb begin
      if (ctrl_i.kill_router || ctrl_i.kill_port[d]) begin
        die_reason[d] = DeadKill;
      end else if (ctrl_i.neighbor_killed[d]) begin
        die_reason[d] = DeadNeighbor;
      end else if (fatal_i[d]) begin
        die_reason[d] = DeadFatal;
      end else if (word_timeout[d] || credit_timeout[d]) begin
        die_reason[d] = DeadTimeout;
      end else begin
        die_reason[d] = DeadUe;
      end
    end

    // Counters restart at every restore and stay clear while the port is dead
    always_comb begin
      if (!live[d] || die[d] || ctrl_i.restore) begin
        error_count_d[d] = '0;
        word_miss_d[d]   = '0;
        credit_miss_d[d] = '0;
      end else begin
        error_count_d[d] = error_count_q[d];
        if (uncorrectable_i[d] && !errors_next[ErrorCountW]) begin
          error_count_d[d] = errors_next[ErrorCountW-1:0];
        end
        word_miss_d[d] = '0;
        if (!word_ok_i[d]) begin
          word_miss_d[d] = word_miss_next[MissCountW] ? '1 : word_miss_next[MissCountW-1:0];
        end
        credit_miss_d[d] = '0;
        if (!credit_ok_i[d]) begin
          credit_miss_d[d] = credit_miss_next[MissCountW] ? '1 : credit_miss_next[MissCountW-1:0];
        end
      end
    end
  end

  // DEAD STATE
  // The restore is the only event that clears a latched fault. A port that is no
  // longer killed comes back when its VCs are empty, otherwise it keeps its
  // reason and is announced again.
  always_comb begin
    router_dead_d = ctrl_i.kill_router || (router_dead_q && !ctrl_i.restore);
    for (int d = 0; d < NumDirs; d++) begin
      revive[d]   = ctrl_i.restore && dead_q[d] && !killed[d] && vcs_empty_i[d];
      dead_d[d]   = !IsEdge[d] && ((dead_q[d] && !revive[d]) || die[d]);
      reason_d[d] = reason_q[d];
      if (die[d]) begin
        reason_d[d] = die_reason[d];
      end else if (revive[d]) begin
        reason_d[d] = DeadNone;
      end
    end
  end

  // DOMAIN REGISTERS
  // Config flits of the old epoch, and every flit in the restore cycle, are
  // dropped because all routers flip the epoch together.
  always_comb begin
    for (int d = 0; d < NumDirs; d++) begin
      accept[d] = cfg_i[d].valid && live[d] && !die[d] && !ctrl_i.restore
          && cfg_i[d].cfg.epoch == epoch_q;
      lower[d] = accept[d] && cfg_i[d].cfg.count < {1'b0, dr_q[d]};

      if (dead_d[d] || IsEdge[d]) begin
        dr_d[d] = '0;
      end else if (ctrl_i.restore) begin
        dr_d[d] = EdgeDist[d];
      end else if (lower[d]) begin
        dr_d[d] = cfg_i[d].cfg.count[DrW-1:0];
      end else begin
        dr_d[d] = dr_q[d];
      end
    end
  end

  // CONFIG FLITS
  // A port that dies or is still dead at a restore announces count 1 out of the
  // opposite port, a lowered register forwards its new value plus one. The
  // newest value replaces a pending one, which can only be larger.
  assign announce = die | (dead_d & {NumDirs{ctrl_i.restore}});

  for (genvar o = 0; o < NumDirs; o++) begin : g_send
    localparam int unsigned Source = int'(opposite(port_e'(o)));

    assign can_send[o] = !IsEdge[o] && !dead_d[o] && !router_dead_d;
    assign pending_d[o] = can_send[o] && (announce[Source] || lower[Source]
        || (pending_q[o] && !cfg_sent_i[o] && !ctrl_i.restore));

    always_comb begin
      pending_count_d[o] = pending_count_q[o];
      if (announce[Source]) begin
        pending_count_d[o] = count_t'(1);
      end else if (lower[Source]) begin
        pending_count_d[o] = cfg_i[Source].cfg.count + 1'b1;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
      reason_q <= {NumDirs{DeadNone}};
      dr_q <= EdgeDist;
      epoch_q <= 1'b0;
      router_dead_q <= 1'b0;
      port_dead_q <= '0;
      pending_q <= '0;
      pending_count_q <= '0;
      died_q <= '0;
      error_count_q <= '0;
      word_miss_q <= '0;
      credit_miss_q <= '0;
    end else begin
      dead_q <= dead_d;
      reason_q <= reason_d;
      dr_q <= dr_d;
      epoch_q <= epoch_q ^ ctrl_i.restore;
      router_dead_q <= router_dead_d;
      port_dead_q <= {router_dead_d, dead_d | {NumDirs{router_dead_d}}};
      pending_q <= pending_d;
      pending_count_q <= pending_count_d;
      died_q <= die;
      error_count_q <= error_count_d;
      word_miss_q <= word_miss_d;
      credit_miss_q <= credit_miss_d;
    end
  end

  // OUTPUTS
  // The port units and the allocators take the dead flags from port_dead_q,
  // a copy with one flop per port, because router_dead_q alone drives loads
  // all over the router and started the worst paths of the switch allocator.
  assign dead_o = dead_q;
  assign router_dead_o = router_dead_q;
  assign port_dead_o = port_dead_q;
  assign dr_o = dr_q;
  assign reason_o = reason_q;
  assign epoch_o = epoch_q;
  assign port_died_o = died_q;

  for (genvar o = 0; o < NumDirs; o++) begin : g_cfg_out
    assign cfg_o[o].valid = pending_q[o];
    assign cfg_o[o].cfg.count = pending_count_q[o];
    assign cfg_o[o].cfg.epoch = epoch_q;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // verilog_format: off
  logic in_reset;
  assign in_reset = !rst_ni;

  restore_is_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) ctrl_i.restore |=> !ctrl_i.restore);

  port_dead_matches :
  assert property (@(posedge clk_i) disable iff (in_reset)
    port_dead_o == {router_dead_o, dead_o | {NumDirs{router_dead_o}}});

  router_dead_is_silent :
  assert property (@(posedge clk_i) disable iff (in_reset)
    router_dead_o |-> dr_o == '0 && !cfg_o[0].valid && !cfg_o[1].valid && !cfg_o[2].valid
        && !cfg_o[3].valid);

  for (genvar d = 0; d < NumDirs; d++) begin : g_assert
    dr_rises_at_restore_only :
    assert property (@(posedge clk_i) disable iff (in_reset)
      dr_o[d] > $past(dr_o[d]) |-> $past(ctrl_i.restore));

    dead_port_has_zero_dr :
    assert property (@(posedge clk_i) disable iff (in_reset) dead_o[d] |-> dr_o[d] == '0);

    reason_matches_dead :
    assert property (@(posedge clk_i) disable iff (in_reset)
      dead_o[d] == (reason_o[d] != DeadNone));

    died_pulse_on_rise :
    assert property (@(posedge clk_i) disable iff (in_reset)
      port_died_o[d] == (dead_o[d] && !$past(dead_o[d])));

    dead_falls_at_restore_only :
    assert property (@(posedge clk_i) disable iff (in_reset)
      $fell(dead_o[d]) |-> $past(ctrl_i.restore));

    sent_only_when_pending :
    assert property (@(posedge clk_i) disable iff (in_reset) cfg_sent_i[d] |-> cfg_o[d].valid);

    if (IsEdge[d]) begin : g_edge
      edge_never_dead :
      assert property (@(posedge clk_i) disable iff (in_reset) !dead_o[d] && dr_o[d] == '0);

      edge_never_sends :
      assert property (@(posedge clk_i) disable iff (in_reset) !cfg_o[d].valid);
    end else begin : g_link
      pending_toward_live_port :
      assert property (@(posedge clk_i) disable iff (in_reset)
        cfg_o[d].valid |-> !dead_o[d] && !router_dead_o);

      // The count leaving d is at most the distance to the edge behind it
      pending_count_in_range :
      assert property (@(posedge clk_i) disable iff (in_reset)
        cfg_o[d].valid |-> cfg_o[d].cfg.count != '0
            && cfg_o[d].cfg.count <= count_t'(EdgeDist[(d+2)%NumDirs]));

      dr_within_edge_distance :
      assert property (@(posedge clk_i) disable iff (in_reset)
        {1'b0, dr_o[d]} <= {1'b0, EdgeDist[d]});
    end
  end
  // verilog_format: on
`endif

endmodule
