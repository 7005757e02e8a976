// Random run of the synchronous FIFO harness at depths 3 and 4.
module tb_fv_sync_fifo;

  localparam int unsigned Cycles = 50000;
  localparam int unsigned MinPops = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned pops[2];

  always #5 clk = ~clk;

  // HARNESSES
  // Index 0 has depth 3, index 1 depth 4. Inputs change on the falling edge
  // and the rates change every 1,000 cycles, so both flags are reached.
  for (genvar i = 0; i < 2; i++) begin : g_depth
    localparam int unsigned Depth = 3 + i;
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic              clear = 1'b0;
    logic              push = 1'b0;
    logic              pop = 1'b0;
    logic              full;
    logic              empty;
    logic [CountW:0]   head;
    logic [CountW-1:0] count;

    fv_sync_fifo #(
      .Depth(Depth)
    ) u_fv (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .push_i (push),
      .pop_i  (pop),
      .full_o (full),
      .empty_o(empty),
      .head_o (head),
      .count_o(count)
    );

    initial begin
      int unsigned seed;
      int unsigned push_rate;
      int unsigned pop_rate;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed * 2 + i));
      pops[i] = 0;
      push_rate = 50;
      pop_rate = 50;
      @(posedge rst_n);
      for (int unsigned c = 0; c < Cycles; c++) begin
        @(negedge clk);
        if (c % 1000 == 0) begin
          push_rate = 10 + $urandom_range(80);
          pop_rate = 10 + $urandom_range(80);
        end
        clear = $urandom_range(999) < 2;
        push = !clear && !full && $urandom_range(99) < push_rate;
        pop = !clear && !empty && $urandom_range(99) < pop_rate;
        if (pop) pops[i]++;
      end
      @(negedge clk);
      {clear, push, pop} = '0;
    end
  end

  // RESETS AND END
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2 + 2) @(negedge clk);
    $display("tb_fv_sync_fifo: %0d pops at depth 3, %0d at depth 4", pops[0], pops[1]);
    if (pops[0] >= MinPops && pops[1] >= MinPops) begin
      $display("PASS tb_fv_sync_fifo");
    end else begin
      $error("tb_fv_sync_fifo: too little traffic");
    end
    $finish;
  end

endmodule
