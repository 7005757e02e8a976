// Test sequences of the initiator NI testbench, chosen by +test=NAME.

task automatic test_smoke();
  mix.p_unmapped = 0;
  mix.p_exclusive = 0;
  random_traffic(40, 8);
  drain();
  expect_clean();
endtask

// Every burst type, size, length and strobe pattern, DECERR mixed in,
// backpressure on every channel, all targets, then a read back of every write
task automatic test_random();
  random_traffic(500, 40);
  drain();
  read_back();
  expect_clean();
endtask

// Same-ID order across targets whose answers take very different times
task automatic test_order();
  mix.id_count = 2;
  mix.p_unmapped = 8;
  lat_min = 4;
  lat_max = 220;
  svc_max = 40;
  random_traffic(400, 40);
  drain();
  read_back();
  expect_clean();
endtask

// Long INCR bursts split into many pieces, one AXI burst and one B each
task automatic test_long();
  mix.max_len = 255;
  mix.p_unmapped = 2;
  for (int i = 0; i < 60; i++) begin
    while (outstanding() >= 6) @(posedge clk);
    issue(make_txn($urandom_range(1), 1));
  end
  drain();
  read_back();
  expect_clean();
endtask

// A write whose data comes late, then reads to the same target: the reads
// draw their sequence numbers first and no copy arrives early
task automatic test_dr6();
  txn_c w;
  txn_c r[$];
  mix.dst_mask = 16'h0001 << 9;
  for (int k = 0; k < 5; k++) begin
    w = make_txn(1'b1, 1);
    w.w_hold_until = cycle + 300;
    issue(w);
    wait_cycles(5);
    for (int i = 0; i < 8; i++) begin
      txn_c t = make_txn(1'b0);
      r.push_back(t);
      issue(t);
    end
    drain();
    foreach (r[i]) begin
      if (!r[i].completed) fail("read behind a late write never completed");
    end
    r.delete();
  end
  expect_clean();
endtask

// AR to head flit at the router takes one fabric cycle on an idle interface
task automatic test_latency();
  txn_c t;
  p_ready = 100;
  p_ax_valid = 100;
  mix.p_unmapped = 0;
  for (int i = 0; i < 20; i++) begin
    first_head_cycle = -1;
    t = make_txn(1'b0, 1);
    t.user = 1'b0;
    issue(t);
    while (t.issued == 0) @(posedge clk);
    while (first_head_cycle < 0) @(posedge clk);
    if (first_head_cycle - t.issued != 1) begin
      fail($sformatf("AR handshake at %0d, head at the router at %0d", t.issued, first_head_cycle));
    end
    drain();
  end
  expect_clean();
endtask

// 64-byte reads to one target over a 160-cycle fabric round trip. A slot
// lives for that round trip plus the cycles of the interface itself, which
// the check allows up to 20.
task automatic test_throughput();
  longint start;
  longint stop;
  int beats;
  int reads;
  real rate;
  real bound;
  p_ready = 100;
  p_r_ready = 100;
  p_ax_valid = 100;
  p_noise = 0;
  lat_min = 80;
  lat_max = 80;
  svc_max = 0;
  mix.dst_mask = 16'h0001 << 15;
  mix.id_count = 16;
  mix.p_exclusive = 0;
  for (int i = 0; i < 700; i++) begin
    txn_c t = make_txn(1'b0, 1);
    t.size = 3'd4;
    t.len = 8'd3;
    t.addr = (40'd15 << 32) | (40'h20_0000 + AddrW'(i) * 64);
    t.user = 1'b0;
    t.lock = 1'b0;
    t.mapped = 1'b1;
    t.dst = 15;
    t.exp_resp = RespOkay;
    issue(t);
  end
  wait_cycles(600);
  start = cycle;
  reads = 0;
  foreach (all_txns[i]) if (all_txns[i].completed) reads--;
  wait_cycles(2000);
  stop = cycle;
  foreach (all_txns[i]) if (all_txns[i].completed) reads++;
  rate = real'(reads) / real'(stop - start);
  begin
    longint sum = 0;
    int n = 0;
    foreach (all_txns[i]) if (all_txns[i].completed && all_txns[i].issued > start) begin
      sum += all_txns[i].done_at - all_txns[i].issued;
      n++;
    end
    if (n != 0) $display("throughput: AR handshake to last R beat %0d cycles on average", sum / n);
  end
  bound = 32.0 / 180.0;
  $display("throughput: %0d reads of 64 bytes in %0d cycles, %f reads per cycle (one per %f cycles)", reads,
           stop - start, rate, 1.0 / rate);
  if (rate < bound) fail($sformatf("read rate %f below 32 slots over 180 cycles", rate));
  drain();
  expect_clean();
endtask

// Exclusive accesses: up to 64 bytes they keep the lock and get EXOKAY from the
// target model; larger ones go as normal accesses and end OKAY
task automatic test_exclusive();
  mix.p_unmapped = 0;
  for (int i = 0; i < 120; i++) begin
    txn_c t;
    int total;
    t = make_txn($urandom_range(1), 1);
    t.size = 3'($urandom_range(4));
    total = 8 << $urandom_range(4);
    if (total < (1 << t.size)) total = 1 << t.size;
    t.len = 8'(total / (1 << t.size) - 1);
    t.lock = 1'b1;
    t.addr = (AddrW'(t.dst) << 32) | AddrW'(32'h0004_0000 + i * 256);
    t.exp_resp = (total <= 64) ? RespExOkay : RespOkay;
    if (t.write) begin
      t.wdata.delete();
      t.wstrb.delete();
      for (int b = 0; b <= int'(t.len); b++) begin
        int lo;
        int hi;
        logic [15:0] strb;
        t.lanes(b, lo, hi);
        strb = '0;
        for (int k = lo; k <= hi; k++) strb[k] = 1'b1;
        t.wdata.push_back({$urandom, $urandom, $urandom, $urandom});
        t.wstrb.push_back(strb);
      end
    end
    while (outstanding() >= 16) @(posedge clk);
    issue(t);
  end
  drain();
  read_back();
  expect_clean();
endtask

task automatic run_test();
  case (test_name)
    "ini_smoke": test_smoke();
    "ini_random": test_random();
    "ini_order": test_order();
    "ini_long": test_long();
    "ini_dr6": test_dr6();
    "ini_latency": test_latency();
    "ini_throughput": test_throughput();
    "ini_exclusive": test_exclusive();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
