// Router output port: credit counters, link encode with heartbeat, config bypass and drain.
module tmw_output_unit
  import tmw_pkg::*;
#(
  // No field of the configuration applies here, the parameter keeps the list uniform
  /* verilator lint_off UNUSEDPARAM */
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  /* verilator lint_on UNUSEDPARAM */
  parameter bit LinkPort = 1'b1,
  parameter port_e Port = PortN
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  flit_bus_t                 xbar_i,
  input  logic                      grant_i,
  input  logic         [   VcW-1:0] grant_vc_i,
  output logic         [NumVcs-1:0] has_credit_o,
  input  cfg_msg_t                  cfg_i,
  output logic                      cfg_sent_o,
  input  dr_set_t                   own_dr_i,
  output link_fwd_t                 fwd_o,
  input  link_bwd_t                 bwd_i,
  output link_mirror_t              mirror_o,
  input  link_mirror_t              mirror_i,
  output dr_set_t                   neighbor_dr_o,
  output flit_bus_t                 local_o,
  input  logic         [NumVcs-1:0] local_credit_i,
  input  logic                      dead_i,
  output logic                      credit_ok_o,
  output logic                      credit_fatal_o,
  output logic                      hb_missed_o,
  output logic                      corrected_o,             // credit word
  output logic                      mirror_corrected_o,
  output logic                      mirror_uncorrectable_o,
  output logic                      drained_o,
  output logic                      vcs_empty_o
);

  localparam logic [CtrlCodeW-1:0] IdleCtrl = {{(CtrlCodeW - CtrlW) {1'b1}}, {CtrlW{1'b0}}};

  typedef logic [CreditW-1:0] count_t;

  // SEND SELECT
  // A granted flit goes first. A pending config flit takes a cycle whose
  // crossbar slot is empty, which the switch allocator guarantees for the
  // cycle after it saw the flit pending.
  logic flit_valid;
  logic discard;
  logic send_flit;
  logic send_cfg;
  logic [NumVcs-1:0] cut_q;

  assign flit_valid = xbar_i.ctrl.valid;
  assign discard = flit_valid && (dead_i || cut_q[xbar_i.ctrl.vc]);
  assign send_flit = flit_valid && !discard;
  assign send_cfg = LinkPort && cfg_i.valid && !flit_valid && !dead_i;
  assign drained_o = discard;
  assign cfg_sent_o = send_cfg;

  // CREDIT RECEIVE
  logic [NumVcs-1:0] returned;  // credits that come back this cycle, by VC
  count_t [NumVcs-1:0] count_q;

  if (LinkPort) begin : g_link
    link_credit_t                 credit_word;
    logic                         credit_corrected;
    logic                         credit_uncorrectable;
    logic                         synced_q;
    logic                         hb_q;
    logic                         halted_q;
    logic                         watching;
    logic                         hb_fresh;
    logic                         credit_ok;
    link_ctrl_t                   tx_ctrl;
    logic         [CtrlCodeW-1:0] ctrl_code;
    logic         [FlitCodeW-1:0] flit_code;
    logic         [CtrlCodeW-1:0] ctrl_code_q;
    logic         [FlitCodeW-1:0] flit_code_q;
    logic                         hb_tx_q;
    link_mirror_t                 mirror_code;
    link_mirror_t                 mirror_code_q;
    dr_set_t                      mirror_dr;
    logic                         mirror_corrected;
    logic                         mirror_uncorrectable;
    dr_set_t                      neighbor_dr_q;
    ctrl_t                        cfg_ctrl;
    flit_t                        cfg_flit;

    // The credit word is decoded in the link cycle, so the counter it feeds
    // is usable by the allocators in the next cycle.
    tmw_secded_dec #(
      .DataW(CreditWordW)
    ) u_credit_dec (
      .code_i         (bwd_i),
      .data_o         (credit_word),
      .corrected_o    (credit_corrected),
      .uncorrectable_o(credit_uncorrectable)
    );

    // HEARTBEAT
    assign watching = !dead_i && !halted_q;
    assign hb_fresh = !synced_q || (credit_word.heartbeat != hb_q);
    assign credit_ok = watching && !credit_uncorrectable && hb_fresh;
    logic credit_in;
    logic credit_overrun;

    assign credit_in = credit_ok && credit_word.valid;
    assign credit_overrun = credit_in && count_q[credit_word.vc] == count_t'(VcDepth);

    always_comb begin
      for (int v = 0; v < NumVcs; v++) begin
        returned[v] = credit_in && !credit_overrun && credit_word.vc == VcW'(v);
      end
    end
    assign credit_ok_o = credit_ok;
    assign credit_fatal_o = (watching && synced_q && (credit_uncorrectable || !hb_fresh))
        || credit_overrun;
    assign hb_missed_o = watching && synced_q && !credit_uncorrectable && !hb_fresh;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        synced_q <= 1'b0;
        hb_q     <= 1'b0;
        halted_q <= 1'b0;
      end else if (dead_i) begin
        synced_q <= 1'b0;
        halted_q <= 1'b0;
      end else begin
        if (credit_ok) begin
          synced_q <= 1'b1;
          hb_q     <= credit_word.heartbeat;
        end
        if (credit_fatal_o) halted_q <= 1'b1;
      end
    end

    // LINK ENCODE
    always_comb begin
      cfg_ctrl = '0;
      cfg_ctrl.valid = 1'b1;
      cfg_ctrl.ftype = FlitConfig;
      cfg_flit = '0;
      cfg_flit.payload[$bits(cfg_flit_t)-1:0] = cfg_i.cfg;
    end

    always_comb begin
      tx_ctrl = '0;
      if (send_flit) begin
        tx_ctrl.ctrl = xbar_i.ctrl;
      end else if (send_cfg) begin
        tx_ctrl.ctrl = cfg_ctrl;
      end
      tx_ctrl.heartbeat = !hb_tx_q;
    end

    tmw_secded_enc #(
      .DataW(CtrlW)
    ) u_ctrl_enc (
      .data_i(tx_ctrl),
      .code_o(ctrl_code)
    );

    tmw_secded_enc #(
      .DataW(FlitW)
    ) u_flit_enc (
      .data_i(send_cfg ? cfg_flit : xbar_i.flit),
      .code_o(flit_code)
    );

    // OUTPUT REGISTER
    // The control register resets to the idle word with heartbeat 0, which
    // the neighbour takes as its reference. A dead port drives all zero.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_code_q <= IdleCtrl;
        hb_tx_q     <= 1'b0;
      end else begin
        ctrl_code_q <= dead_i ? '0 : ctrl_code;
        hb_tx_q     <= !hb_tx_q;
      end
    end

    // The flit register loads only with a flit and needs no reset, because
    // the receiver reads it only under a valid control word.
    always_ff @(posedge clk_i) begin
      if (dead_i) begin
        flit_code_q <= '0;
      end else if (send_flit || send_cfg) begin
        flit_code_q <= flit_code;
      end
    end

    assign fwd_o.ctrl = ctrl_code_q;
    assign fwd_o.flit = flit_code_q;

    // DOMAIN MIRROR
    tmw_secded_enc #(
      .DataW(MirrorW)
    ) u_mirror_enc (
      .data_i(own_dr_i),
      .code_o(mirror_code)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mirror_code_q <= '0;
      end else begin
        mirror_code_q <= dead_i ? '0 : mirror_code;
      end
    end

    assign mirror_o = mirror_code_q;

    tmw_secded_dec #(
      .DataW(MirrorW)
    ) u_mirror_dec (
      .code_i         (mirror_i),
      .data_o         (mirror_dr),
      .corrected_o    (mirror_corrected),
      .uncorrectable_o(mirror_uncorrectable)
    );

    // A lost mirror word keeps the last good value. The reset value is the
    // largest distance, which routes like the fault-free mesh until the
    // neighbour's first word has arrived.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        neighbor_dr_q <= '1;
      end else if (!mirror_uncorrectable) begin
        neighbor_dr_q <= mirror_dr;
      end
    end

    assign neighbor_dr_o = neighbor_dr_q;
    assign corrected_o = watching && !credit_uncorrectable && credit_corrected;
    assign mirror_corrected_o = !dead_i && !mirror_uncorrectable && mirror_corrected;

    // A neighbour whose port dies zeroes its credit and mirror words in the
    // same cycle. The lost credit word then stands for both, so a dead
    // neighbour costs no mirror event.
    assign mirror_uncorrectable_o = watching && synced_q && !credit_fatal_o && mirror_uncorrectable;
    assign local_o = '0;

    logic unused_local;
    assign unused_local = ^local_credit_i;
  end else begin : g_local
    ctrl_t          local_ctrl_q;
    flit_t          local_flit_q;

    // Both NIs of the tile can free a slot in the same cycle
    assign returned = local_credit_i;
    assign credit_ok_o = 1'b0;
    assign credit_fatal_o = 1'b0;
    assign hb_missed_o = 1'b0;
    assign corrected_o = 1'b0;
    assign mirror_corrected_o = 1'b0;
    assign mirror_uncorrectable_o = 1'b0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        local_ctrl_q <= '0;
      end else begin
        local_ctrl_q <= send_flit ? xbar_i.ctrl : '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (send_flit) local_flit_q <= xbar_i.flit;
    end

    assign local_o.ctrl = local_ctrl_q;
    assign local_o.flit = local_flit_q;
    assign fwd_o = '0;
    assign mirror_o = '0;
    assign neighbor_dr_o = '0;

    logic unused_link;
    assign unused_link = ^{own_dr_i, bwd_i, mirror_i, cfg_i};
  end

  if (LinkPort == (Port == PortL)) begin : g_bad_port
    $error("output unit: the local port has no link and every other port has one");
  end

  // CREDIT COUNTERS
  // Counters of a dead link port are held full, so they restart full on
  // revival. The local port counts through a kill and revival, because the
  // NIs keep their flits and return a credit for every one of them, and a
  // flit granted to it while the router is dead needs a credit too. A
  // discarded flit took a credit at its grant and gives it back. The grant
  // comes last in the cycle, so the sums with and without the credit it takes
  // are formed before it, and it only picks one of them.
  logic                hold_full;
  logic   [NumVcs-1:0] taken;
  logic   [NumVcs-1:0] refund;
  count_t [NumVcs-1:0] count_kept;  // next count if no credit is taken
  count_t [NumVcs-1:0] count_less;  // next count if one is taken

  assign hold_full = LinkPort && dead_i;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      taken[v] = grant_i && grant_vc_i == VcW'(v);
      refund[v] = discard && !hold_full && xbar_i.ctrl.vc == VcW'(v);
      count_kept[v] = count_q[v] + count_t'(returned[v]) + count_t'(refund[v]);
      count_less[v] = count_kept[v] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= {NumVcs{count_t'(VcDepth)}};
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        if (hold_full) begin
          count_q[v] <= count_t'(VcDepth);
        end else begin
          count_q[v] <= taken[v] ? count_less[v] : count_kept[v];
        end
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      has_credit_o[v] = hold_full || count_q[v] != '0;
    end
  end

  // OPEN AND CUT PACKETS
  // A packet that is open on an output VC while the port is dead is cut: the
  // far end has closed it with a poisoned tail or never saw its head. The
  // rest of a cut packet is discarded up to its tail, also once the port has
  // revived, so a restore need not wait for the output VCs.
  logic [NumVcs-1:0] open_q;
  logic [NumVcs-1:0] open_d;

  always_comb begin
    open_d = open_q;
    if (flit_valid) begin
      if (is_head(xbar_i.ctrl.ftype) && !is_tail(xbar_i.ctrl.ftype)) begin
        open_d[xbar_i.ctrl.vc] = 1'b1;
      end else if (is_tail(xbar_i.ctrl.ftype) && !is_head(xbar_i.ctrl.ftype)) begin
        open_d[xbar_i.ctrl.vc] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      cut_q  <= '0;
    end else begin
      open_q <= open_d;
      cut_q  <= LinkPort ? open_d & ({NumVcs{dead_i}} | cut_q) : '0;
    end
  end

  always_comb begin
    vcs_empty_o = !grant_i && !flit_valid && open_q == '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (count_q[v] != count_t'(VcDepth)) vcs_empty_o = 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_grant_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> has_credit_o[grant_vc_i]);

  a_body_routing_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flit_valid && !is_head(xbar_i.ctrl.ftype) |-> xbar_i.ctrl.out_port == PortN
        && !xbar_i.ctrl.unreachable && xbar_i.ctrl.route_state == '0);

  a_flit_follows_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_valid |-> $past(
      grant_i
  ) && xbar_i.ctrl.vc == $past(
      grant_vc_i
  ));

  a_grant_gives_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |=> flit_valid);

  a_bypass_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flit_valid |-> !$past(cfg_i.valid));

  a_cfg_sent_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_sent_o |-> cfg_i.valid);

  for (genvar v = 0; v < NumVcs; v++) begin : g_count_checks
    a_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[v] <= count_t'(VcDepth));
  end

  if (LinkPort) begin : g_link_checks
    a_cfg_sent_at_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i.valid && !flit_valid && !dead_i |-> cfg_sent_o);

    a_dead_silent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dead_i |=> fwd_o == '0 && mirror_o == '0);
  end else begin : g_local_checks
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_local_credit_in_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        local_credit_i[v] |-> count_q[v] != count_t'(VcDepth));
    end

    a_no_config_local :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !cfg_i.valid);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
