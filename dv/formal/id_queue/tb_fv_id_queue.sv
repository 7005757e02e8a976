// Random run of the per-ID queue harness in both forms, each with and without the staged push.
module tb_fv_id_queue;

  localparam int unsigned Cycles = 50000;
  localparam int unsigned MinPops = 5000;
  localparam int unsigned IdW = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned pops[4];

  always #5 clk = ~clk;

  // HARNESSES
  // Even indices share two lanes among four IDs, odd ones have a lane per ID. Indices 2 and
  // 3 stage their pushes.
  for (genvar i = 0; i < 4; i++) begin : g_lanes
    localparam int unsigned NumLanes = 2 + 2 * (i % 2);
    localparam bit PushRegister = i >= 2;
    localparam int unsigned LaneW = $clog2(NumLanes);

    logic             push = 1'b0;
    logic [IdW-1:0]   push_id = '0;
    logic [IdW-1:0]   head_id = '0;
    logic             pop = 1'b0;
    logic             full;
    logic             head_valid;
    logic [LaneW-1:0] head_lane;
    logic             empty;

    fv_id_queue #(
      .IdW         (IdW),
      .NumLanes    (NumLanes),
      .Depth       (4),
      .PushRegister(PushRegister)
    ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push),
      .push_id_i   (push_id),
      .head_id_i   (head_id),
      .pop_i       (pop),
      .full_o      (full),
      .head_valid_o(head_valid),
      .head_lane_o (head_lane),
      .empty_o     (empty)
    );

    // The pop is decided after head_valid settles for the drawn ID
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
        push = !full && $urandom_range(99) < push_rate;
        push_id = IdW'($urandom_range((1 << IdW) - 1));
        head_id = IdW'($urandom_range((1 << IdW) - 1));
        #1;
        pop = head_valid && $urandom_range(99) < pop_rate;
        if (pop) pops[i]++;
      end
      @(negedge clk);
      {push, pop} = '0;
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
    $display("tb_fv_id_queue: %0d pops with shared lanes, %0d with a lane per ID", pops[0], pops[1]);
    $display("tb_fv_id_queue: staged push, %0d pops with shared lanes, %0d with a lane per ID",
             pops[2], pops[3]);
    if (pops[0] >= MinPops && pops[1] >= MinPops && pops[2] >= MinPops && pops[3] >= MinPops) begin
      $display("PASS tb_fv_id_queue");
    end else begin
      $error("tb_fv_id_queue: too little traffic");
    end
    $finish;
  end

endmodule
