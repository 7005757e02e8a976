// Per-destination sequence counters, pointers, confirmation and syncs, current algorithm and path health.
module tmw_ini_dest
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter int unsigned Cap = (1 << (SeqW - 1)) - 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          restore_i,
  input  logic [TickW-1:0]              tick_i,
  input  logic [TimeoutW-1:0]           timeout_i,

  // First send of a piece draws the next sequence number. Index 0 is the
  // fresh read, 1 the held write; at most one is set.
  input  logic  [1:0]                   fresh_i,
  input  logic  [1:0][NumTiles-1:0]     fresh_at_i,     // one-hot destination of each
  input  logic  [1:0]                   switch_i,       // the destination's algorithm changes
  input  alg_e  [1:0]                   switch_alg_i,
  input  logic  [NumTiles-1:0]          idle_switch_i,  // to the other algorithm, without a piece

  // A repeat opens its sequence number again
  input  logic                          reopen_i,
  input  tile_t                         reopen_dst_i,
  input  logic [SeqW-1:0]               reopen_seq_i,

  // Slot table views at the pointers
  input  logic [NumTiles-1:0]           live_at_i,
  input  logic [NumTiles-1:0]           open_at_i,
  input  logic [NumTiles-1:0][1:0]      health_set_i,

  // Answers offered by the reorder unit, CRC and instance checked
  input  logic                          rsp_valid_i,
  // Only the fields that confirm a sequence number are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  head_t                         rsp_head_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Destinations whose new piece waits at the cap, and their syncs
  input  logic [NumTiles-1:0]           want_i,
  output logic                          sync_valid_o,
  output tile_t                         sync_dst_o,
  output logic [SeqW-1:0]               sync_seq_o,
  input  logic                          sync_take_i,

  output logic [NumTiles-1:0][SeqW-1:0] next_seq_o,
  output logic [NumTiles-1:0][SeqW-1:0] oldest_live_o,
  output logic [NumTiles-1:0][SeqW-1:0] oldest_open_o,
  output logic [NumTiles-1:0]           span_ok_o,
  output logic [NumTiles-1:0]           cap_ok_o,
  output logic [NumTiles-1:0][BaseW-1:0] fresh_base_o,  // base offset of a new piece
  output alg_e [NumTiles-1:0]           cur_alg_o,
  output logic [NumTiles-1:0][1:0]      health_o        // index alg_e, set when that path failed
);

  if (Cap == 0 || Cap > (1 << (SeqW - 1)) - 1) begin : g_cap_check
    $error("Cap must lie between 1 and 2**(SeqW-1) - 1");
  end

  logic [NumTiles-1:0][SeqW-1:0] next_q;
  logic [NumTiles-1:0][SeqW-1:0] next_plus_q;  // next_q + 1, ready before the late draw
  logic [NumTiles-1:0][SeqW-1:0] live_q;
  logic [NumTiles-1:0][SeqW-1:0] live_plus_q;  // live_q + 1, ready before the late step
  logic [NumTiles-1:0][SeqW-1:0] open_q;
  logic [NumTiles-1:0][SeqW-1:0] next_d;
  logic [NumTiles-1:0][SeqW-1:0] next_plus_d;
  logic [NumTiles-1:0][SeqW-1:0] next_plus_two;
  logic [NumTiles-1:0][SeqW-1:0] live_d;
  logic [NumTiles-1:0][SeqW-1:0] live_plus_d;
  logic [NumTiles-1:0][SeqW-1:0] live_plus_two;
  logic [NumTiles-1:0]           live_step;  // the oldest live pointer steps at this edge
  logic [NumTiles-1:0][SeqW-1:0] open_d;
  alg_e [NumTiles-1:0]           alg_q;
  logic [NumTiles-1:0][1:0]      health_q;
  logic [NumTiles-1:0]           draw;      // a new piece draws the destination's next number

  always_comb begin
    for (int d = 0; d < NumTiles; d++) draw[d] = (fresh_i[0] && fresh_at_i[0][d]) || (fresh_i[1] && fresh_at_i[1][d]);
  end

  // A draw only selects between values ready from flops. The number after
  // next is counted from next_q, not next_plus_q, so that synthesis cannot
  // fold the select into an increment that carries the late draw.
  always_comb begin
    for (int d = 0; d < NumTiles; d++) begin
      next_plus_two[d] = next_q[d] + SeqW'(2);
      live_plus_two[d] = live_q[d] + SeqW'(2);
    end
  end

  always_comb begin
    for (int d = 0; d < NumTiles; d++) begin
      logic [SeqW-1:0] reopen_diff;
      next_d[d] = next_q[d];
      next_plus_d[d] = next_plus_q[d];
      live_d[d] = live_q[d];
      live_plus_d[d] = live_plus_q[d];
      open_d[d] = open_q[d];

      // Pointers step over sequence numbers that are no longer live or open.
      // The live view of the slot table comes late, so like a draw it only
      // selects between values ready from flops.
      live_step[d] = live_q[d] != next_q[d] && !live_at_i[d];
      if (live_step[d]) begin
        live_d[d] = live_plus_q[d];
        live_plus_d[d] = live_plus_two[d];
      end

      reopen_diff = reopen_seq_i - open_q[d];
      if (reopen_i && reopen_dst_i == tile_t'(d) && reopen_diff[SeqW-1]) begin
        open_d[d] = reopen_seq_i;
      end else if (open_q[d] != next_q[d] && !open_at_i[d]) begin
        open_d[d] = open_q[d] + 1'b1;
      end

      if (draw[d]) begin
        next_d[d] = next_plus_q[d];
        next_plus_d[d] = next_plus_two[d];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      next_plus_q <= {NumTiles{SeqW'(1)}};
      live_q <= '0;
      live_plus_q <= {NumTiles{SeqW'(1)}};
      open_q <= '0;
      alg_q <= {NumTiles{AlgXy}};
      health_q <= '0;
    end else begin
      next_q <= next_d;
      next_plus_q <= next_plus_d;
      live_q <= live_d;
      live_plus_q <= live_plus_d;
      open_q <= open_d;
      for (int d = 0; d < NumTiles; d++) begin
        if (idle_switch_i[d]) alg_q[d] <= (alg_q[d] == AlgXy) ? AlgYx : AlgXy;
        for (int k = 0; k < 2; k++) begin
          if (fresh_i[k] && switch_i[k] && fresh_at_i[k][d]) alg_q[d] <= switch_alg_i[k];
        end
        if (restore_i) health_q[d] <= '0;
        else health_q[d] <= health_q[d] | health_set_i[d];
      end
    end
  end

  assign next_seq_o = next_q;
  // Worked out for every destination from flops, so a new read only selects it
  always_comb begin
    for (int d = 0; d < NumTiles; d++) fresh_base_o[d] = BaseW'(next_q[d] - open_q[d]);
  end
  assign oldest_live_o = live_q;
  assign oldest_open_o = open_q;
  assign cur_alg_o = alg_q;
  assign health_o = health_q;

  // CONFIRMATION
  // An answer is registered with the value it confirms, and the destination's
  // confirmed number moves up to it in the next cycle. The delay only holds
  // new pieces a cycle longer.
  logic [TickW-1:0] rsp_age;
  logic             rsp_young;
  logic             confirms;
  logic [SeqW-1:0]  confirm_value;

  assign rsp_age = tick_i - rsp_head_i.send_tick;
  assign rsp_young = rsp_age < TickW'(timeout_i);

  always_comb begin
    confirms = 1'b0;
    confirm_value = rsp_head_i.seq;
    unique case (rsp_head_i.opcode)
      OpReadRsp, OpWriteRsp: begin
        confirms = 1'b1;
        confirm_value = rsp_head_i.seq + 1'b1;
      end
      OpNack: confirms = rsp_head_i.status == NackLost;
      OpSyncAck: confirms = 1'b1;
      default: confirms = 1'b0;
    endcase
  end

  logic                          confirm_q;
  tile_t                         confirm_dst_q;
  logic [SeqW-1:0]               confirm_value_q;
  logic [NumTiles-1:0][SeqW-1:0] confirmed_q;
  logic [SeqW-1:0]               confirm_next;
  logic [SeqW-1:0]               ahead_new;
  logic [SeqW-1:0]               ahead_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirm_q <= 1'b0;
      confirm_dst_q <= '0;
      confirm_value_q <= '0;
    end else begin
      confirm_q <= rsp_valid_i && rsp_young && confirms;
      confirm_dst_q <= rsp_head_i.src;
      confirm_value_q <= confirm_value;
    end
  end

  // Distances are taken back from the next number, so an answer that
  // confirms less than is known changes nothing
  assign confirm_next = next_q[confirm_dst_q];
  assign ahead_new = confirm_next - confirm_value_q;
  assign ahead_old = confirm_next - confirmed_q[confirm_dst_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirmed_q <= '0;
    end else if (confirm_q && ahead_new < ahead_old) begin
      confirmed_q[confirm_dst_q] <= confirm_value_q;
    end
  end

  // GATES OF NEW PIECES
  // The span and cap gates are registered. The span is compared against the
  // bounds for every outcome of this cycle's draw and pointer step, which
  // only pick one at the end. The cap compares with the confirmed number of
  // the cycle before, which can only hold a piece a cycle longer.
  logic [NumTiles-1:0] span_ok_q;
  logic [NumTiles-1:0] cap_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_ok_q <= '1;
      cap_ok_q <= '1;
    end else begin
      for (int d = 0; d < NumTiles; d++) begin
        logic [SeqW-1:0] span;
        logic [SeqW-1:0] drawn;
        span = next_q[d] - live_q[d];
        drawn = next_q[d] - confirmed_q[d];
        unique case ({draw[d], live_step[d]})
          2'b10:   span_ok_q[d] <= span < SeqW'(WindowDepth - 1);
          2'b01:   span_ok_q[d] <= span < SeqW'(WindowDepth + 1);
          default: span_ok_q[d] <= span < SeqW'(WindowDepth);
        endcase
        cap_ok_q[d] <= draw[d] ? drawn < SeqW'(Cap - 1) : drawn < SeqW'(Cap);
      end
    end
  end

  assign span_ok_o = span_ok_q;
  assign cap_ok_o = cap_ok_q;

  // SYNCS OUT
  // A destination gets at most one sync per lifetime. Its acknowledge only
  // confirms the base, and when that does not lift the cap the next sync
  // waits until the last one has expired.
  logic [NumTiles-1:0]              out_q;
  logic [NumTiles-1:0][TickW-1:0]   out_tick_q;
  logic [NumTiles-1:0]              want_q;
  logic                             cand_q;
  tile_t                            cand_dst_q;
  logic                             cand_live;
  logic [NumTiles-1:0]              need;
  logic                             pick_valid;
  tile_t                            pick;

  assign cand_live = cand_q && want_q[cand_dst_q] && !out_q[cand_dst_q];

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int d = NumTiles - 1; d >= 0; d--) begin
      need[d] = want_q[d] && !out_q[d];
      if (need[d]) begin
        pick = tile_t'(d);
        pick_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_tick_q <= '0;
      want_q <= '0;
      cand_q <= 1'b0;
      cand_dst_q <= '0;
    end else begin
      want_q <= want_i;
      for (int d = 0; d < NumTiles; d++) begin
        logic [TickW-1:0] age;
        age = tick_i - out_tick_q[d];
        if (sync_take_i && cand_dst_q == tile_t'(d)) begin
          out_q[d] <= 1'b1;
          out_tick_q[d] <= tick_i;
        end else if (age >= TickW'(timeout_i)) begin
          out_q[d] <= 1'b0;
        end
      end
      if (sync_take_i || !cand_live) begin
        cand_q <= pick_valid && !sync_take_i;
        cand_dst_q <= pick;
      end
    end
  end

  // The base is read when the sync leaves, as a request's base would be
  assign sync_valid_o = cand_live;
  assign sync_dst_o = cand_dst_q;
  assign sync_seq_o = open_q[cand_dst_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_i != 2'b11);
  a_fresh_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fresh_i[0] |-> $onehot(fresh_at_i[0])) and (fresh_i[1] |-> $onehot(fresh_at_i[1])));
  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_take_i |-> sync_valid_o);
  for (genvar d = 0; d < NumTiles; d++) begin : g_dest_checks
    logic [SeqW-1:0] span_live;
    logic [SeqW-1:0] open_ahead;
    logic [SeqW-1:0] drawn;
    assign span_live = next_q[d] - live_q[d];
    assign open_ahead = open_q[d] - live_q[d];
    assign drawn = next_q[d] - confirmed_q[d];
    a_next_plus :
    assert property (@(posedge clk_i) disable iff (!rst_ni) next_plus_q[d] == next_q[d] + 1'b1);
    a_live_plus :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_plus_q[d] == live_q[d] + 1'b1);
    a_span_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) span_live <= SeqW'(WindowDepth));
    a_open_not_before_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_ahead <= span_live);
    a_fresh_within_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      draw[d] |-> span_ok_o[d] && cap_ok_o[d]);
    a_cap_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drawn <= SeqW'(Cap));
  end
`endif

endmodule
