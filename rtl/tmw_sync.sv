// Two-flop synchronizer for one control bit.
module tmw_sync #(
  parameter logic ResetValue = 1'b0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic d_i,
  output logic q_o
);

  logic meta;
  logic sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta <= ResetValue;
      sync <= ResetValue;
    end else begin
      meta <= d_i;
      sync <= meta;
    end
  end

  assign q_o = sync;

endmodule
