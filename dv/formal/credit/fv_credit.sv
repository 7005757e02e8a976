// Proof harness of one output port's credit accounting against a model receiver.
module fv_credit
  import tmw_pkg::*;
#(
  parameter bit LinkPort = 1'b1  // a mesh link, or the local port toward the NIs
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   grant_i,
  input  logic [      VcW-1:0]   grant_vc_i,
  input  flit_type_e             ftype_i,      // type of the granted flit
  input  logic                   cfg_valid_i,
  input  logic [     NumVcs-1:0] ret_i,        // the receiver frees a slot of these VCs
  input  logic [CreditCodeW-1:0] flip_i,       // error on the credit wire of a link
  input  logic                   dead_i,
  output logic [     NumVcs-1:0] has_credit_o,
  output logic [     NumVcs-1:0] occupied_o    // the receiver holds a flit of these VCs
);

  typedef logic [CreditW-1:0] count_t;

  localparam port_e Port = LinkPort ? PortE : PortL;

  // CROSSBAR
  // The granted flit reaches the output unit in the next cycle.
  logic           grant_q;
  logic [VcW-1:0] grant_vc_q;
  flit_type_e     ftype_q;
  flit_bus_t      xbar;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    grant_vc_q <= grant_vc_i;
    ftype_q    <= ftype_i;
  end

  always_comb begin
    xbar = '0;
    xbar.ctrl.valid = grant_q;
    xbar.ctrl.vc = grant_vc_q;
    xbar.ctrl.ftype = ftype_q;
  end

  // PACKET ORDER OF THE GRANTS
  // The switch allocator grants data flits of an output VC in packet order.
  logic [NumVcs-1:0] grant_open_q;
  logic              grant_in_order;

  assign grant_in_order = !grant_i
      || (ftype_i inside {FlitBody, FlitHead, FlitTail, FlitHeadTail}
          && is_head(ftype_i) != grant_open_q[grant_vc_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_open_q <= '0;
    end else if (grant_i) begin
      grant_open_q[grant_vc_i] <= !is_tail(ftype_i);
    end
  end

  // CUT PACKETS
  // A packet open on a VC while the port is dead is cut, and on a link the
  // rest of it up to its tail is dropped, also after a revival. Nothing is
  // sent while the port is dead.
  logic [NumVcs-1:0] open_q;
  logic [NumVcs-1:0] open_next;
  logic [NumVcs-1:0] cut_q;
  logic              dropped;

  always_comb begin
    open_next = open_q;
    if (xbar.ctrl.valid && is_head(xbar.ctrl.ftype) != is_tail(xbar.ctrl.ftype)) begin
      open_next[xbar.ctrl.vc] = is_head(xbar.ctrl.ftype);
    end
  end

  assign dropped = dead_i || (LinkPort && cut_q[xbar.ctrl.vc]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      cut_q  <= '0;
    end else begin
      open_q <= open_next;
      for (int v = 0; v < NumVcs; v++) begin
        if (!open_next[v]) cut_q[v] <= 1'b0;
        else if (dead_i) cut_q[v] <= 1'b1;
      end
    end
  end

  // RECEIVER MODEL
  // One buffer of VcDepth slots per VC. A flit takes a slot when the output
  // unit sends it. Freed slots go back through a register: on a link as one
  // credit word a cycle with a heartbeat that toggles in every cycle, on the
  // local port as one pulse per VC. The receiver goes on freeing slots while
  // the port is dead, as the far end drains its buffers. A flit at the port
  // is counted between grant and send, sent or dropped, because a dropped
  // flit gives its credit back one cycle later. A dead link holds its
  // counters full, so there only a flit at a live port is counted.
  count_t [NumVcs-1:0]    occ_q;
  logic   [NumVcs-1:0]    at_port;
  logic   [NumVcs-1:0]    arrive;
  link_credit_t           word_q;
  logic                   rx_hb_q;
  logic   [NumVcs-1:0]    local_q;
  logic [CreditCodeW-1:0] word_code;
  link_bwd_t              bwd;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      at_port[v] = xbar.ctrl.valid && !(LinkPort && dead_i) && xbar.ctrl.vc == VcW'(v);
      arrive[v] = at_port[v] && !dropped;
      occupied_o[v] = occ_q[v] != '0;
    end
  end

  // A link receiver sees every packet whole: a head on a closed VC, the rest
  // on an open one. The far end closes its open packets while the port is
  // dead. The NIs behind the local port deal with a cut packet themselves.
  logic [NumVcs-1:0] rx_open_q;
  logic              rx_order_ok;

  assign rx_order_ok = !LinkPort || !(|arrive)
      || (is_head(xbar.ctrl.ftype) != rx_open_q[xbar.ctrl.vc]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_open_q <= '0;
    end else if (dead_i) begin
      rx_open_q <= '0;
    end else if (|arrive) begin
      rx_open_q[xbar.ctrl.vc] <= !is_tail(xbar.ctrl.ftype);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q   <= '0;
      word_q  <= '0;
      rx_hb_q <= 1'b0;
      local_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        occ_q[v] <= occ_q[v] + count_t'(arrive[v]) - count_t'(ret_i[v]);
      end
      word_q.valid <= ret_i != '0;
      word_q.vc <= '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (ret_i[v]) word_q.vc <= VcW'(v);
      end
      word_q.heartbeat <= !rx_hb_q;
      rx_hb_q <= !rx_hb_q;
      local_q <= ret_i;
    end
  end

  tmw_secded_enc #(
    .DataW(CreditWordW)
  ) u_enc (
    .data_i(word_q),
    .code_o(word_code)
  );

  assign bwd = word_code ^ flip_i;

  // DESIGN
  cfg_msg_t    cfg;
  logic        credit_ok;
  logic        credit_fatal;
  link_fwd_t   fwd;
  flit_bus_t   local_flit;

  always_comb begin
    cfg = '0;
    cfg.valid = cfg_valid_i;
  end

  // Outputs toward the link, the mirror and the error manager have no part
  // in the credit count.
  /* verilator lint_off PINCONNECTEMPTY */
  tmw_output_unit #(
    .LinkPort(LinkPort),
    .Port    (Port)
  ) u_out (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .xbar_i                (xbar),
    .grant_i               (grant_i),
    .grant_vc_i            (grant_vc_i),
    .has_credit_o          (has_credit_o),
    .cfg_i                 (cfg),
    .cfg_sent_o            (),
    .own_dr_i              ('0),
    .fwd_o                 (fwd),
    .bwd_i                 (bwd),
    .mirror_o              (),
    .mirror_i              ('0),
    .neighbor_dr_o         (),
    .local_o               (local_flit),
    .local_credit_i        (local_q),
    .dead_i                (dead_i),
    .credit_ok_o           (credit_ok),
    .credit_fatal_o        (credit_fatal),
    .corrected_o           (),
    .hb_missed_o           (),
    .mirror_corrected_o    (),
    .mirror_uncorrectable_o(),
    .drained_o             (),
    .vcs_empty_o           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SENT FLITS
  // The port sends, one cycle later, exactly the flits the receiver model
  // takes. A port dead in the cycle before is checked as silent instead.
  link_ctrl_t fwd_ctrl;
  logic       fwd_uncorrectable;
  logic       sent;
  logic       arrive_q;

  tmw_secded_dec #(
    .DataW(CtrlW)
  ) u_fwd_dec (
    .code_i         (fwd.ctrl),
    .data_o         (fwd_ctrl),
    .corrected_o    (),
    .uncorrectable_o(fwd_uncorrectable)
  );

  assign sent = LinkPort ? !fwd_uncorrectable && fwd_ctrl.ctrl.valid
                           && fwd_ctrl.ctrl.ftype != FlitConfig
                         : local_flit.ctrl.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= |arrive;
    end
  end

  // ACCOUNTING
  // Every slot of a VC is a credit at the sender, a flit between grant and
  // send, a flit in the receiver, or a credit on its way back.
  // The sum is two bits wider than a count, so it cannot wrap.
  typedef logic [CreditW+1:0] sum_t;

  sum_t [NumVcs-1:0] total;
  logic              words_ok;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      total[v] = sum_t'(u_out.count_q[v]) + sum_t'(at_port[v]) + sum_t'(occ_q[v]);
      if (LinkPort) begin
        total[v] += sum_t'(word_q.valid && word_q.vc == VcW'(v));
      end else begin
        total[v] += sum_t'(local_q[v]);
      end
    end
  end

  // Every credit word of a live link is taken and none trips the fatal check.
  assign words_ok = !LinkPort || dead_i || (credit_ok && !credit_fatal);

  // DEATH AND REVIVAL
  // The fault manager revives a link port in the cycle after a restore that
  // found the receiver empty, and the router grants nothing to the port in
  // that restore cycle. Open packets on the output VCs are allowed. A credit
  // still on its way back in that cycle reaches the port while it is dead
  // and is dropped. The local port revives with the router, whatever the
  // NIs hold and in whatever cycle.
  logic dead_q;
  logic revive_ok;
  logic revive_ok_q;
  logic silent;

  assign revive_ok = !LinkPort || (occ_q == '0 && !grant_i);
  assign silent = LinkPort ? fwd == '0 : !local_flit.ctrl.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q      <= 1'b0;
      revive_ok_q <= 1'b0;
    end else begin
      dead_q      <= dead_i;
      revive_ok_q <= revive_ok;
    end
  end

  // A port that died with credits out and came back, for the cover
  logic died_owing_q;
  logic back_q;
  logic revived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      died_owing_q <= 1'b0;
      back_q <= 1'b0;
      revived_q <= 1'b0;
    end else begin
      if (!dead_i && dead_q) revived_q <= 1'b1;
      if (dead_i && !dead_q && u_out.count_q != {NumVcs{count_t'(VcDepth)}} && occ_q != '0) begin
        died_owing_q <= 1'b1;
      end
      if (!dead_i && dead_q && died_owing_q) back_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only. The switch allocator grants only with a
  // credit and never beside a pending config flit, and the local port has
  // no config flit. The receiver frees only slots it holds, one a cycle on a
  // link, and the wire flips at most one bit of a word.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  m_reset :
  assume property (@(posedge clk_i) init_q != rst_ni);
  m_grant_credit :
  assume property (@(posedge clk_i) !grant_i || has_credit_o[grant_vc_i]);
  m_grant_no_cfg :
  assume property (@(posedge clk_i) !grant_i || !cfg_valid_i);
  m_cfg_link :
  assume property (@(posedge clk_i) LinkPort || !cfg_valid_i);
  m_ret_held :
  assume property (@(posedge clk_i) (ret_i & ~occupied_o) == '0);
  m_ret_one :
  assume property (@(posedge clk_i) !LinkPort || (ret_i & (ret_i - 1'b1)) == '0);
  m_one_flip :
  assume property (@(posedge clk_i) (flip_i & (flip_i - 1'b1)) == '0);
  m_revive :
  assume property (@(posedge clk_i) !rst_ni || !dead_q || dead_i || revive_ok_q);
  m_grant_order :
  assume property (@(posedge clk_i) !rst_ni || grant_in_order);

  // PROPERTIES
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    a_count_range :
    assert property (@(posedge clk_i) !rst_ni || u_out.count_q[v] <= count_t'(VcDepth));
    a_rx_no_overflow :
    assert property (@(posedge clk_i) !rst_ni || occ_q[v] <= count_t'(VcDepth));
    a_conserved :
    assert property (@(posedge clk_i) !rst_ni || (LinkPort && dead_i) || total[v] == sum_t'(VcDepth));
    a_dead_full :
    assert property (@(posedge clk_i)
      !rst_ni || !LinkPort || !dead_q || u_out.count_q[v] == count_t'(VcDepth));
  end

  a_dead_credit :
  assert property (@(posedge clk_i) !rst_ni || !LinkPort || !dead_i || has_credit_o == '1);
  a_dead_silent :
  assert property (@(posedge clk_i) !rst_ni || !dead_q || silent);
  a_words_taken :
  assert property (@(posedge clk_i) !rst_ni || words_ok);
  a_rx_order :
  assert property (@(posedge clk_i) !rst_ni || rx_order_ok);
  a_open_as_modelled :
  assert property (@(posedge clk_i) !rst_ni || u_out.open_q == open_q);
  a_cut_as_modelled :
  assert property (@(posedge clk_i) !rst_ni || !LinkPort || u_out.cut_q == cut_q);
  a_rx_open :
  assert property (@(posedge clk_i) !rst_ni || !LinkPort || rx_open_q == (open_q & ~cut_q));
  a_grant_open :
  assert property (@(posedge clk_i) !rst_ni || grant_open_q == open_next);
  a_sent_as_modelled :
  assert property (@(posedge clk_i) !rst_ni || dead_q || sent == arrive_q);

  c_back_in_use :
  cover property (@(posedge clk_i) rst_ni && back_q && !dead_i && occ_q != '0);
  if (LinkPort) begin : g_cut_cover
    c_cut_after_revival :
    cover property (@(posedge clk_i) rst_ni && revived_q && (at_port & ~arrive) != '0);
  end else begin : g_local_cover
    c_revive_holding :
    cover property (@(posedge clk_i) rst_ni && dead_q && !dead_i && occ_q != '0);
  end
`else
  // ENVIRONMENT
  m_grant_credit :
  assume property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> has_credit_o[grant_vc_i]);
  m_grant_no_cfg :
  assume property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> !cfg_valid_i);
  m_cfg_link :
  assume property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i |-> LinkPort);
  m_ret_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (ret_i & ~occupied_o) == '0);
  m_ret_one :
  assume property (@(posedge clk_i) disable iff (!rst_ni) LinkPort |-> $onehot0(ret_i));
  m_one_flip :
  assume property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(flip_i));
  m_revive :
  assume property (@(posedge clk_i) disable iff (!rst_ni) dead_i ##1 !dead_i |-> $past(revive_ok));
  m_grant_order :
  assume property (@(posedge clk_i) disable iff (!rst_ni) grant_in_order);

  // PROPERTIES
  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_out.count_q[v] <= count_t'(VcDepth));
    a_rx_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive[v] |-> occ_q[v] < count_t'(VcDepth) || ret_i[v]);
    a_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(LinkPort && dead_i) |-> total[v] == sum_t'(VcDepth));
    a_dead_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      LinkPort && dead_i |=> u_out.count_q[v] == count_t'(VcDepth));
  end

  a_dead_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) LinkPort && dead_i |-> has_credit_o == '1);
  a_dead_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dead_i |=> silent);

  a_words_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words_ok);
  a_rx_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_order_ok);
  a_sent_as_modelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dead_q |-> sent == arrive_q);
`endif

endmodule
