// One-read one-write RAM with a registered read port.
module tmw_ram_1r1w #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             write_i,
  input  logic [AddrW-1:0] write_addr_i,
  input  logic [Width-1:0] write_data_i,
  input  logic             read_i,
  input  logic [AddrW-1:0] read_addr_i,
  output logic [Width-1:0] read_data_o
);

  // Arrays over 4,096 bits map to the platform's register-file macros at synthesis,
  // smaller ones stay in flops. Contents are not reset, every user tracks valid entries.
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem[write_addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_o <= mem[read_addr_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_in_range :
  assert property (@(posedge clk_i) write_i |-> int'(write_addr_i) < Depth);
  a_read_in_range :
  assert property (@(posedge clk_i) read_i |-> int'(read_addr_i) < Depth);
`endif

endmodule
