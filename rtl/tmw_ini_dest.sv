// Per-destination sequence counters, oldest live and open pointers, current algorithm and path health.
module tmw_ini_dest
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          restore_i,

  // First send of a piece draws the next sequence number. Index 0 is the
  // fresh read, 1 the held write; at most one is set.
  input  logic  [1:0]                   fresh_i,
  input  tile_t [1:0]                   fresh_dst_i,
  input  logic  [1:0]                   switch_i,       // the destination's algorithm changes
  input  alg_e  [1:0]                   switch_alg_i,

  // A repeat opens its sequence number again
  input  logic                          reopen_i,
  input  tile_t                         reopen_dst_i,
  input  logic [SeqW-1:0]               reopen_seq_i,

  // Slot table views at the pointers
  input  logic [NumTiles-1:0]           live_at_i,
  input  logic [NumTiles-1:0]           open_at_i,
  input  logic [NumTiles-1:0][1:0]      health_set_i,

  output logic [NumTiles-1:0][SeqW-1:0] next_seq_o,
  output logic [NumTiles-1:0][SeqW-1:0] oldest_live_o,
  output logic [NumTiles-1:0][SeqW-1:0] oldest_open_o,
  output logic [NumTiles-1:0]           span_ok_o,
  output logic [NumTiles-1:0][BaseW-1:0] fresh_base_o,  // base offset of a new piece
  output alg_e [NumTiles-1:0]           cur_alg_o,
  output logic [NumTiles-1:0][1:0]      health_o        // index alg_e, set when that path failed
);

  logic [NumTiles-1:0][SeqW-1:0] next_q;
  logic [NumTiles-1:0][SeqW-1:0] live_q;
  logic [NumTiles-1:0][SeqW-1:0] open_q;
  logic [NumTiles-1:0][SeqW-1:0] next_d;
  logic [NumTiles-1:0][SeqW-1:0] live_d;
  logic [NumTiles-1:0][SeqW-1:0] open_d;
  alg_e [NumTiles-1:0]           alg_q;
  logic [NumTiles-1:0][1:0]      health_q;

  always_comb begin
    for (int d = 0; d < NumTiles; d++) begin
      logic [SeqW-1:0] reopen_diff;
      next_d[d] = next_q[d];
      live_d[d] = live_q[d];
      open_d[d] = open_q[d];

      // Pointers step over sequence numbers that are no longer live or open
      if (live_q[d] != next_q[d] && !live_at_i[d]) live_d[d] = live_q[d] + 1'b1;

      reopen_diff = reopen_seq_i - open_q[d];
      if (reopen_i && reopen_dst_i == tile_t'(d) && reopen_diff[SeqW-1]) begin
        open_d[d] = reopen_seq_i;
      end else if (open_q[d] != next_q[d] && !open_at_i[d]) begin
        open_d[d] = open_q[d] + 1'b1;
      end

      if ((fresh_i[0] && fresh_dst_i[0] == tile_t'(d)) || (fresh_i[1] && fresh_dst_i[1] == tile_t'(d))) begin
        next_d[d] = next_q[d] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      live_q <= '0;
      open_q <= '0;
      alg_q <= {NumTiles{AlgXy}};
      health_q <= '0;
    end else begin
      next_q <= next_d;
      live_q <= live_d;
      open_q <= open_d;
      for (int d = 0; d < NumTiles; d++) begin
        for (int k = 0; k < 2; k++) begin
          if (fresh_i[k] && switch_i[k] && fresh_dst_i[k] == tile_t'(d)) alg_q[d] <= switch_alg_i[k];
        end
        if (restore_i) health_q[d] <= '0;
        else health_q[d] <= health_q[d] | health_set_i[d];
      end
    end
  end

  always_comb begin
    for (int d = 0; d < NumTiles; d++) begin
      logic [SeqW-1:0] span;
      span = next_q[d] - live_q[d];
      span_ok_o[d] = span < SeqW'(WindowDepth);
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_i != 2'b11);
  for (genvar d = 0; d < NumTiles; d++) begin : g_dest_checks
    logic [SeqW-1:0] span_live;
    logic [SeqW-1:0] open_ahead;
    assign span_live = next_q[d] - live_q[d];
    assign open_ahead = open_q[d] - live_q[d];
    a_span_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) span_live <= SeqW'(WindowDepth));
    a_open_not_before_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_ahead <= span_live);
    a_fresh_within_span :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fresh_i[0] && fresh_dst_i[0] == tile_t'(d)) || (fresh_i[1] && fresh_dst_i[1] == tile_t'(d))
      |-> span_ok_o[d]);
  end
`endif

endmodule
