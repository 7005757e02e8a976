// Random run of the asynchronous FIFO harness with free clocks and resets.
module tb_fv_cdc_fifo;

  localparam int unsigned Depth = 4;
  localparam int unsigned TagW = $clog2(Depth) + 2;
  localparam int unsigned PowerUp = 40;
  localparam int unsigned Steps = 400000;
  localparam int unsigned MinPops = 20000;
  localparam int unsigned MinResets = 100;
  localparam int unsigned MinCuts = 5;

  // HARNESS
  // Both FIFO clocks change only on a rising edge of the global clock and
  // every input on a falling one, as in the proof.
  logic            gclk = 1'b0;
  logic            src_clk = 1'b0;
  logic            dst_clk = 1'b0;
  logic            src_rst_n = 1'b0;
  logic            dst_rst_n = 1'b0;
  logic            src_valid = 1'b0;
  logic            src_ready;
  logic            dst_ready = 1'b0;
  logic            dst_hold = 1'b0;
  logic            dst_valid;
  logic [TagW-1:0] dst_data;

  always #1 gclk = ~gclk;

  fv_cdc_fifo #(
    .Depth(Depth)
  ) u_fv (
    .gclk_i     (gclk),
    .src_clk_i  (src_clk),
    .src_rst_ni (src_rst_n),
    .src_valid_i(src_valid),
    .src_ready_o(src_ready),
    .dst_clk_i  (dst_clk),
    .dst_rst_ni (dst_rst_n),
    .dst_ready_i(dst_ready),
    .dst_hold_i (dst_hold),
    .dst_valid_o(dst_valid),
    .dst_data_o (dst_data)
  );

  // STIMULUS
  int unsigned src_rate;  // per cent of steps that toggle the clock
  int unsigned dst_rate;
  int unsigned pops = 0;
  int unsigned resets = 0;
  int unsigned cuts = 0;  // source resets at a pushing edge
  bit          cut_seen = 1'b0;
  int unsigned src_rst_left = 0;
  int unsigned dst_rst_left = 0;

  // A reset lasts a number of rising edges of its own clock, at least one,
  // so that every simulator disables the checks of that side.
  always @(posedge src_clk) if (src_rst_left != 0) src_rst_left--;
  always @(posedge dst_clk) if (dst_rst_left != 0) dst_rst_left--;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    src_rate = 20 + $urandom_range(80);
    dst_rate = 20 + $urandom_range(80);
    $display("tb_fv_cdc_fifo: clock rates %0d%% and %0d%% of the steps", src_rate, dst_rate);
    // Both sides start in reset while the clocks run.
    for (int unsigned s = 0; s < PowerUp + Steps; s++) begin
      @(posedge gclk);
      if ($urandom_range(99) < src_rate) src_clk <= !src_clk;
      if ($urandom_range(99) < dst_rate) dst_clk <= !dst_clk;
      @(negedge gclk);
      if (s < PowerUp) continue;
      src_valid = $urandom_range(99) < 60;
      dst_ready = $urandom_range(99) < 60;
      dst_hold = $urandom_range(99) < 5;
      if (src_rst_left == 0 && src_rst_n && $urandom_range(9999) < 3) begin
        src_rst_left = 1 + $urandom_range(20);
        resets++;
      end
      if (dst_rst_left == 0 && dst_rst_n && $urandom_range(9999) < 3) begin
        dst_rst_left = 1 + $urandom_range(20);
        resets++;
      end
      src_rst_n = src_rst_left == 0;
      dst_rst_n = dst_rst_left == 0;
      if (u_fv.pop) pops++;
      if (u_fv.cut_q && !cut_seen) cuts++;
      cut_seen = u_fv.cut_q;
    end
    @(negedge gclk);
    $display("tb_fv_cdc_fifo: %0d pops, %0d resets, %0d of them at a pushing edge", pops, resets,
             cuts);
    if (pops >= MinPops && resets >= MinResets && cuts >= MinCuts) begin
      $display("PASS tb_fv_cdc_fifo");
    end else begin
      $error("tb_fv_cdc_fifo: too little traffic");
    end
    $finish;
  end

endmodule
