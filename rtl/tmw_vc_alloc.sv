// Output VC ownership and class choice: a head takes its output VC when it wins the switch, its tail gives it back.
module tmw_vc_alloc
  import tmw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  vc_front_t [NumPorts-1:0][NumVcs-1:0] front_i,      // as the input units give them
  // [input][vc][output][message class], the port and out_vc[1] of each front, one-hot
  input  logic      [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs/2-1:0] dest_i,
  input  logic      [NumPorts-1:0][NumVcs-1:0] has_credit_i, // [output][out vc]
  output vc_front_t [NumPorts-1:0][NumVcs-1:0] front_o,      // with the output VC chosen
  output logic      [NumPorts-1:0][NumVcs-1:0] out_class_o,  // [input][vc] class of front_o
  input  logic      [NumPorts-1:0][NumVcs-1:0] vc_grant_i,   // [input][vc], from tmw_sw_alloc
  output logic      [NumPorts-1:0][NumVcs-1:0] vc_ready_o    // [input][vc], to tmw_sw_alloc
);

  localparam int unsigned MsgClasses = NumVcs / 2;

  // OWNERSHIP STATE
  logic [NumPorts-1:0][NumVcs-1:0] busy_q;        // [output][out vc] owned by a packet
  logic [NumPorts-1:0][NumVcs-1:0] held_q;        // [input][vc] its packet owns an output VC
  logic [NumPorts-1:0][NumVcs-1:0] held_class_q;  // [input][vc] class of that output VC
  logic [NumPorts-1:0][NumVcs-1:0] choice_q;      // [input][vc] class offered to an early head
  logic [NumPorts-1:0][NumVcs-1:0] refused_q;     // [input][vc] early head refused last cycle

  // CLASS CHOICE
  // An early head may take either output VC of its message class. The choice
  // comes from a flop, set from the VC state of the previous cycle, so it adds
  // only a select in front of the allocators. A stale choice costs the head a
  // cycle and never a wrong VC. Class 1 goes first, because class 0 also
  // carries every packet that may not switch.
  //
  // A head that is refused in its first cycle gets the choice made from its
  // own two VCs in that cycle, and keeps it from then on until it is granted.
  // A choice that kept following the VCs would stay one cycle behind them
  // when they swap state every cycle, and the head would wait without a
  // bound. Frozen, it waits for one VC like any other head.
  //
  // An empty VC keeps its choice, because its front fields are not reset and
  // would load an unknown class in the first cycles after reset.
  logic [NumPorts-1:0][NumVcs-1:0] usable;  // [output][out vc] free with a credit
  logic [NumPorts-1:0][NumVcs-1:0] choice_next;

  assign usable = ~busy_q & has_credit_i;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic [MsgClasses-1:0] class_usable;
        choice_next[p][v] = choice_q[p][v];
        class_usable = '0;
        for (int o = 0; o < NumPorts; o++) begin
          if (front_i[p][v].out_port == port_e'(o)) begin
            class_usable[0] = usable[o][{front_i[p][v].out_vc[1], 1'b0}];
            class_usable[1] = usable[o][{front_i[p][v].out_vc[1], 1'b1}];
          end
        end
        if (refused_q[p][v] || !front_i[p][v].valid) begin
          choice_next[p][v] = choice_q[p][v];
        end else if (class_usable[1]) begin
          choice_next[p][v] = 1'b1;
        end else if (class_usable[0]) begin
          choice_next[p][v] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q  <= '1;
      refused_q <= '0;
    end else begin
      choice_q <= choice_next;
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          refused_q[p][v] <= front_i[p][v].valid && front_i[p][v].head && front_i[p][v].early
              && !vc_grant_i[p][v];
        end
      end
    end
  end

  // A head takes its own class or the choice, a body or tail flit the class its head took
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (!front_i[p][v].head) begin
          out_class_o[p][v] = held_class_q[p][v];
        end else if (front_i[p][v].early) begin
          out_class_o[p][v] = choice_q[p][v];
        end else begin
          out_class_o[p][v] = front_i[p][v].out_vc[0];
        end
        front_o[p][v] = front_i[p][v];
        front_o[p][v].out_vc = {front_i[p][v].out_vc[1], out_class_o[p][v]};
      end
    end
  end

  // DESTINATION DECODE
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs-1:0] dest;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int o = 0; o < NumPorts; o++) begin
          for (int w = 0; w < NumVcs; w++) begin
            dest[p][v][o][w] = front_i[p][v].out_port == port_e'(o)
                && front_o[p][v].out_vc == VcW'(w);
          end
        end
      end
    end
  end

  // READY
  // A head needs a free output VC, a body or tail flit needs the one its packet holds.
  // The answer is formed for both classes from flops, and the class, which
  // passes two selects of its own, picks last.
  // Every OR over ports or input VCs in this module is a reduction of a
  // vector, which synthesis builds as a tree; an OR accumulated in a loop
  // became a chain of one gate per term.
  logic [NumPorts-1:0][NumVcs-1:0][MsgClasses-1:0] ready_by_class;
  // [input][vc][class][output][message class]: an output VC the head would take is owned
  logic [NumPorts-1:0][NumVcs-1:0][MsgClasses-1:0][NumPorts-1:0][MsgClasses-1:0] owned;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int c = 0; c < MsgClasses; c++) begin
          for (int o = 0; o < NumPorts; o++) begin
            for (int m = 0; m < MsgClasses; m++) begin
              owned[p][v][c][o][m] = dest_i[p][v][o][m] && busy_q[o][2*m+c];
            end
          end
          ready_by_class[p][v][c] = front_i[p][v].head ? owned[p][v][c] == '0 : held_q[p][v];
        end
        vc_ready_o[p][v] = ready_by_class[p][v][out_class_o[p][v]];
      end
    end
  end

  // OPEN AND CLOSE
  // A head-tail flit owns its output VC for its own cycle only and leaves no state.
  logic [NumPorts-1:0][NumVcs-1:0] opens;
  logic [NumPorts-1:0][NumVcs-1:0] closes;
  logic [NumPorts-1:0][NumVcs-1:0] busy_set;
  logic [NumPorts-1:0][NumVcs-1:0] busy_clear;

  // The grants come last in the cycle, so each output VC is set and cleared
  // by one reduction over the input VCs.
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs-1:0] set_by;  // [output][out vc][input][vc]
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs-1:0] clear_by;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        opens[p][v]  = vc_grant_i[p][v] && front_i[p][v].head && !front_i[p][v].tail;
        closes[p][v] = vc_grant_i[p][v] && front_i[p][v].tail && !front_i[p][v].head;
        for (int o = 0; o < NumPorts; o++) begin
          for (int w = 0; w < NumVcs; w++) begin
            set_by[o][w][p][v]   = opens[p][v] && dest[p][v][o][w];
            clear_by[o][w][p][v] = closes[p][v] && dest[p][v][o][w];
          end
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        busy_set[o][w]   = |set_by[o][w];
        busy_clear[o][w] = |clear_by[o][w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      held_q <= '0;
    end else begin
      busy_q <= busy_set | (busy_q & ~busy_clear);
      held_q <= opens | (held_q & ~closes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_class_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (opens[p][v]) held_class_q[p][v] <= out_class_o[p][v];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  for (genvar p = 0; p < NumPorts; p++) begin : g_assert_input
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(vc_grant_i[p]));

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_grant_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        vc_grant_i[p][v] |-> front_i[p][v].valid && vc_ready_o[p][v]);
      a_port_legal :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid |-> front_i[p][v].out_port inside {PortN, PortE, PortS, PortW, PortL});
      a_front_stable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && !vc_grant_i[p][v] |=> front_i[p][v].valid && $stable(front_i[p][v]));
      a_head_not_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && front_i[p][v].head |-> !held_q[p][v]);
      a_body_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && !front_i[p][v].head |-> held_q[p][v]);
      a_held_owns :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && held_q[p][v] |-> (dest[p][v] & busy_q) != '0);

      // Only a class-0 head may switch early, so no packet returns to class 0
      a_early_from_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && front_i[p][v].head && front_i[p][v].early
            |-> !front_i[p][v].out_vc[0] && front_i[p][v].out_port inside {PortN, PortS, PortW});
      a_class_not_lowered :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_i[p][v].valid && front_i[p][v].head |-> out_class_o[p][v] >= front_i[p][v].out_vc[0]);
      // An early head refused twice keeps its class until it is granted
      a_choice_frozen :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (front_i[p][v].valid && front_i[p][v].head && front_i[p][v].early
            && !vc_grant_i[p][v]) [* 2] |=> $stable(out_class_o[p][v]));
    end
  end

  a_open_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(busy_set) == $countones(opens));
  a_set_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_set & busy_q) == '0);
  a_clear_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_clear & ~busy_q) == '0);
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(busy_q) == $countones(held_q));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
