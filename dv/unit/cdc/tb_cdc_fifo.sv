// Asynchronous FIFO under unrelated clocks, with resets of either side in mid-traffic.
module tb_cdc_fifo;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned Depth = 8;
`ifdef TB_CDC_FIFO_HEAD_REGISTER
  localparam bit HeadRegister = 1'b1;
`else
  localparam bit HeadRegister = 1'b0;
`endif
`ifdef TB_CDC_FIFO_DIRECT
  localparam bit StagedPublish = 1'b0;  // shape of the request FIFOs
`else
  localparam bit StagedPublish = 1'b1;  // default shape, that of the response FIFOs
`endif
  localparam int unsigned ThroughputCycles = 3000;
  localparam int unsigned TrafficTime = 400_000_000; // ps of random traffic with resets
  localparam int unsigned WatchdogTime = 800_000_000; // ps
  localparam int unsigned MinResets = 400;
  localparam int unsigned MinPops = 20000;
  localparam int unsigned MinEdgeResets = 100;

  typedef logic [31:0] word_t;

  typedef struct {
    word_t value;
    bit    marked;  // pushed before the source went down, may be cleared
    bit    cut;     // pushed at the edge at which the source reset asserted
  } entry_t;

  // CLOCKS AND RESETS
  int   src_period;
  int   dst_period;
  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst_raw_n = 1'b1;
  logic dst_rst_raw_n = 1'b1;
  logic src_rst_edge_n = 1'b1;  // asserted at a clock edge, after the flops sampled
  logic dst_rst_edge_n = 1'b1;
  logic src_rst_n;
  logic dst_rst_n;

  function automatic int half_period(int period);
    return period / 2 + $urandom_range(period / 32) - period / 64;
  endfunction

  initial begin
    int scenario;
    tb_axi_util_pkg::seed_process("source clock");
    if (!$value$plusargs("SCENARIO=%d", scenario)) scenario = 0;
    case (scenario)
      0: begin
        src_period = 1876;  // endpoint side writes
        dst_period = 2604;
      end
      1: begin
        src_period = 2604;  // fabric side writes
        dst_period = 1876;
      end
      default: begin
        src_period = 800 + $urandom_range(3200);
        dst_period = 800 + $urandom_range(3200);
      end
    endcase
    $display("tb_cdc_fifo: source period %0d ps, destination period %0d ps", src_period,
             dst_period);
    #($urandom_range(src_period));
    forever #(half_period(src_period)) src_clk = ~src_clk;
  end

  initial begin
    tb_axi_util_pkg::seed_process("destination clock");
    #($urandom_range(3000) + 1);
    forever #(half_period(dst_period)) dst_clk = ~dst_clk;
  end

  tmw_rst_sync u_src_rst_sync (
      .clk_i (src_clk),
      .rst_ni(src_rst_raw_n && src_rst_edge_n),
      .rst_no(src_rst_n)
  );

  tmw_rst_sync u_dst_rst_sync (
      .clk_i (dst_clk),
      .rst_ni(dst_rst_raw_n && dst_rst_edge_n),
      .rst_no(dst_rst_n)
  );

  // DUT
  logic src_valid = 1'b0;
  logic src_ready;
  word_t src_data = '0;
  logic src_up;
  logic dst_valid;
  logic dst_ready = 1'b0;
  word_t dst_data;
  logic dst_hold = 1'b0;
  logic dst_up;
  logic [$clog2(Depth):0] dst_level;

  // The response shape is the default of the FIFO, so only the request shape names it
  tmw_cdc_fifo #(
      .data_t      (word_t),
      .Depth       (Depth),
