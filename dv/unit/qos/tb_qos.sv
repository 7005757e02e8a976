// QoS regulator test: level map, bucket rate and depth, outstanding limits, random run against a model.
module tb_qos;
  import tmw_pkg::*;

  localparam int MaxPacketFlits = 1 + MaxDataFlits;
  localparam int ResetDepth = int'(TmwCfgDefault.limits.bucket_depth);
  localparam int RateWindow = 256 * 100;
  localparam int RandomCycles = 200000;
  localparam int WatchdogCycles = 2000000;
  localparam int MaxErrors = 10;
  localparam int RatesToMeasure[7] = '{1, 7, 64, 100, 128, 200, 255};

  // DUT
  logic                clk = 1'b0;
  logic                rst_n;
  ni_ctrl_t            ctrl;
  logic     [     3:0] axqos;
  logic     [QosW-1:0] level;
  logic                req_valid;
  logic                req_write;
  logic     [     2:0] req_flits;
  logic                allow;
  logic                inject;
  logic                complete;
  logic                complete_write;

  always #5 clk = ~clk;

  tmw_qos_reg #(
    .Cfg(TmwCfgDefault)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .ctrl_i          (ctrl),
    .axqos_i         (axqos),
    .level_o         (level),
    .req_valid_i     (req_valid),
    .req_write_i     (req_write),
    .req_flits_i     (req_flits),
    .allow_o         (allow),
    .read_room_o     (),
    .write_room_o    (),
    .read_allow_o    (),
    .inject_i        (inject),
    .complete_i      (complete),
    .complete_write_i(complete_write)
  );

  // MODEL
  // Bucket level in 1/256 flit: add the rate, cap at the depth, then spend.
  int bucket;
  int reads;
  int writes;
  int rate;
  int depth;
  int rd_limit;
  int wr_limit;
  int cyc;
  int errors;
  string test_name;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= MaxErrors) $fatal(1, "FAIL %s: too many errors", test_name);
  endtask

  task automatic set_limits(int new_rate, int new_depth, int new_rd_limit, int new_wr_limit);
    rate = new_rate;
    depth = new_depth;
    rd_limit = new_rd_limit;
    wr_limit = new_wr_limit;
    ctrl.bucket_rate = 8'(new_rate);
    ctrl.bucket_depth = 8'(new_depth);
    ctrl.rd_limit = 6'(new_rd_limit);
    ctrl.wr_limit = 6'(new_wr_limit);
  endtask

  function automatic bit model_allow(bit write, int flits);
    if (bucket / 256 < flits) return 1'b0;
    return write ? writes < wr_limit : reads < rd_limit;
  endfunction

  // One cycle with the request and actions set by the caller. The injection
  // happens only when the model allows it, and the design must agree.
  task automatic step(bit valid, bit write, int flits, bit want_inject, bit done, bit done_write,
                      output bit injected);
    bit expected;
    int cap;
    req_valid = valid;
    req_write = write;
    req_flits = 3'(flits);
    expected = valid && model_allow(write, flits);
    injected = expected && want_inject;
    inject = injected;
    complete = done;
    complete_write = done_write;
    #1;
    if (allow !== expected) begin
      fail($sformatf(
           "allow %b, model %b (bucket %0d/256, reads %0d, writes %0d, flits %0d, write %0b)",
           allow,
           expected,
           bucket,
           reads,
           writes,
           flits,
           write
           ));
    end
    @(posedge clk);
    // model update
    cap = ((depth < MaxPacketFlits) ? MaxPacketFlits : depth) * 256;
    bucket = bucket + rate;
    if (bucket > cap) bucket = cap;
    if (injected) begin
      bucket -= flits * 256;
      if (write) writes++;
      else reads++;
    end
    if (done && done_write) writes--;
    if (done && !done_write) reads--;
    #1;
    inject   = 1'b0;
    complete = 1'b0;
    cyc++;
    if (cyc > WatchdogCycles) $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cyc);
  endtask

  task automatic idle(int n);
    bit injected;
    repeat (n) step(1'b0, 1'b0, 1, 1'b0, 1'b0, 1'b0, injected);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    ctrl = '0;
    axqos = '0;
    req_valid = 1'b0;
    req_write = 1'b0;
    req_flits = 3'd1;
    inject = 1'b0;
    complete = 1'b0;
    complete_write = 1'b0;
    set_limits(0, ResetDepth, 0, 0);
    // the bucket starts full at the reset depth of the configuration
    bucket = ((ResetDepth < MaxPacketFlits) ? MaxPacketFlits : ResetDepth) * 256;
    reads  = 0;
    writes = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // LEVEL MAP
  task automatic test_map();
    int table_of[AxQosLevels];
    for (int trial = 0; trial < 8; trial++) begin
      for (int a = 0; a < AxQosLevels; a++) begin
        table_of[a] = (trial == 0) ? a / 4 : (trial == 1) ? 3 - a / 4 : $urandom_range(NumQos - 1);
        ctrl.qos_map[a] = QosW'(table_of[a]);
      end
      for (int a = 0; a < AxQosLevels; a++) begin
        axqos = 4'(a);
        #1;
        if (int'(level) != table_of[a]) begin
          fail($sformatf(
               "map %0d: AxQOS %0d gives level %0d, table says %0d", trial, a, level, table_of[a]));
        end
      end
    end
    $display("level map: 16 AxQOS values under 8 tables checked");
    // back in step with the clock, one time unit after an edge
    @(posedge clk);
    #1;
  endtask

  // RESET FILL
  // With no refill, a full bucket out of reset lets depth / 5 largest packets go.
  task automatic test_reset_fill();
    int got = 0;
    bit injected;
    bit done = 1'b0;
    set_limits(0, ResetDepth, 63, 63);
    for (int n = 0; n < 100; n++) begin
      step(1'b1, 1'b1, MaxPacketFlits, 1'b1, done, 1'b1, injected);
      done = injected;
      got += int'(injected);
    end
    if (done) step(1'b0, 1'b0, 1, 1'b0, 1'b1, 1'b1, injected);
    $display("reset fill: %0d packets of %0d flits went from the bucket of reset depth %0d", got,
             MaxPacketFlits, ResetDepth);
    if (got != ResetDepth / MaxPacketFlits) fail("bucket did not start full at the reset depth");
  endtask

  // BUCKET RATE
  // The requester always waits with a packet and injects whenever allowed,
  // and every packet completes in the next cycle, so only the bucket limits.
  task automatic test_rate(int r);
    int flits;
    int total;
    bit write;
    bit injected;
    bit done;
    bit done_write;
    set_limits(r, 16, 63, 63);
    total = 0;
    done = 1'b0;
    done_write = 1'b0;
    flits = $urandom_range(MaxPacketFlits, 1);
    write = 1'($urandom());
    // a warm-up leaves the bucket nearly empty, then the window counts
    for (int n = -2048; n < RateWindow; n++) begin
      step(1'b1, write, flits, 1'b1, done, done_write, injected);
      done = injected;
      done_write = write;
      if (injected) begin
        if (n >= 0) total += flits;
        flits = $urandom_range(MaxPacketFlits, 1);
        write = 1'($urandom());
      end
    end
    if (done) step(1'b0, 1'b0, 1, 1'b0, 1'b1, done_write, injected);
    $display("bucket rate %0d: %0d flits in %0d cycles, %0.2f flits per 256 cycles", r, total,
             RateWindow, real'(total) * 256.0 / real'(RateWindow));
    if (total > r * (RateWindow / 256) + MaxPacketFlits
        || total < r * (RateWindow / 256) - MaxPacketFlits) begin
      fail($sformatf("bucket rate %0d: %0d flits, programmed %0d", r, total, r * (RateWindow / 256)
           ));
    end
  endtask

  // BUCKET DEPTH
  // After a long idle the bucket holds its depth. A burst of one-flit reads,
  // one a cycle, then runs until the refill falls behind. Each read completes
  // in the cycle after it went.
  task automatic test_depth(int r, int d);
    int burst;
    int expected_burst;
    int full;
    bit injected;
    set_limits(r, d, 63, 63);
    idle(256 * 300 / ((r == 0) ? 1 : r) + 256);
    full = (d < MaxPacketFlits) ? MaxPacketFlits : d;
    // Before burst packet k the bucket holds (full - k) flits plus (k - 1)
    // refills, because the refill of the first cycle is lost at the cap.
    expected_burst = 0;
    for (int k = 0; k < 100000; k++) begin
      int level256 = (k == 0) ? full * 256 : (full - k) * 256 + (k - 1) * r;
      if (level256 < 256) break;
      expected_burst++;
    end
    burst = 0;
    for (int n = 0; n < expected_burst + 16; n++) begin
      step(1'b1, 1'b0, 1, 1'b1, reads > 0, 1'b0, injected);
      if (!injected) break;
      burst++;
    end
    while (reads > 0) step(1'b0, 1'b0, 1, 1'b0, 1'b1, 1'b0, injected);
    $display("bucket depth %0d, rate %0d: burst of %0d one-flit packets after idle (expected %0d)",
             d, r, burst, expected_burst);
    if (burst != expected_burst) fail($sformatf("bucket depth %0d: burst %0d", d, burst));
  endtask

  // CLAMP
  task automatic test_small_depth();
    bit injected;
    bit went = 1'b0;
    set_limits(64, 2, 63, 63);
    for (int n = 0; n < 2000 && !went; n++) begin
      step(1'b1, 1'b1, MaxPacketFlits, 1'b1, 1'b0, 1'b0, injected);
      went = injected;
    end
    if (!went) fail("a largest packet never went with a depth below its size");
    else $display("bucket depth 2: a %0d-flit packet went", MaxPacketFlits);
    step(1'b0, 1'b0, 1, 1'b0, 1'b1, 1'b1, injected);
  endtask

  // OUTSTANDING LIMITS
  task automatic test_limits(int rl, int wl);
    int got;
    bit injected;
    set_limits(255, 255, rl, wl);
    idle(2000);
    // reads up to the read limit while writes stay free, then writes
    got = 0;
    for (int n = 0; n < 70; n++) begin
      step(1'b1, 1'b0, 1, 1'b1, 1'b0, 1'b0, injected);
      got += int'(injected);
    end
    if (got != rl) fail($sformatf("read limit %0d: %0d reads went", rl, got));
    got = 0;
    for (int n = 0; n < 70; n++) begin
      step(1'b1, 1'b1, 1, 1'b1, 1'b0, 1'b0, injected);
      got += int'(injected);
    end
    if (got != wl) fail($sformatf("write limit %0d: %0d writes went", wl, got));
    // a completed read frees a read, never a write
    if (rl > 0) begin
      step(1'b1, 1'b1, 1, 1'b1, 1'b1, 1'b0, injected);
      if (injected) fail("write went at its limit while a read completed");
      step(1'b1, 1'b0, 1, 1'b1, 1'b0, 1'b0, injected);
      if (!injected) fail("read refused after a read completed");
    end
    // a freed write slot counts from the next cycle
    if (wl > 0) begin
      step(1'b1, 1'b1, 1, 1'b1, 1'b1, 1'b1, injected);
      if (injected) fail("write went in the cycle its slot was freed");
      step(1'b1, 1'b1, 1, 1'b1, 1'b0, 1'b0, injected);
      if (!injected) fail("write refused one cycle after a write completed");
    end
    $display("outstanding limits %0d and %0d: held at %0d reads and %0d writes", rl, wl, reads,
             writes);
    while (reads > 0 || writes > 0) begin
      step(1'b0, 1'b0, 1, 1'b0, 1'b1, reads == 0, injected);
    end
  endtask

  // RANDOM
  task automatic test_random();
    bit injected;
    longint went = 0;
    longint refused = 0;
    for (int n = 0; n < RandomCycles; n++) begin
      bit write = 1'($urandom());
      int flits = $urandom_range(MaxPacketFlits, 1);
      bit done = 1'b0;
      bit done_write = 1'($urandom());
      if (n % 5000 == 0) begin
        set_limits($urandom_range(255), $urandom_range(40), $urandom_range(12), $urandom_range(12));
      end
      if (done_write && writes > 0 || !done_write && reads > 0) done = $urandom_range(3) == 0;
      step($urandom_range(3) != 0, write, flits, $urandom_range(4) != 0, done, done_write,
           injected);
      if (injected) went++;
      else if (req_valid) refused++;
    end
    $display("random: %0d packets went, %0d cycles refused", went, refused);
    if (went < 1000 || refused < 1000) fail("random run did not mix allowed and refused cycles");
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = "tb_qos";
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    reset_all();
    if (allow !== 1'b0) fail("allow set out of reset");
    test_map();
    test_reset_fill();
    foreach (RatesToMeasure[i]) test_rate(RatesToMeasure[i]);
    test_depth(50, 20);
    test_depth(3, 64);
    test_depth(128, 255);
    test_depth(200, 8);
    test_small_depth();
    test_limits(3, 5);
    test_limits(0, 1);
    test_limits(32, 32);
    test_random();
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
