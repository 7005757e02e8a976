// Lanes of the IDs that a slave holds open on one channel, each with its count of open requests.
module tmw_open_ids #(
  parameter int unsigned IdW = tmw_pkg::SlaveIdW,
  parameter int unsigned Lanes = 32,
  parameter int unsigned MaxOpen = 64,  // requests of the channel open at once
  localparam int unsigned CountW = $clog2(MaxOpen + 1)
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           issue_i,        // request taken by the slave
  input  logic [IdW-1:0] issue_id_i,
  input  logic           answer_i,       // B or R beat taken from the slave
  input  logic [IdW-1:0] answer_id_i,
  input  logic           answer_last_i,  // it ends its request (a B, or RLAST)
  output logic           known_o,        // the answer of the last cycle has a lane
  output logic           answered_o,     // and closed a request
  output logic           room_o,         // three lanes free, so a new ID surely finds one
  output logic           idle_o          // no request open, a cycle late
);

  typedef logic [IdW-1:0] id_t;
  typedef logic [CountW-1:0] count_t;

  logic                 issue_q;
  logic                 answer_q;
  logic                 answer_last_q;
  id_t                  issue_id_q;
  id_t                  answer_id_q;
  logic   [Lanes-1:0]   lane_valid_q;
  id_t    [Lanes-1:0]   lane_id_q;
  count_t [Lanes-1:0]   lane_count_q;
  logic   [Lanes-1:0]   issue_hit;
  logic   [Lanes-1:0]   answer_hit;
  logic   [Lanes-1:0]   first_free;    // lowest free lane
  logic   [Lanes-1:0]   lane_new;      // lane that a new ID takes
  count_t [Lanes-1:0]   lane_count;
  logic   [Lanes-1:0]   lane_open;     // lane holds an ID after this edge
  logic                 room_q;
  logic                 idle_q;

  // The free lanes are added in a tree of counts that stop at three, so the room flag
  // stays a few adder levels deep whatever the number of lanes
  function automatic logic three_free(logic [Lanes-1:0] valid);
    logic [Lanes-1:0][1:0] sum;
    logic [2:0] pair;
    for (int l = 0; l < Lanes; l++) sum[l] = {1'b0, !valid[l]};
    for (int span = 1; span < Lanes; span = 2 * span) begin
      for (int l = 0; l + span < Lanes; l += 2 * span) begin
        pair = {1'b0, sum[l]} + {1'b0, sum[l+span]};
        sum[l] = pair[2] ? 2'd3 : pair[1:0];
      end
    end
    return sum[0] == 2'd3;
  endfunction

  // MATCH AND UPDATE
  // The handshakes and IDs are registered and matched a cycle later, which keeps the ID
  // compare off the port. A new ID takes the lowest free lane. Everything but the matches
  // comes from registers: the lowest free lane, each count plus and minus one, and whether
  // a count is one. The matches only select among them, and a free lane, whose count is
  // zero, takes a new ID by its lowest bit alone.
  always_comb begin
    logic [Lanes-1:0] free_below;  // a lane below this one is free

    free_below = {~lane_valid_q[Lanes-2:0], 1'b0};
    for (int span = 1; span < Lanes; span = 2 * span) free_below |= free_below << span;
    first_free = ~lane_valid_q & ~free_below;

    for (int l = 0; l < Lanes; l++) begin
      issue_hit[l]  = lane_valid_q[l] && lane_id_q[l] == issue_id_q;
      answer_hit[l] = lane_valid_q[l] && lane_id_q[l] == answer_id_q;
    end
    lane_new = first_free & {Lanes{issue_q && !(|issue_hit)}};

    for (int l = 0; l < Lanes; l++) begin
      logic up;
      logic down;
      up   = issue_q && issue_hit[l];
      down = answer_q && answer_last_q && answer_hit[l];
      if (!lane_valid_q[l]) begin
        lane_count[l] = count_t'(lane_new[l]);
        lane_open[l]  = lane_new[l];
      end else if (up && !down) begin
        lane_count[l] = lane_count_q[l] + 1'b1;
        lane_open[l]  = 1'b1;
      end else if (down && !up) begin
        lane_count[l] = lane_count_q[l] - 1'b1;
        lane_open[l]  = lane_count_q[l] != count_t'(1);
      end else begin
        lane_count[l] = lane_count_q[l];
        lane_open[l]  = 1'b1;
      end
    end
  end

  assign known_o    = answer_q && |answer_hit;
  assign answered_o = known_o && answer_last_q;

  always_ff @(posedge clk_i) begin
    issue_id_q    <= issue_id_i;
    answer_id_q   <= answer_id_i;
    answer_last_q <= answer_last_i;
  end

  // Up to three issues are not yet in the lanes that the room flag sees: the one
  // registered a cycle ago, the one registered now and the one taken next. The idle flag
  // is taken from the lanes as they stood a cycle earlier, which is safe because no lane
  // opens without a registered issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= 1'b0;
      answer_q     <= 1'b0;
      lane_valid_q <= '0;
      lane_id_q    <= '0;
      lane_count_q <= '0;
      room_q       <= 1'b0;
      idle_q       <= 1'b1;
    end else begin
      issue_q  <= issue_i;
      answer_q <= answer_i;
      room_q   <= three_free(lane_valid_q);
      idle_q   <= !(|lane_valid_q) && !issue_q && !issue_i;
      // The lowest free lane takes the registered ID in every cycle, so its enable waits
      // for no match. Only a new ID makes the lane valid.
      for (int l = 0; l < Lanes; l++) begin
        if (first_free[l]) lane_id_q[l] <= issue_id_q;
      end
      lane_count_q <= lane_count;
      lane_valid_q <= lane_open;
    end
  end

  assign room_o = room_q;
  assign idle_o = idle_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Requests taken and not yet closed, counted apart from the lanes
  int open_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_total_q <= 0;
    end else begin
      open_total_q <= open_total_q + int'(issue_i) - int'(answered_o);
    end
  end

  function automatic int count_sum(count_t [Lanes-1:0] counts);
    count_sum = 0;
    for (int l = 0; l < Lanes; l++) count_sum += int'(counts[l]);
  endfunction

  function automatic bit count_over(count_t [Lanes-1:0] counts);
    count_over = 1'b0;
    for (int l = 0; l < Lanes; l++) count_over |= int'(counts[l]) > MaxOpen;
  endfunction

  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_new_id_finds_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_q && !(|issue_hit) |-> |lane_new);
  a_lanes_hold_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_sum(lane_count_q) + int'(issue_q) == open_total_q);
  a_lane_counts_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_over(lane_count_q));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