`ifdef TB_CDC_FIFO_DIRECT
      .StagedPublish(StagedPublish),
`endif
      .HeadRegister(HeadRegister)
  ) u_dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .src_up_o   (src_up),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready),
      .dst_data_o (dst_data),
      .dst_hold_i (dst_hold),
      .dst_up_o   (dst_up),
      .dst_level_o(dst_level)
  );

  // MODEL
  entry_t expected         [$];
  int     errors = 0;
  int     pushes = 0;
  int     pops = 0;
  int     cleared = 0;
  int     src_resets = 0;
  int     dst_resets = 0;
  int     first_pushes = 0;
  int     first_pops = 0;
  int     src_edge_resets = 0;
  int     dst_edge_resets = 0;
  int     cut_popped = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $error("tb_cdc_fifo: %s", msg);
  endtask

  function automatic void mark_all();
    foreach (expected[i]) expected[i].marked = 1'b1;
  endfunction

  // The source clears its pointers only while the destination is down, so every entry
  // still queued when the destination goes down is gone for good.
  function automatic void purge_all();
    cleared += expected.size();
    expected.delete();
  endfunction

  task automatic check_pop(word_t value);
    int position = -1;
    foreach (expected[i]) begin
      if (expected[i].value == value) begin
        position = i;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("popped %0d, which is not in the FIFO (phantom, stale or duplicate)", value));
      return;
    end
    if (expected[position].cut) begin
      cut_popped++;
      if (StagedPublish) begin
        fail($sformatf("popped %0d, pushed at the edge at which the source reset asserted", value));
      end
    end
    for (int i = 0; i < position; i++) begin
      if (!expected[0].marked) fail($sformatf("entry %0d lost without a reset", expected[0].value));
      void'(expected.pop_front());
      cleared++;
    end
    void'(expected.pop_front());
    pops++;
  endtask

  // SOURCE DRIVER AND MONITOR
  bit    traffic_on = 1'b1;
  bit    saturate = 1'b1;
  int    push_pct = 70;
  int    src_since_up = 0;
  bit    src_up_seen = 1'b0;
  word_t next_value = 1;

  bit src_seeded = 1'b0;
  bit src_edge_armed = 1'b0;
  bit dst_edge_armed = 1'b0;

  // The storage and the pointers have no reset, so they take this edge's push while the
  // flops that the reset clears end up cleared. This is the reset asserting inside the
  // setup and hold window of the edge with every flop settling on its own, in one step.
  always @(posedge src_clk) begin
    bit taken;
    bit cut;
    if (!src_seeded) begin
      tb_axi_util_pkg::seed_process("source driver");
      src_seeded = 1'b1;
    end
    taken = src_valid && src_ready;
    cut = taken && src_edge_armed;
    if (cut) begin
      src_rst_edge_n <= 1'b0;
      src_edge_armed = 1'b0;
      src_edge_resets++;
    end
    if (taken) begin
      expected.push_back('{value: src_data, marked: cut, cut: cut});
      pushes++;
      if (src_since_up == 0) first_pushes++;
    end
    if (src_up_seen && !src_up) mark_all();
    src_since_up = src_up ? src_since_up + 1 : 0;
    src_up_seen  = src_up;

    // Offer data in the first cycle after every reset, then at random
    if (taken || !src_valid) begin
      if (traffic_on && (saturate || !src_up || $urandom_range(99) < push_pct)) begin
        src_valid <= 1'b1;
        src_data  <= next_value;
        next_value++;
      end else begin
        src_valid <= 1'b0;
      end
    end
  end

  // DESTINATION DRIVER AND MONITOR
  int pop_pct = 70;
  int hold_left = 0;
  int dst_since_up = 0;
  bit dst_up_seen = 1'b0;

  bit dst_seeded = 1'b0;

  always @(posedge dst_clk) begin
    if (!dst_seeded) begin
      tb_axi_util_pkg::seed_process("destination driver");
      dst_seeded = 1'b1;
    end
    if (dst_valid && dst_ready) begin
      check_pop(dst_data);
      if (dst_since_up == 0) first_pops++;
      if (dst_edge_armed) begin
        dst_rst_edge_n <= 1'b0;
        dst_edge_armed = 1'b0;
        dst_edge_resets++;
      end
    end
    if (dst_up_seen && !dst_up) purge_all();
    dst_since_up = dst_up ? dst_since_up + 1 : 0;
    dst_up_seen  = dst_up;

    // Ready in the first cycle after every reset, then at random
    dst_ready <= saturate || !dst_up || $urandom_range(99) < pop_pct;
    if (hold_left > 0) begin
      hold_left--;
    end else if (!saturate && $urandom_range(99) < 2) begin
      hold_left = $urandom_range(20);
    end
    dst_hold <= hold_left > 0;
  end

  // Handshake rules seen from outside
  bit checks_on = 1'b0;

  always @(posedge src_clk) begin
    if (checks_on && !src_rst_n && src_ready) fail("source ready while its side is in reset");
  end

  always @(posedge dst_clk) begin
    if (checks_on && !dst_rst_n && dst_valid) fail("destination valid while its side is in reset");
  end

  // RESET GENERATORS
  bit resets_on = 1'b0;

  task automatic pulse_reset(bit src_side);
    int period = src_side ? src_period : dst_period;
    int length;
    case ($urandom_range(
        3
    ))
      0: length = 1 + $urandom_range(period - 1);  // shorter than a cycle
      1: length = period * (1 + $urandom_range(4));
      2: length = period * (5 + $urandom_range(40));
      default: length = period * (1 + $urandom_range(12)) + $urandom_range(period);
    endcase
    if (src_side) begin
      src_rst_raw_n = 1'b0;
      src_resets++;
      #(length);
      src_rst_raw_n = 1'b1;
    end else begin
      dst_rst_raw_n = 1'b0;
      dst_resets++;
      #(length);
      dst_rst_raw_n = 1'b1;
    end
  endtask

  initial begin
    tb_axi_util_pkg::seed_process("source resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(300 * src_period) + 7);
      if (resets_on) pulse_reset(1'b1);
    end
  end

  initial begin
    tb_axi_util_pkg::seed_process("destination resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(300 * dst_period) + 13);
      if (resets_on) pulse_reset(1'b0);
    end
  end

  // At a pushing or popping edge, for 1 to 20 cycles
  initial begin
    tb_axi_util_pkg::seed_process("source edge resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(300 * src_period) + 11);
      src_edge_armed = 1'b1;
      wait (!src_edge_armed || !resets_on);
      src_edge_armed = 1'b0;
      #(src_period * (1 + $urandom_range(19)));
      src_rst_edge_n = 1'b1;
    end
  end

  initial begin
    tb_axi_util_pkg::seed_process("destination edge resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(300 * dst_period) + 17);
      dst_edge_armed = 1'b1;
      wait (!dst_edge_armed || !resets_on);
      dst_edge_armed = 1'b0;
      #(dst_period * (1 + $urandom_range(19)));
      dst_rst_edge_n = 1'b1;
    end
  end

  // Both sides at once, now and then
  initial begin
    tb_axi_util_pkg::seed_process("both resets");
    wait (resets_on);
    while (resets_on) begin
      #($urandom_range(3000 * src_period) + 29);
      if (resets_on) begin
        fork
          pulse_reset(1'b1);
          begin
            #($urandom_range(src_period));
            pulse_reset(1'b0);
          end
        join
      end
    end
  end

  // SEQUENCE
  initial begin
    int  slow_period;
    int  pops_before;
    real rate;

    // Assert after time zero so that every simulator sees the reset edge
    tb_axi_util_pkg::seed_process("sequence");
    #(1);
    src_rst_raw_n = 1'b0;
    dst_rst_raw_n = 1'b0;
    #(10_000);
    checks_on = 1'b1;
    #(10_000);
    src_rst_raw_n = 1'b1;
    #($urandom_range(3000));
    dst_rst_raw_n = 1'b1;

    // Throughput at full rate on both sides
    wait (src_up && dst_up);
    repeat (20) @(posedge dst_clk);
    slow_period = (src_period > dst_period) ? src_period : dst_period;
    pops_before = pops;
    #(ThroughputCycles * slow_period);
    rate = real'(pops - pops_before) / real'(ThroughputCycles);
    $display("tb_cdc_fifo: %0.3f entries per cycle of the slower clock", rate);
    if (rate < 0.97) fail($sformatf("throughput %0.3f is below full rate", rate));

    // Random traffic with resets of either side
    saturate  = 1'b0;
    resets_on = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      push_pct = 20 + $urandom_range(80);
      pop_pct  = 20 + $urandom_range(80);
      #(TrafficTime / 6);
    end
    resets_on = 1'b0;
    wait (src_rst_raw_n && dst_rst_raw_n && src_rst_edge_n && dst_rst_edge_n);

    // Drain
    traffic_on = 1'b0;
    pop_pct = 100;
    wait (src_up && dst_up);
    #(200 * (src_period + dst_period));
    if (src_valid || dst_valid) fail("FIFO did not drain");
    foreach (expected[i]) begin
      if (!expected[i].marked) fail($sformatf("entry %0d never popped", expected[i].value));
    end

    $display(
        "tb_cdc_fifo: %0d pushed, %0d popped, %0d cleared by %0d source and %0d destination resets",
        pushes, pops, cleared, src_resets, dst_resets);
    $display("tb_cdc_fifo: %0d pushes and %0d pops in the first cycle after a reset", first_pushes,
             first_pops);
    $display("tb_cdc_fifo: %0d source resets at a push and %0d destination resets at a pop, %0d of those pushes popped",
             src_edge_resets, dst_edge_resets, cut_popped);
    if (src_resets + dst_resets < MinResets) fail("too few resets");
    if (pops < MinPops) fail("too few pops");
    if (first_pushes < MinResets / 2) fail("too few pushes in the first cycle after a reset");
    if (src_edge_resets < MinEdgeResets || dst_edge_resets < MinEdgeResets) begin
      fail("too few resets at a clock edge");
    end
    // The request shape publishes at the write edge, which shows the stimulus reaches the case
    if (!StagedPublish && cut_popped == 0) fail("no entry pushed at a reset edge was popped");
    if (errors == 0) $display("PASS tb_cdc_fifo");
    $finish;
  end

  initial begin
    #(WatchdogTime);
    $fatal(1, "tb_cdc_fifo: watchdog expired at %0t", $time);
  end

endmodule
