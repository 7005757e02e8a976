// Round-robin arbiter over strict QoS levels, with one pointer per level.
module tmw_arbiter
  import tmw_pkg::*;
#(
  parameter  int unsigned NumReq = 4,
  localparam int unsigned IndexW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [NumReq-1:0]             req_i,
  input  logic [NumReq-1:0][NumQos-1:0] level_i,        // one-hot per requester
  input  logic                          taken_i,        // the grant was taken
  output logic                          valid_o,
  output logic [NumReq-1:0]             grant_o,        // one-hot
  output logic [IndexW-1:0]             grant_index_o,
  output logic [NumQos-1:0]             grant_level_o,  // one-hot, zero without a request
  output logic [NumQos-1:0][NumReq-1:0] prio_o          // the pointers, as prio_q below
);

  // REQUESTS BY LEVEL
  logic [NumQos-1:0][NumReq-1:0] level_req;
  logic [NumQos-1:0]             level_any;
  logic [NumQos-1:0]             level_top;  // one-hot, highest level present

  always_comb begin
    for (int l = 0; l < NumQos; l++) begin
      for (int i = 0; i < NumReq; i++) begin
        level_req[l][i] = req_i[i] && level_i[i][l];
      end
      level_any[l] = |level_req[l];
    end
  end

  always_comb begin
    for (int l = 0; l < NumQos; l++) begin
      level_top[l] = level_any[l];
      for (int h = l + 1; h < NumQos; h++) begin
        if (level_any[h]) level_top[l] = 1'b0;
      end
    end
  end

  // ORDER OF THE REQUESTERS
  // A set bit of prio_q[l] marks a requester after the last winner of level l.
  // Within a level the marked requesters go first, each group by index, and a
  // higher level goes before a lower one. ahead[i][j] says that j goes before
  // i. It depends on the levels and the pointers only, so the grant is a
  // single AND-OR term behind the requests instead of a search per level and
  // a select of the top level.
  logic [NumQos-1:0][NumReq-1:0] prio_q;
  logic [NumReq-1:0][NumReq-1:0] ahead;

  // Each OR over levels or requesters is a reduction of a vector, which
  // synthesis builds as a tree; an OR accumulated in a loop became a chain.
  logic [NumReq-1:0][NumReq-1:0][NumQos-1:0] above_at;  // [i][j][a]: i at a, j above it
  logic [NumReq-1:0][NumReq-1:0][NumQos-1:0] first_at;  // [i][j][a]: both at a, j first

  always_comb begin
    for (int i = 0; i < NumReq; i++) begin
      for (int j = 0; j < NumReq; j++) begin
        for (int a = 0; a < NumQos; a++) begin
          above_at[i][j][a] = level_i[i][a]
              && (level_i[j] & ~NumQos'((2 << a) - 1)) != '0;
          first_at[i][j][a] = level_i[i][a] && level_i[j][a]
              && ((prio_q[a][j] != prio_q[a][i]) ? prio_q[a][j] : (j < i));
        end
        ahead[i][j] = (j != i) && (above_at[i][j] != '0 || first_at[i][j] != '0);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumReq; i++) begin
      grant_o[i] = req_i[i] && (req_i & ahead[i]) == '0;
    end
  end

  assign valid_o = |req_i;

  // GRANT INDEX AND LEVEL
  logic [IndexW-1:0][NumReq-1:0] index_by;  // [bit][requester]

  always_comb begin
    for (int b = 0; b < IndexW; b++) begin
      for (int i = 0; i < NumReq; i++) begin
        index_by[b][i] = grant_o[i] && ((i >> b) & 1) != 0;
      end
      grant_index_o[b] = |index_by[b];
    end
  end

  assign grant_level_o = level_top;

  // POINTER UPDATE
  // The pointer of the top level present moves in every cycle with a request:
  // past a winner whose grant was taken, onto one whose grant was not. The
  // loser thus stays first while it requests, and a requester that was idle
  // when it was skipped falls behind it. Leaving the pointer in place on a
  // loss would let requesters that come and go ahead of the loser take its
  // turn forever, and the allocator would have no bound in cycles.
  logic [NumReq-1:0] after_grant;
  logic [NumReq-1:0] from_grant;

  always_comb begin
    for (int i = 0; i < NumReq; i++) begin
      after_grant[i] = (grant_o & NumReq'((1 << i) - 1)) != '0;
      from_grant[i] = (grant_o & NumReq'((2 << i) - 1)) != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (valid_o) begin
      for (int l = 0; l < NumQos; l++) begin
        if (level_top[l] && taken_i) prio_q[l] <= after_grant;
        else if (level_top[l]) prio_q[l] <= from_grant;
      end
    end
  end

  assign prio_o = prio_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  logic [NumQos-1:0] max_level;  // one-hot

  always_comb begin
    max_level = '0;
    for (int i = 0; i < NumReq; i++) begin
      if (req_i[i] && level_i[i] > max_level) max_level = level_i[i];
    end
  end

  for (genvar i = 0; i < NumReq; i++) begin : g_assert_level
    a_level_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i[i] |-> $onehot(level_i[i]));
  end

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (grant_o != '0));
  a_grant_top_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> grant_level_o == max_level && level_i[grant_index_o] == max_level);
  a_taken_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_i |-> valid_o);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
