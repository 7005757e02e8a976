// Proof harness of the asynchronous FIFO with a tag scoreboard over both clocks and resets.
module fv_cdc_fifo #(
  parameter int unsigned Depth = 4,
  parameter int unsigned Visible = 3,  // destination edges until a pushed entry is offered
  localparam int unsigned IdxW = $clog2(Depth),
  localparam int unsigned TagW = IdxW + 2
) (
  input  logic            gclk_i,  // one step of the global clock, both clocks are sampled on it
  input  logic            src_clk_i,
  input  logic            src_rst_ni,
  input  logic            src_valid_i,
  output logic            src_ready_o,
  input  logic            dst_clk_i,
  input  logic            dst_rst_ni,
  input  logic            dst_ready_i,
  input  logic            dst_hold_i,
  output logic            dst_valid_o,
  output logic [TagW-1:0] dst_data_o
);

  typedef logic [TagW-1:0] tag_t;

  // DESIGN
  // The source pushes its running tag, so every entry names its place in the
  // push order.
  tag_t              hi_q = '0;  // tag of the next push
  logic              src_up;
  logic              dst_up;
  logic [IdxW:0]     dst_level;

  // FV_DIRECT selects the shape of the request FIFOs, the default is that of the responses
`ifdef FV_DIRECT
  localparam bit StagedPublish = 1'b0;
`else
  localparam bit StagedPublish = 1'b1;
`endif

  tmw_cdc_fifo #(
`ifdef FV_DIRECT
    .StagedPublish(StagedPublish),
