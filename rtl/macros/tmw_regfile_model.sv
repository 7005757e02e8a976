// Simulation model of a one-read one-write register-file macro of the platform.
module tmw_regfile_model #(
  parameter int unsigned Depth = 128,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             rclk,
  input  logic             ren_in,
  input  logic [AddrW-1:0] raddr_in,
  output logic [Width-1:0] rdata_out,
  input  logic             wclk,
  input  logic             wen_in,
  input  logic [AddrW-1:0] waddr_in,
  input  logic [Width-1:0] wdata_in,
  input  logic [Width-1:0] wmask_in
);

  // verilator coverage_off
  // A model of a platform macro, not design logic: its lines count for no coverage figure.

  logic [Width-1:0] mem[Depth];

  // WRITE
  // Bits with a high mask bit take the data (the platform states no polarity; high writes, as
  // in the fakeram generator's models).
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // The libraries define only the word of a read, one edge after it. The model gives x
  // without a read and for a read of the word written at the same edge (one clock on both
  // pins), so that nothing relies on either.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_collision :
  assert property (@(posedge rclk) ren_in && wen_in |-> raddr_in != waddr_in);
`endif

endmodule
