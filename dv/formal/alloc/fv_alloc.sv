// Proof harness of the VC and switch allocators under the input unit contract.
module fv_alloc
  import tmw_pkg::*;
#(
  // Progress: a front eligible in every cycle is granted within Bound cycles,
  // the bound of the allocator note
  parameter int unsigned Threshold = 0,
  parameter int unsigned Bound = Threshold + 1 + NumPorts * NumVcs
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  vc_front_t [NumPorts-1:0][NumVcs-1:0] front_i,
  input  logic      [NumPorts-1:0][NumVcs-1:0] has_credit_i,   // [output][out vc]
  input  logic      [NumPorts-1:0]             out_dead_i,
  input  logic      [NumPorts-1:0]             cfg_pending_i,
  input  logic      [         7:0]             age_threshold_i,
  output logic      [NumPorts-1:0][NumVcs-1:0] vc_grant_o      // [input][vc], front popped
);

  localparam int unsigned OwnerW = $bits(port_e) + VcW;
  localparam int unsigned WaitW = $clog2(Bound + 1);

  // DESIGN
  logic  [NumPorts-1:0][NumVcs-1:0] vc_ready;
  logic  [NumPorts-1:0]             in_grant;
  logic  [NumPorts-1:0][   VcW-1:0] in_grant_vc;
  logic  [NumPorts-1:0]             out_grant;
  logic  [NumPorts-1:0][   VcW-1:0] out_grant_vc;
  logic  [NumPorts-1:0]             xbar_sel_valid;
  port_e [NumPorts-1:0]             xbar_sel;

  // The switch allocator and every check below see the fronts with the
  // output VC class chosen, the contract binds the fronts as given
  vc_front_t [NumPorts-1:0][NumVcs-1:0] front_chosen;
  logic      [NumPorts-1:0][NumVcs-1:0] out_class;

  // The input units give the port and message class of each front a second
  // time, one-hot
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs/2-1:0] front_dest;

  always_comb begin
    front_dest = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (front_i[p][v].out_port == port_e'(o)) front_dest[p][v][o][front_i[p][v].out_vc[1]] = 1'b1;
        end
      end
    end
  end

  tmw_vc_alloc u_vc_alloc (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .front_i     (front_i),
    .dest_i      (front_dest),
    .has_credit_i(has_credit_i),
    .front_o     (front_chosen),
    .out_class_o (out_class),
    .vc_grant_i  (vc_grant_o),
    .vc_ready_o  (vc_ready)
  );

  tmw_sw_alloc u_sw_alloc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .front_i         (front_chosen),
    .dest_i          (front_dest),
    .has_credit_i    (has_credit_i),
    .out_dead_i      (out_dead_i),
    .cfg_pending_i   (cfg_pending_i),
    .age_threshold_i (age_threshold_i),
    .vc_ready_i      (vc_ready),
    .vc_grant_o      (vc_grant_o),
    .in_grant_o      (in_grant),
    .in_grant_vc_o   (in_grant_vc),
    .out_grant_o     (out_grant),
    .out_grant_vc_o  (out_grant_vc),
    .xbar_sel_valid_o(xbar_sel_valid),
    .xbar_sel_o      (xbar_sel)
  );

  // INPUT UNIT MODEL
  // The packet state an input VC keeps: open between a granted head and its
  // tail, with the output port and VC its head took.
  logic  [NumPorts-1:0][NumVcs-1:0]          open_q;
  port_e [NumPorts-1:0][NumVcs-1:0]          dest_port_q;
  logic  [NumPorts-1:0][NumVcs-1:0][VcW-1:0] dest_vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (vc_grant_o[p][v] && front_chosen[p][v].head && !front_chosen[p][v].tail) open_q[p][v] <= 1'b1;
          if (vc_grant_o[p][v] && front_chosen[p][v].tail && !front_chosen[p][v].head) open_q[p][v] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (vc_grant_o[p][v] && front_chosen[p][v].head) begin
          dest_port_q[p][v] <= front_chosen[p][v].out_port;
          dest_vc_q[p][v]   <= front_chosen[p][v].out_vc;
        end
      end
    end
  end

  // OWNERSHIP SCOREBOARD
  // Output VC owner as the grants tell it: a granted head (not head-tail)
  // takes the VC for its input VC, a granted tail (not head-tail) frees it.
  logic [NumPorts-1:0][NumVcs-1:0]             own_q;
  logic [NumPorts-1:0][NumVcs-1:0][OwnerW-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (vc_grant_o[p][v] && front_chosen[p][v].head && !front_chosen[p][v].tail) begin
            own_q[front_chosen[p][v].out_port][front_chosen[p][v].out_vc] <= 1'b1;
          end
          if (vc_grant_o[p][v] && front_chosen[p][v].tail && !front_chosen[p][v].head) begin
            own_q[front_chosen[p][v].out_port][front_chosen[p][v].out_vc] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (vc_grant_o[p][v] && front_chosen[p][v].head && !front_chosen[p][v].tail) begin
          owner_q[front_chosen[p][v].out_port][front_chosen[p][v].out_vc] <= OwnerW'({p[2:0], v[1:0]});
        end
      end
    end
  end

  // CLASS CHOICE VIEW
  // The two output VCs an early head may take, usable when free and with a
  // credit, and the same of the previous cycle
  logic [NumPorts-1:0][NumVcs-1:0][1:0] usable;
  logic [NumPorts-1:0][NumVcs-1:0][1:0] usable_q;
  logic [NumPorts-1:0][NumVcs-1:0]      early_head;
  logic [NumPorts-1:0][NumVcs-1:0]      choice_ok;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        port_e o;
        o = front_i[p][v].out_port;
        early_head[p][v] = front_i[p][v].valid && front_i[p][v].head && front_i[p][v].early;
        for (int c = 0; c < 2; c++) begin
          usable[p][v][c] = o <= PortL && !own_q[o][{front_i[p][v].out_vc[1], 1'(c)}]
              && has_credit_i[o][{front_i[p][v].out_vc[1], 1'(c)}];
        end
        choice_ok[p][v] = usable[p][v][out_class[p][v]];
      end
    end
  end

  always_ff @(posedge clk_i) usable_q <= usable;

  // EARLY WAIT
  // An early head may be offered a new class in its second cycle at the
  // front. From its third cycle it waits for the VC of the class it was
  // offered in its second.
  logic [NumPorts-1:0][NumVcs-1:0] refused;          // early head not granted
  logic [NumPorts-1:0][NumVcs-1:0] refused_q;        // in the last cycle
  logic [NumPorts-1:0][NumVcs-1:0] refused_twice_q;  // in the last two cycles
  logic [NumPorts-1:0][NumVcs-1:0] wait_class_q;

  assign refused = early_head & ~vc_grant_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q       <= '0;
      refused_twice_q <= '0;
    end else begin
      refused_q       <= refused;
      refused_twice_q <= refused & refused_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (refused[p][v] && refused_q[p][v] && !refused_twice_q[p][v]) begin
          wait_class_q[p][v] <= out_class[p][v];
        end
      end
    end
  end

  // GRANT VIEW
  // Inputs granted toward each output, the last of them and its output VC.
  logic  [NumPorts-1:0][NumPorts-1:0] to_out;        // [output][input]
  port_e [NumPorts-1:0]               win_port;
  logic  [NumPorts-1:0][VcW-1:0]      win_vc;
  logic  [NumPorts-1:0][NumVcs-1:0]   own_ok;        // [input][vc]
  logic  [NumPorts-1:0][NumVcs-1:0]   credit_ok;
  logic  [NumPorts-1:0][NumVcs-1:0]   cfg_ok;
  logic  [NumPorts-1:0][NumVcs-1:0]   eligible;

  always_comb begin
    to_out = '0;
    win_port = {NumPorts{PortN}};
    win_vc = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (vc_grant_o[p][v] && front_chosen[p][v].out_port <= PortL) begin
          to_out[front_chosen[p][v].out_port][p] = 1'b1;
          win_port[front_chosen[p][v].out_port] = port_e'(p);
          win_vc[front_chosen[p][v].out_port] = front_chosen[p][v].out_vc;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        port_e          o;
        logic [VcW-1:0] w;
        logic [VcW-1:0] w_wait;
        o = front_chosen[p][v].out_port;
        w = front_chosen[p][v].out_vc;
        if (front_chosen[p][v].head) begin
          own_ok[p][v] = !own_q[o][w];
        end else begin
          own_ok[p][v] = own_q[o][w] && owner_q[o][w] == OwnerW'({p[2:0], v[1:0]});
        end
        credit_ok[p][v] = out_dead_i[o] || has_credit_i[o][w];
        cfg_ok[p][v] = !cfg_pending_i[o];
        // A head is eligible with its output VC free, a body or tail flit always
        // holds its VC under the contract. An early head refused twice is
        // eligible with the VC it waits for, whatever class the allocator
        // offers it now.
        w_wait = w;
        if (early_head[p][v] && refused_twice_q[p][v]) w_wait[0] = wait_class_q[p][v];
        eligible[p][v] = front_chosen[p][v].valid
            && (!front_chosen[p][v].head || !own_q[o][w_wait])
            && (out_dead_i[o] || has_credit_i[o][w_wait]) && cfg_ok[p][v];
      end
    end
  end

  // PREVIOUS CYCLE
  // started_q is set from the second cycle after reset, when the previous
  // cycle was out of reset.
  logic                                 started_q;
  vc_front_t [NumPorts-1:0][NumVcs-1:0] front_q;
  logic      [NumPorts-1:0][NumVcs-1:0] grant_q;
  logic      [NumPorts-1:0]             out_grant_q;
  port_e     [NumPorts-1:0]             out_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    front_q     <= front_i;
    grant_q     <= vc_grant_o;
    out_grant_q <= out_grant;
    for (int o = 0; o < NumPorts; o++) out_port_q[o] <= win_port[o];
  end

  // PROGRESS COUNTERS
  // Consecutive cycles in which a front was eligible and not granted.
  logic [NumPorts-1:0][NumVcs-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (eligible[p][v] && !vc_grant_o[p][v]) begin
            if (wait_q[p][v] != WaitW'(Bound)) wait_q[p][v] <= wait_q[p][v] + 1'b1;
          end else begin
            wait_q[p][v] <= '0;
          end
        end
      end
    end
  end

  // FAIRNESS COUNTERS
  // A front waits at the top level while it is eligible, raised or sent at
  // level 3 and not granted. others_q counts the grants of its input to other
  // VCs in the current wait, lost_q the cycles in a row in which its input
  // offered it to the output and lost.
  localparam int unsigned OthersW = $clog2(NumVcs + 1);
  localparam int unsigned LostW = $clog2(NumPorts + 1);

  logic [NumPorts-1:0][NumVcs-1:0]              top_wait;
  logic [NumPorts-1:0][NumVcs-1:0]              offer_lost;
  logic [NumPorts-1:0][NumVcs-1:0][OthersW-1:0] others_q;
  logic [NumPorts-1:0][NumVcs-1:0][  LostW-1:0] lost_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        top_wait[p][v] = eligible[p][v] && u_sw_alloc.level[p][v] == QosW'(NumQos - 1)
            && !vc_grant_o[p][v];
        offer_lost[p][v] = top_wait[p][v] && u_sw_alloc.pick[p][v];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q <= '0;
      lost_q   <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!top_wait[p][v]) begin
            others_q[p][v] <= '0;
          end else if (in_grant[p] && others_q[p][v] != OthersW'(NumVcs)) begin
            others_q[p][v] <= others_q[p][v] + 1'b1;
          end
          if (!offer_lost[p][v]) begin
            lost_q[p][v] <= '0;
          end else if (lost_q[p][v] != LostW'(NumPorts)) begin
            lost_q[p][v] <= lost_q[p][v] + 1'b1;
          end
        end
      end
    end
  end

  // Consecutive cycles in which a front waited at the top level, for the
  // progress induction
  logic [NumPorts-1:0][NumVcs-1:0][WaitW-1:0] top_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_waited_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (!top_wait[p][v]) begin
            top_waited_q[p][v] <= '0;
          end else if (top_waited_q[p][v] != WaitW'(Bound)) begin
            top_waited_q[p][v] <= top_waited_q[p][v] + 1'b1;
          end
        end
      end
    end
  end

  // Requesters ahead of a front in the top-level round robin of its input
  // and of its output, read from the pointers of the arbiters. Only the
  // inductions of the fairness and progress proofs need them.
  logic [NumPorts-1:0][  NumVcs-1:0]             in_prio;
  logic [NumPorts-1:0][NumPorts-1:0]             out_prio;
  logic [NumPorts-1:0][  NumVcs-1:0][OthersW-1:0] in_ahead;
  logic [NumPorts-1:0][  NumVcs-1:0][  LostW-1:0] out_ahead;

  for (genvar p = 0; p < NumPorts; p++) begin : g_prio
    assign in_prio[p]  = u_sw_alloc.g_input[p].u_arbiter.prio_q[NumQos-1];
    assign out_prio[p] = u_sw_alloc.g_output[p].u_arbiter.prio_q[NumQos-1];
  end

  function automatic int unsigned ahead(logic [7:0] prio, int unsigned index);
    int unsigned set_below;
    int unsigned set_all;
    set_below = 0;
    set_all = 0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (prio[i]) set_all++;
      if (prio[i] && i < index) set_below++;
    end
    return prio[index] ? set_below : set_all + index - set_below;
  endfunction

  // The VC at the top-level pointer of each input, first in its round robin
  logic [NumPorts-1:0][VcW-1:0] in_first;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      in_first[p] = '0;
      for (int v = NumVcs - 1; v >= 0; v--) begin
        if (in_prio[p][v]) in_first[p] = VcW'(v);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        in_ahead[p][v] = OthersW'(ahead(8'(in_prio[p]), v));
        out_ahead[p][v] = '0;
        if (front_chosen[p][v].out_port <= PortL) begin
          out_ahead[p][v] = LostW'(ahead(8'(out_prio[front_chosen[p][v].out_port]), p));
        end
      end
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  m_reset :
  assume property (@(posedge clk_i) init_q != rst_ni);
`ifdef FV_PROGRESS
  // The progress proof fixes the threshold, since the bound depends on it
  m_threshold :
  assume property (@(posedge clk_i) age_threshold_i == 8'(Threshold));
`endif

  for (genvar p = 0; p < NumPorts; p++) begin : g_env_input
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      m_port_legal :
      assume property (@(posedge clk_i) !front_i[p][v].valid || front_i[p][v].out_port <= PortL);
      m_front_stable :
      assume property (@(posedge clk_i) !started_q || !front_q[p][v].valid || grant_q[p][v]
          || (front_i[p][v].valid && front_i[p][v] == front_q[p][v]));
      m_head_closed :
      assume property (@(posedge clk_i) !rst_ni || !front_i[p][v].valid || !front_i[p][v].head
          || !open_q[p][v]);
      m_body_open :
      assume property (@(posedge clk_i) !rst_ni || !front_i[p][v].valid || front_i[p][v].head
          || (open_q[p][v] && front_i[p][v].out_port == dest_port_q[p][v]
              && front_i[p][v].out_vc[1] == dest_vc_q[p][v][1]));
      // Only a class-0 head toward N, S or W may switch early
      m_early :
      assume property (@(posedge clk_i) !rst_ni || !early_head[p][v]
          || (!front_i[p][v].out_vc[0] && front_i[p][v].out_port inside {PortN, PortS, PortW}));
    end
  end

`ifdef FV_PROGRESS
  // PROGRESS
  // With FV_REACH the bound is shown to be reached: the last VC of the local
  // input, last in both round robins after reset, waits Bound - 1 cycles.
  for (genvar p = 0; p < NumPorts; p++) begin : g_prop_progress
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
`ifdef FV_REACH
      if (p == NumPorts - 1 && v == NumVcs - 1) begin : g_reach
        c_longest_wait :
        cover property (@(posedge clk_i) rst_ni && wait_q[p][v] == WaitW'(Bound - 1));
      end
`else
      a_progress :
      assert property (@(posedge clk_i) !rst_ni || wait_q[p][v] < WaitW'(Bound));
`endif

      // Invariants of the induction, the steps of the bound in the
      // allocator note. A front that waited more than the threshold is
      // raised, and every later cycle of its wait is at the top level. At the top level each
      // VC ahead of it at its input costs at most NumPorts cycles, and the
      // first of them has used up its losses so far at its output.
      a_wait_raised :
      assert property (@(posedge clk_i) !rst_ni || 32'(wait_q[p][v]) <= Threshold
          || (u_sw_alloc.aged_q[p][v]
              && 32'(wait_q[p][v]) <= 32'(top_waited_q[p][v]) + Threshold + 1));
      a_age_wait :
      assert property (@(posedge clk_i) !rst_ni
          || 32'(u_sw_alloc.age_q[p][v]) >= 32'(wait_q[p][v]));
      a_top_budget :
      assert property (@(posedge clk_i) !rst_ni
          || 32'(top_waited_q[p][v]) <= NumPorts * (NumVcs - 1 - 32'(in_ahead[p][v]))
              + 32'(lost_q[p][in_first[p]]));
      a_fair_output_sum :
      assert property (@(posedge clk_i) !rst_ni || lost_q[p][v] == '0
          || 32'(lost_q[p][v]) + 32'(out_ahead[p][v]) <= NumPorts - 1);
    end
  end
`else
`ifdef FV_FAIRNESS
  // FAIRNESS
  // The bound of the round robin in grants: a waiting front lets at most the
  // other three VCs of its input go first, and once offered it loses at most
  // one grant to each other input. The two sums are invariants that close
  // the induction.
  for (genvar p = 0; p < NumPorts; p++) begin : g_prop_fairness
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_fair_input :
      assert property (@(posedge clk_i) !rst_ni || !top_wait[p][v] || !in_grant[p]
          || others_q[p][v] < OthersW'(NumVcs - 1));
      a_fair_output :
      assert property (@(posedge clk_i) !rst_ni || !offer_lost[p][v]
          || lost_q[p][v] < LostW'(NumPorts - 1));
      a_fair_input_sum :
      assert property (@(posedge clk_i) !rst_ni
          || 32'(others_q[p][v]) + 32'(in_ahead[p][v]) <= NumVcs - 1);
      a_fair_output_sum :
      assert property (@(posedge clk_i) !rst_ni || lost_q[p][v] == '0
          || 32'(lost_q[p][v]) + 32'(out_ahead[p][v]) <= NumPorts - 1);
    end
  end
`else
  // PROPERTIES
  for (genvar p = 0; p < NumPorts; p++) begin : g_prop_input
    a_one_per_input :
    assert property (@(posedge clk_i) !rst_ni || ((vc_grant_o[p] & (vc_grant_o[p] - 1'b1)) == '0
        && in_grant[p] == (vc_grant_o[p] != '0)
        && (!in_grant[p] || vc_grant_o[p][in_grant_vc[p]])));

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_grant_valid :
      assert property (@(posedge clk_i) !rst_ni || !vc_grant_o[p][v] || front_chosen[p][v].valid);
      a_exclusive :
      assert property (@(posedge clk_i) !rst_ni || !vc_grant_o[p][v] || own_ok[p][v]);
      a_credit :
      assert property (@(posedge clk_i) !rst_ni || !vc_grant_o[p][v] || credit_ok[p][v]);
      a_cfg_bypass :
      assert property (@(posedge clk_i) !rst_ni || !vc_grant_o[p][v] || cfg_ok[p][v]);
      // A head that may not switch keeps its VC. An early head that waited
      // through a cycle in which its two VCs did not change is offered a
      // usable one.
      a_head_class :
      assert property (@(posedge clk_i) !rst_ni || !front_i[p][v].valid || !front_i[p][v].head
          || front_i[p][v].early || front_chosen[p][v].out_vc == front_i[p][v].out_vc);
      a_choice_usable :
      assert property (@(posedge clk_i) !started_q || !early_head[p][v] || grant_q[p][v]
          || !front_q[p][v].valid || refused_twice_q[p][v] || usable[p][v] != usable_q[p][v]
          || usable[p][v] == '0 || choice_ok[p][v]);
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_prop_output
    a_one_per_output :
    assert property (@(posedge clk_i) !rst_ni || ((to_out[o] & (to_out[o] - 1'b1)) == '0
        && out_grant[o] == (to_out[o] != '0)
        && (!out_grant[o] || out_grant_vc[o] == win_vc[o])));
    a_no_data_on_cfg :
    assert property (@(posedge clk_i) !rst_ni || !cfg_pending_i[o] || !out_grant[o]);
    a_xbar_select :
    assert property (@(posedge clk_i) !started_q || (xbar_sel_valid[o] == out_grant_q[o]
        && (!xbar_sel_valid[o] || xbar_sel[o] == out_port_q[o])));
  end
`endif
`endif

  // Invariants that tie the ownership flops to the grant history and fix the
  // form of the arbiter pointers, proved as well and needed by induction
  for (genvar p = 0; p < NumPorts; p++) begin : g_prop_pointer
    a_in_prio_above :
    assert property (@(posedge clk_i) !rst_ni || ((in_prio[p] << 1) & ~in_prio[p]) == '0);
    a_out_prio_above :
    assert property (@(posedge clk_i) !rst_ni || ((out_prio[p] << 1) & ~out_prio[p]) == '0);
  end

  a_busy_owned :
  assert property (@(posedge clk_i) !rst_ni || u_vc_alloc.busy_q == own_q);
  a_held_open :
  assert property (@(posedge clk_i) !rst_ni || u_vc_alloc.held_q == open_q);

  for (genvar p = 0; p < NumPorts; p++) begin : g_inv_class
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_held_class :
      assert property (@(posedge clk_i) !rst_ni || !open_q[p][v]
          || u_vc_alloc.held_class_q[p][v] == dest_vc_q[p][v][0]);
      // An early head refused twice is offered the class it waits for
      a_choice_kept :
      assert property (@(posedge clk_i) !rst_ni || !early_head[p][v] || !refused_twice_q[p][v]
          || out_class[p][v] == wait_class_q[p][v]);
    end
  end

  a_refused_tracked :
  assert property (@(posedge clk_i) !rst_ni || u_vc_alloc.refused_q == refused_q);

  for (genvar p = 0; p < NumPorts; p++) begin : g_inv_input
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_open_owns :
      assert property (@(posedge clk_i) !rst_ni || !open_q[p][v]
          || (dest_port_q[p][v] <= PortL && own_q[dest_port_q[p][v]][dest_vc_q[p][v]]
              && owner_q[dest_port_q[p][v]][dest_vc_q[p][v]] == OwnerW'({p[2:0], v[1:0]})));
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_inv_output
    for (genvar w = 0; w < NumVcs; w++) begin : g_vc
      a_owner_open :
      assert property (@(posedge clk_i) !rst_ni || !own_q[o][w]
          || (owner_q[o][w][VcW+:3] < 3'(NumPorts)
              && open_q[owner_q[o][w][VcW+:3]][owner_q[o][w][VcW-1:0]]
              && dest_port_q[owner_q[o][w][VcW+:3]][owner_q[o][w][VcW-1:0]] == port_e'(o)
              && dest_vc_q[owner_q[o][w][VcW+:3]][owner_q[o][w][VcW-1:0]] == VcW'(w)));
    end
  end
`else
  // ENVIRONMENT
  for (genvar p = 0; p < NumPorts; p++) begin : g_env_input
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      m_port_legal :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid |-> front_i[p][v].out_port inside {PortN, PortE, PortS, PortW, PortL});
      m_front_stable :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && !vc_grant_o[p][v] |=> front_i[p][v].valid
            && $stable(front_i[p][v]));
      m_head_closed :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && front_i[p][v].head |-> !open_q[p][v]);
      m_body_open :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && !front_i[p][v].head |-> open_q[p][v]
            && front_i[p][v].out_port == dest_port_q[p][v]
            && front_i[p][v].out_vc[1] == dest_vc_q[p][v][1]);
      m_early :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
        early_head[p][v] |-> !front_i[p][v].out_vc[0]
            && front_i[p][v].out_port inside {PortN, PortS, PortW});
    end
  end

  // PROPERTIES
  for (genvar p = 0; p < NumPorts; p++) begin : g_prop_input
    a_one_per_input :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(vc_grant_o[p]) && in_grant[p] == (vc_grant_o[p] != '0));
    a_in_grant_vc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_grant[p] |-> vc_grant_o[p][in_grant_vc[p]]);

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_grant_valid :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_grant_o[p][v] |-> front_chosen[p][v].valid);
      a_exclusive_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_grant_o[p][v] && front_chosen[p][v].head
            |-> !own_q[front_chosen[p][v].out_port][front_chosen[p][v].out_vc]);
      a_exclusive_body :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_grant_o[p][v] && !front_chosen[p][v].head
            |-> own_q[front_chosen[p][v].out_port][front_chosen[p][v].out_vc]
            && owner_q[front_chosen[p][v].out_port][front_chosen[p][v].out_vc] == OwnerW'({p[2:0], v[1:0]}));
      a_credit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_grant_o[p][v] |-> out_dead_i[front_chosen[p][v].out_port]
            || has_credit_i[front_chosen[p][v].out_port][front_chosen[p][v].out_vc]);
      a_cfg_bypass :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_grant_o[p][v] |-> !cfg_pending_i[front_chosen[p][v].out_port]);
      a_head_class :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && front_i[p][v].head && !front_i[p][v].early
            |-> front_chosen[p][v].out_vc == front_i[p][v].out_vc);
      a_choice_usable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !refused[p][v] ##1 refused[p][v] ##1 early_head[p][v] && usable[p][v] != '0
            && usable[p][v] == $past(usable[p][v]) |-> choice_ok[p][v]);
      a_progress :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (eligible[p][v] && !vc_grant_o[p][v]) [* Bound - 1] ##1 eligible[p][v]
            |-> vc_grant_o[p][v]);
      a_fair_input :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        top_wait[p][v] && in_grant[p] |-> others_q[p][v] < OthersW'(NumVcs - 1));
      a_fair_output :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_lost[p][v] [* NumPorts - 1] |=> !offer_lost[p][v]);
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_prop_output
    a_one_per_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(to_out[o]) && out_grant[o] == (to_out[o] != '0));
    a_out_grant_vc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_grant[o] |-> out_grant_vc[o] == win_vc[o]);
    a_no_data_on_cfg :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_pending_i[o] |-> !out_grant[o]);
    a_xbar_select :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_grant[o] |=> xbar_sel_valid[o] && xbar_sel[o] == $past(win_port[o]));
    a_xbar_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !out_grant[o] |=> !xbar_sel_valid[o]);
  end

  // Invariants that tie the ownership flops to the grant history.
  a_busy_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_vc_alloc.busy_q == own_q);
  a_held_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_vc_alloc.held_q == open_q);

  for (genvar p = 0; p < NumPorts; p++) begin : g_inv_class
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_held_class :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q[p][v] |-> u_vc_alloc.held_class_q[p][v] == dest_vc_q[p][v][0]);
      a_choice_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        early_head[p][v] && refused_twice_q[p][v] |-> out_class[p][v] == wait_class_q[p][v]);
    end
  end

  a_refused_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_vc_alloc.refused_q == refused_q);

  for (genvar p = 0; p < NumPorts; p++) begin : g_inv_input
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_open_owns :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q[p][v] |-> dest_port_q[p][v] inside {PortN, PortE, PortS, PortW, PortL}
            && own_q[dest_port_q[p][v]][dest_vc_q[p][v]]
            && owner_q[dest_port_q[p][v]][dest_vc_q[p][v]] == OwnerW'({p[2:0], v[1:0]}));
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_inv_output
    for (genvar w = 0; w < NumVcs; w++) begin : g_vc
      a_owner_open :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        own_q[o][w] |-> owner_q[o][w][VcW+:3] < 3'(NumPorts)
            && open_q[owner_q[o][w][VcW+:3]][owner_q[o][w][VcW-1:0]]
            && dest_port_q[owner_q[o][w][VcW+:3]][owner_q[o][w][VcW-1:0]] == port_e'(o)
            && dest_vc_q[owner_q[o][w][VcW+:3]][owner_q[o][w][VcW-1:0]] == VcW'(w));
    end
  end
`endif

endmodule
