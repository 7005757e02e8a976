// Round-robin arbiter over strict QoS levels, with one pointer per level.
module tmw_arbiter
  import tmw_pkg::*;
#(
  parameter  int unsigned NumReq = 4,
  localparam int unsigned IndexW = (NumReq > 1) ? $clog2(NumReq) : 1
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic [NumReq-1:0]           req_i,
  input  logic [NumReq-1:0][QosW-1:0] level_i,
  input  logic                        taken_i,        // the grant was taken
  output logic                        valid_o,
  output logic [NumReq-1:0]           grant_o,        // one-hot
  output logic [IndexW-1:0]           grant_index_o,
  output logic [  QosW-1:0]           grant_level_o
);

  // REQUESTS BY LEVEL
  logic [NumQos-1:0][NumReq-1:0] level_req;
  logic [NumQos-1:0]             level_any;
  logic [NumQos-1:0]             level_top;  // one-hot, highest level present

  always_comb begin
    for (int l = 0; l < NumQos; l++) begin
      for (int i = 0; i < NumReq; i++) begin
        level_req[l][i] = req_i[i] && (level_i[i] == QosW'(l));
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

  // ROUND ROBIN PER LEVEL
  // A set bit of prio_q[l] marks a requester after the last winner of level l.
  // Every level resolves in parallel and the top level picks the result.
  logic [NumQos-1:0][NumReq-1:0] prio_q;
  logic [NumQos-1:0][NumReq-1:0] level_grant;

  always_comb begin
    for (int l = 0; l < NumQos; l++) begin
      logic [NumReq-1:0] upper;
      logic              upper_seen;
      logic              any_seen;
      logic [NumReq-1:0] upper_first;
      logic [NumReq-1:0] any_first;
      upper = level_req[l] & prio_q[l];
      upper_seen = 1'b0;
      any_seen = 1'b0;
      for (int i = 0; i < NumReq; i++) begin
        upper_first[i] = upper[i] && !upper_seen;
        any_first[i] = level_req[l][i] && !any_seen;
        upper_seen = upper_seen || upper[i];
        any_seen = any_seen || level_req[l][i];
      end
      level_grant[l] = upper_seen ? upper_first : any_first;
    end
  end

  always_comb begin
    grant_o = '0;
    for (int l = 0; l < NumQos; l++) begin
      if (level_top[l]) grant_o |= level_grant[l];
    end
  end

  assign valid_o = |req_i;

  // GRANT INDEX AND LEVEL
  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < NumReq; i++) begin
      if (grant_o[i]) grant_index_o |= IndexW'(i);
    end
  end

  always_comb begin
    grant_level_o = '0;
    for (int l = 0; l < NumQos; l++) begin
      if (level_top[l]) grant_level_o |= QosW'(l);
    end
  end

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
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < NumReq; i++) begin
      after_grant[i] = seen;
      seen = seen || grant_o[i];
      from_grant[i] = seen;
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

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  logic [QosW-1:0] max_level;

  always_comb begin
    max_level = '0;
    for (int i = 0; i < NumReq; i++) begin
      if (req_i[i] && level_i[i] > max_level) max_level = level_i[i];
    end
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