`endif
    .data_t(tag_t),
    .Depth (Depth)
  ) u_fifo (
    .src_clk_i  (src_clk_i),
    .src_rst_ni (src_rst_ni),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .src_data_i (hi_q),
    .src_up_o   (src_up),
    .dst_clk_i  (dst_clk_i),
    .dst_rst_ni (dst_rst_ni),
    .dst_valid_o(dst_valid_o),
    .dst_ready_i(dst_ready_i),
    .dst_data_o (dst_data_o),
    .dst_hold_i (dst_hold_i),
    .dst_up_o   (dst_up),
    .dst_level_o(dst_level)
  );

  // EDGES
  // A register of the FIFO takes at a rising edge the values of the step
  // before, so a transfer is the handshake of the step before an edge.
  logic src_clk_q;
  logic dst_clk_q;
  logic src_push_q = 1'b0;
  logic dst_pop_q = 1'b0;
  tag_t dst_data_q;
  logic src_rise;
  logic dst_rise;
  logic push;
  logic pop;

  always_ff @(posedge gclk_i) begin
    src_clk_q  <= src_clk_i;
    dst_clk_q  <= dst_clk_i;
    src_push_q <= src_valid_i && src_ready_o;
    dst_pop_q  <= dst_valid_o && dst_ready_i;
    dst_data_q <= dst_data_o;
  end

  assign src_rise = src_clk_i && !src_clk_q;
  assign dst_rise = dst_clk_i && !dst_clk_q;
  assign push = src_rise && src_push_q;
  assign pop = dst_rise && dst_pop_q;

  // SCOREBOARD
  // Tags from lo_q up to hi_q are pushed and not yet popped. Those below
  // mark_q were pushed before a step with the source down or in reset: a
  // clear may have dropped them, and the destination may still pop them
  // while the source is down. The source comes up only at the end of a round,
  // after both sides cleared, so from then on popping one of them is a fault.
  tag_t lo_q = '0;
  tag_t mark_q = '0;
  logic src_down;
  logic all_up;
  tag_t lo_next;
  tag_t hi_next;
  tag_t pop_dist;   // popped tag after lo_q
  tag_t out_count;  // pushed and not popped
  tag_t lossy;      // of those, how many may be lost

  assign src_down = !src_rst_ni || !src_up;
  assign all_up = src_rst_ni && dst_rst_ni && src_up && dst_up;
  assign pop_dist = dst_data_q - lo_q;
  assign out_count = hi_q - lo_q;
  assign lossy = mark_q - lo_q;
  assign lo_next = pop ? dst_data_q + 1'b1 : lo_q;
  assign hi_next = push ? hi_q + 1'b1 : hi_q;

  always_ff @(posedge gclk_i) begin
    hi_q <= hi_next;
    if (src_down) begin
      lo_q   <= lo_next;
      mark_q <= hi_next;
    end else if (tag_t'(lo_next - lo_q) > lossy) begin
      lo_q   <= lo_next;
      mark_q <= lo_next;
    end else begin
      lo_q   <= mark_q;
      mark_q <= mark_q;
    end
  end

  // CUT ENTRY
  // A push at a rising edge in whose step the source reset is asserted is cut
  // by that reset. No push follows until the source is up again, so the cut
  // tag is the last one pushed, and after the round it can no longer be read.
  logic cut_q = 1'b0;

  always_ff @(posedge gclk_i) begin
    if (push && !src_rst_ni) begin
      cut_q <= 1'b1;
    end else if (!src_down) begin
      cut_q <= 1'b0;
    end
  end

  // VISIBILITY
  // Destination edges in a row before which both sides were up and out of
  // reset, an entry due since the last round was outstanding and none was
  // offered. An entry is due from its push, or in the staged shape from the
  // next rising edge of the source clock.
  localparam int unsigned HiddenW = $clog2(Visible + 1);

  tag_t               staged_q = '0;  // tags below are due in the staged shape
  tag_t               due;
  logic               hidden;
  logic               hidden_step_q = 1'b0;
  logic [HiddenW-1:0] hidden_q = '0;

  always_ff @(posedge gclk_i) begin
    if (src_down) begin
      staged_q <= hi_next;
    end else if (src_rise) begin
      staged_q <= hi_q;
    end
  end

  assign due = StagedPublish ? staged_q : hi_q;
  assign hidden = all_up && tag_t'(due - lo_q) != lossy && !dst_valid_o;

  always_ff @(posedge gclk_i) begin
    hidden_step_q <= hidden;
    if (dst_rise) begin
      if (!hidden_step_q) begin
        hidden_q <= '0;
      end else if (hidden_q != HiddenW'(Visible)) begin
        hidden_q <= hidden_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Both sides start in reset. Clocks, resets and handshakes are free after.
  // Every check is immediate, so it holds in every step of the global clock.
  logic init_q = 1'b1;
  always_ff @(posedge gclk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) m_power_up : assume (!src_rst_ni && !dst_rst_ni);
  end

  // PROPERTIES
  // The order and the visibility checks are separate proofs.
`ifdef FV_VISIBLE
  always_comb begin
    a_visible : assert (hidden_q != HiddenW'(Visible));
  end
`else
  always_comb begin
    if (pop) a_no_phantom : assert (pop_dist < out_count);
    if (pop && pop_dist != '0) a_in_order : assert (pop_dist <= lossy);
    a_within_depth : assert (tag_t'(out_count - lossy) <= tag_t'(Depth));
    a_lossy_within_depth : assert (lossy <= tag_t'(Depth));
    a_lossy_window : assert (lossy <= out_count);
  end
`ifndef FV_DIRECT
  always_comb begin
    if (pop && cut_q) a_no_cut_entry : assert (dst_data_q != tag_t'(hi_q - 1'b1));
  end
`endif
`endif
`else
  // PROPERTIES
  a_no_phantom :
  assert property (@(posedge gclk_i) pop |-> pop_dist < out_count);
  a_in_order :
  assert property (@(posedge gclk_i) pop && pop_dist != '0 |-> pop_dist <= lossy);
  a_within_depth :
  assert property (@(posedge gclk_i) tag_t'(out_count - lossy) <= tag_t'(Depth));
  a_lossy_within_depth :
  assert property (@(posedge gclk_i) lossy <= tag_t'(Depth));
  a_lossy_window :
  assert property (@(posedge gclk_i) lossy <= out_count);
  a_visible :
  assert property (@(posedge dst_clk_i) hidden [* Visible] |-> 1'b0);
`ifndef FV_DIRECT
  a_no_cut_entry :
  assert property (@(posedge gclk_i) pop && cut_q |-> dst_data_q != tag_t'(hi_q - 1'b1));
`endif
`endif

endmodule
