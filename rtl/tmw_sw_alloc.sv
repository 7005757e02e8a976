// Separable input-first switch allocator with QoS levels, age escalation and the config bypass.
module tmw_sw_alloc
  import tmw_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input vc_front_t [NumPorts-1:0][NumVcs-1:0] front_i,
  // [input][vc][output][message class], the port and out_vc[1] of each front, one-hot
  input logic      [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs/2-1:0] dest_i,
  input logic      [NumPorts-1:0][NumVcs-1:0] has_credit_i,    // [output][out vc]
  input logic      [NumPorts-1:0]             out_dead_i,
  input logic      [NumPorts-1:0]             cfg_pending_i,
  input logic      [         7:0]             age_threshold_i,

  // Wires to tmw_vc_alloc, both indexed [input port][input vc].
  // vc_ready_i is set when the VC side of a front is settled: a head's output
  // VC is free, or a body or tail flit's packet already owns its output VC. It
  // depends on registered ownership and the fronts only.
  // vc_grant_o is in_grant_o and in_grant_vc_o as a one-hot vector. A head
  // granted here takes its output VC in the same cycle, a tail releases it.
  input  logic [NumPorts-1:0][NumVcs-1:0] vc_ready_i,
  output logic [NumPorts-1:0][NumVcs-1:0] vc_grant_o,

  output logic  [NumPorts-1:0]          in_grant_o,
  output logic  [NumPorts-1:0][VcW-1:0] in_grant_vc_o,
  output logic  [NumPorts-1:0]          out_grant_o,
  output logic  [NumPorts-1:0][VcW-1:0] out_grant_vc_o,
  output logic  [NumPorts-1:0]          xbar_sel_valid_o,
  output port_e [NumPorts-1:0]          xbar_sel_o
);

  localparam int unsigned SelW = $bits(port_e);
  localparam logic [QosW-1:0] TopLevel = QosW'(NumQos - 1);
  localparam int unsigned AgeW = 8;
  localparam logic [AgeW-1:0] AgeMax = '1;

  // REQUESTS
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0] dest_port;  // [input][vc][output]
  logic [NumPorts-1:0][NumVcs-1:0]               credit_ok;
  logic [NumPorts-1:0][NumVcs-1:0]               bypass_block;
  logic [NumPorts-1:0][NumVcs-1:0]               request;
  logic [NumPorts-1:0][NumVcs-1:0][    QosW-1:0] level;
  logic [NumPorts-1:0][NumVcs-1:0][  NumQos-1:0] level_onehot;
  logic [NumPorts-1:0][NumVcs-1:0]               aged_q;

  // The class bit of the output VC comes late from the VC allocator, so the
  // credit is looked up for both classes and the bit picks last.
  localparam int unsigned MsgClasses = NumVcs / 2;

  // Every OR over ports, VCs or levels in this module is a reduction of a
  // vector, which synthesis builds as a tree; an OR accumulated in a loop
  // became a chain of one gate per term.
  logic [NumPorts-1:0][NumVcs-1:0][MsgClasses-1:0] credit_by_class;
  // [input][vc][class][output][message class]
  logic [NumPorts-1:0][NumVcs-1:0][MsgClasses-1:0][NumPorts-1:0][MsgClasses-1:0] credit_at;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int o = 0; o < NumPorts; o++) begin
          dest_port[p][v][o] = |dest_i[p][v][o];
          for (int m = 0; m < MsgClasses; m++) begin
            for (int c = 0; c < MsgClasses; c++) begin
              credit_at[p][v][c][o][m] = dest_i[p][v][o][m]
                  && (out_dead_i[o] || has_credit_i[o][2*m+c]);
            end
          end
        end
        for (int c = 0; c < MsgClasses; c++) begin
          credit_by_class[p][v][c] = |credit_at[p][v][c];
        end
        bypass_block[p][v] = (dest_port[p][v] & cfg_pending_i) != '0;
        credit_ok[p][v] = credit_by_class[p][v][front_i[p][v].out_vc[0]];
        request[p][v] = front_i[p][v].valid && vc_ready_i[p][v] && credit_ok[p][v]
            && !bypass_block[p][v];
        level[p][v] = aged_q[p][v] ? TopLevel : front_i[p][v].qos;
        for (int l = 0; l < NumQos; l++) begin
          level_onehot[p][v][l] = level[p][v] == QosW'(l);
        end
      end
    end
  end

  // INPUT STAGE
  logic [NumPorts-1:0]               pick_valid;
  logic [NumPorts-1:0][  NumVcs-1:0] pick;
  logic [NumPorts-1:0][     VcW-1:0] pick_index;
  logic [NumPorts-1:0][  NumQos-1:0] pick_level;  // one-hot
  logic [NumPorts-1:0][NumPorts-1:0] pick_port;

  // The pointers of an input arbiter have no user outside it.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar p = 0; p < NumPorts; p++) begin : g_input
    tmw_arbiter #(
      .NumReq(NumVcs)
    ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request[p]),
      .level_i      (level_onehot[p]),
      .taken_i      (in_grant_o[p]),
      .valid_o      (pick_valid[p]),
      .grant_o      (pick[p]),
      .grant_index_o(pick_index[p]),
      .grant_level_o(pick_level[p]),
      .prio_o       ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  logic [NumPorts-1:0][NumPorts-1:0][NumVcs-1:0] picked_to;  // [input][output][vc]

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          picked_to[p][o][v] = pick[p][v] && dest_port[p][v][o];
        end
        pick_port[p][o] = |picked_to[p][o];
      end
    end
  end

  // OUTPUT STAGE
  logic [NumPorts-1:0][NumPorts-1:0] out_request;  // [output][input]
  logic [NumPorts-1:0][NumPorts-1:0] out_win;  // [output][input], one-hot
  logic [NumPorts-1:0][    SelW-1:0] out_win_index;

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int p = 0; p < NumPorts; p++) begin
        out_request[o][p] = pick_valid[p] && pick_port[p][o];
      end
    end
  end

  logic [NumPorts-1:0][NumQos-1:0][NumPorts-1:0] out_prio;  // [output][level][input]

  // The level of an output winner has no user.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    tmw_arbiter #(
      .NumReq(NumPorts)
    ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (out_request[o]),
      .level_i      (pick_level),
      .taken_i      (out_grant_o[o]),
      .valid_o      (out_grant_o[o]),
      .grant_o      (out_win[o]),
      .grant_index_o(out_win_index[o]),
      .grant_level_o(),
      .prio_o       (out_prio[o])
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // GRANTS
  // The grants do not wait for the output arbiters, whose own grant only
  // moves their pointers and sets the crossbar select. A picked VC wins its
  // output unless another input picked a VC for the same output that goes
  // first there, at a higher level or ahead of it at the same level. Which
  // VC would block which follows from ports, levels and pointers, all flops,
  // so only one AND-OR term over the picks is left in the stage 2 loop,
  // instead of the level of each pick and the output arbitration behind it.
  logic [NumPorts-1:0][NumQos-1:0][NumPorts-1:0][NumPorts-1:0] first;    // [o][a][p][j]
  logic [NumPorts-1:0][NumVcs-1:0][NumQos-1:0]                above;    // levels above the VC's
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0]              first_at; // [p][v][j]
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs-1:0]  blocks;   // [p][v][j][w]
  logic [NumPorts-1:0][NumVcs-1:0]                            blocked;

  // Input j goes before input p at level a of output o
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int a = 0; a < NumQos; a++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int j = 0; j < NumPorts; j++) begin
            first[o][a][p][j] = (out_prio[o][a][j] != out_prio[o][a][p]) ? out_prio[o][a][j] : j < p;
          end
        end
      end
    end
  end

  // The same for the output and level of each VC of input p
  // [input p][vc][input j][output][level]
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumPorts-1:0][NumQos-1:0] first_by;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int a = 0; a < NumQos; a++) begin
          above[p][v][a] = (level_onehot[p][v] & NumQos'((1 << a) - 1)) != '0;
        end
        for (int j = 0; j < NumPorts; j++) begin
          for (int o = 0; o < NumPorts; o++) begin
            for (int a = 0; a < NumQos; a++) begin
              first_by[p][v][j][o][a] = dest_port[p][v][o] && level_onehot[p][v][a]
                  && first[o][a][p][j];
            end
          end
          first_at[p][v][j] = |first_by[p][v][j];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int j = 0; j < NumPorts; j++) begin
          for (int w = 0; w < NumVcs; w++) begin
            blocks[p][v][j][w] = j != p && (dest_port[p][v] & dest_port[j][w]) != '0
                && ((above[p][v] & level_onehot[j][w]) != '0
                    || ((level_onehot[p][v] & level_onehot[j][w]) != '0 && first_at[p][v][j]));
          end
        end
        blocked[p][v] = (blocks[p][v] & pick) != '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_grant_o[p][v] = pick[p][v] && !blocked[p][v];
      end
      in_grant_o[p] = vc_grant_o[p] != '0;
      in_grant_vc_o[p] = pick_index[p];
    end
  end

  logic [NumPorts-1:0][VcW-1:0][NumPorts-1:0][NumVcs-1:0] grant_vc_by;  // [output][bit][input][vc]

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int b = 0; b < VcW; b++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) begin
            grant_vc_by[o][b][p][v] = vc_grant_o[p][v] && dest_port[p][v][o]
                && front_i[p][v].out_vc[b];
          end
        end
        out_grant_vc_o[o][b] = |grant_vc_by[o][b];
      end
    end
  end

  // CROSSBAR SELECT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xbar_sel_valid_o <= '0;
      xbar_sel_o <= {NumPorts{PortN}};
    end else begin
      xbar_sel_valid_o <= out_grant_o;
      for (int o = 0; o < NumPorts; o++) begin
        xbar_sel_o[o] <= port_e'(out_win_index[o]);
      end
    end
  end

  // AGE
  // The compare runs on the count of the previous cycle, so the raised level
  // comes from a flop and stays off the arbitration path.
  logic [NumPorts-1:0][NumVcs-1:0][AgeW-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q  <= '0;
      aged_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (front_i[p][v].valid && !vc_grant_o[p][v]) begin
            if (age_q[p][v] != AgeMax) age_q[p][v] <= age_q[p][v] + 1'b1;
            aged_q[p][v] <= age_q[p][v] >= age_threshold_i;
          end else begin
            age_q[p][v]  <= '0;
            aged_q[p][v] <= 1'b0;
          end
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
    logic [NumPorts-1:0] granted_by;
    always_comb begin
      for (int o = 0; o < NumPorts; o++) granted_by[o] = out_win[o][p];
    end

    a_one_output :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(granted_by));
    a_grant_as_arbiters :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_grant_o[p] == (granted_by != '0));
    a_grant_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_grant_o[p] |-> front_i[p][in_grant_vc_o[p]].valid
          && vc_ready_i[p][in_grant_vc_o[p]]
          && granted_by == dest_port[p][in_grant_vc_o[p]]);
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_assert_output
    a_no_data_on_bypass :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_pending_i[o] |-> !out_grant_o[o]);
    a_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_grant_o[o] |-> out_dead_i[o] || has_credit_i[o][out_grant_vc_o[o]]);
    a_out_vc_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_grant_o[o] |-> front_i[out_win_index[o]][in_grant_vc_o[out_win_index[o]]].out_vc
          == out_grant_vc_o[o]);
    a_xbar_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ##1 xbar_sel_valid_o[o] == $past(out_grant_o[o])
          && (!xbar_sel_valid_o[o] || xbar_sel_o[o] == port_e'($past(out_win_index[o]))));
  end

  a_grant_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(in_grant_o) == $countones(out_grant_o));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
