// Small single-clock FIFO in flops.
module tmw_sync_fifo #(
  parameter type data_t = logic,
  parameter int unsigned Depth = 4,
  localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              clear_i,  // drops every entry, no push or pop in the same cycle
  input  logic              push_i,
  input  data_t             push_data_i,
  output logic              full_o,
  input  logic              pop_i,
  output data_t             head_o,
  output logic              empty_o,
  output logic [CountW-1:0] count_o
);

  data_t storage[Depth];
  logic [IdxW-1:0] write_q;
  logic [IdxW-1:0] read_q;
  logic [CountW-1:0] count_q;

  function automatic logic [IdxW-1:0] advance(logic [IdxW-1:0] index);
    return (int'(index) == Depth - 1) ? '0 : index + 1'b1;
  endfunction

  assign full_o  = count_q == CountW'(Depth);
  assign empty_o = count_q == '0;
  assign count_o = count_q;
  assign head_o  = storage[read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) write_q <= advance(write_q);
      if (pop_i) read_q <= advance(read_q);
      if (push_i && !pop_i) count_q <= count_q + 1'b1;
      else if (pop_i && !push_i) count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) storage[write_q] <= push_data_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);
  a_nothing_moves_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !push_i && !pop_i);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
