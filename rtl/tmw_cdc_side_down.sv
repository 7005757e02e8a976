// Down flag of one side of an AXI clock crossing, with the reset of the far side.
module tmw_cdc_side_down #(
  parameter int unsigned Halves = 5
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              far_rst_ni,   // reset of the far side, asynchronous here
  input  logic [Halves-1:0] up_i,         // FIFO halves of this side out of their round
  output logic              down_o,       // either side in reset, or this side not up again since
  output logic              far_reset_o,  // the far side was reset, and this side is not up again
  output logic              far_live_o    // far side out of reset, falls at once on its reset
);

  logic              far_rst_n;  // reset of the far side, released in this clock
  logic              far_up;     // far side out of reset, in this clock
  logic [Halves-1:0] cycled_q;   // FIFO half seen down since the last reset of either side
  logic              far_gone_q;

  // A reset of the far side reaches this side through a reset synchronizer, which stretches
  // a short pulse over two edges, and then a two-flop synchronizer, so every flag below
  // changes on an edge of this clock, two or three cycles after the far reset. The side
  // stays down until every FIFO half of it has gone through the round that follows. A half
  // goes down only when that round reaches it, so without this the side would report up
  // and take requests while the far side is still in reset.
  //
  // The output of the reset synchronizer also leaves as far_live_o. It falls with the far
  // reset, between two edges of this clock, and rises on an edge. The crossing gates the
  // handshakes of its ports with it, so they stop from the first edge of the far reset.
  tmw_rst_sync u_far_rst_sync (
    .clk_i (clk_i),
    .rst_ni(far_rst_ni),
    .rst_no(far_rst_n)
  );

  tmw_sync #(
    .ResetValue(1'b1)
  ) u_far_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (far_rst_n),
    .q_o   (far_up)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycled_q   <= '0;
      far_gone_q <= 1'b0;
    end else if (!far_up) begin
      cycled_q   <= '0;
      far_gone_q <= 1'b1;
    end else begin
      cycled_q <= cycled_q | ~up_i;
      if (!down_o) begin
        far_gone_q <= 1'b0;
      end
    end
  end

  assign down_o = !(&up_i) || !(&cycled_q) || !far_up;
  assign far_reset_o = far_gone_q;
  assign far_live_o  = far_rst_n;

endmodule
