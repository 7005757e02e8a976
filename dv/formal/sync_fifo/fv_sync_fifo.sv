// Proof harness of the synchronous FIFO with a running tag scoreboard.
module fv_sync_fifo #(
  parameter  int unsigned Depth = 3,
  localparam int unsigned CountW = $clog2(Depth + 1),
  localparam int unsigned TagW = CountW + 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              clear_i,
  input  logic              push_i,
  input  logic              pop_i,
  output logic              full_o,
  output logic              empty_o,
  output logic [TagW-1:0]   head_o,
  output logic [CountW-1:0] count_o
);

  typedef logic [TagW-1:0] tag_t;

  // DESIGN
  // The source pushes its running tag, so every entry names its place in the
  // push order.
  tag_t push_tag_q;
  tag_t pop_tag_q;  // tag of the oldest entry not yet popped

  tmw_sync_fifo #(
    .data_t(tag_t),
    .Depth (Depth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .push_i     (push_i),
    .push_data_i(push_tag_q),
    .full_o     (full_o),
    .pop_i      (pop_i),
    .head_o     (head_o),
    .empty_o    (empty_o),
    .count_o    (count_o)
  );

  // SCOREBOARD
  // A clear drops every entry, so the oldest tag not popped becomes the next
  // one to be pushed.
  tag_t held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_tag_q <= '0;
      pop_tag_q  <= '0;
    end else if (clear_i) begin
      pop_tag_q <= push_tag_q;
    end else begin
      if (push_i) push_tag_q <= push_tag_q + 1'b1;
      if (pop_i) pop_tag_q <= pop_tag_q + 1'b1;
    end
  end

  assign held = push_tag_q - pop_tag_q;

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only, no push when full, no pop when empty and
  // neither in a clear.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  m_reset :
  assume property (@(posedge clk_i) init_q != rst_ni);
  m_push :
  assume property (@(posedge clk_i) !push_i || !full_o);
  m_pop :
  assume property (@(posedge clk_i) !pop_i || !empty_o);
  m_clear :
  assume property (@(posedge clk_i) !clear_i || (!push_i && !pop_i));

  // PROPERTIES
  a_head :
  assert property (@(posedge clk_i) !rst_ni || empty_o || head_o == pop_tag_q);
  a_count :
  assert property (@(posedge clk_i) !rst_ni || (held <= tag_t'(Depth)
      && count_o == CountW'(held)));
  a_flags :
  assert property (@(posedge clk_i) !rst_ni || (empty_o == (held == '0)
      && full_o == (held == tag_t'(Depth))));
`else
  // ENVIRONMENT
  m_push :
  assume property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  m_pop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
  m_clear :
  assume property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !push_i && !pop_i);

  // PROPERTIES
  a_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty_o |-> head_o == pop_tag_q);
  a_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !empty_o && !pop_i && !clear_i |=> !empty_o && $stable(head_o));
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held <= tag_t'(Depth) && count_o == CountW'(held));
  a_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    empty_o == (held == '0) && full_o == (held == tag_t'(Depth)));
`endif

endmodule
