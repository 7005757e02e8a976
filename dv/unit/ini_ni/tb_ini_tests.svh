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

// 64-byte reads to one target over a modelled fabric of 56 cycles each way,
// which with the cycles of the interface itself gives a round trip of about
// 130 cycles from the AR handshake to the last R beat. The rate is judged
// against one read every four cycles.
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
  lat_min = 56;
  lat_max = 56;
  svc_max = 0;
  mix.dst_mask = 16'h0001 << 15;
  mix.id_count = 16;
  mix.p_exclusive = 0;
  for (int i = 0; i < 701; i++) begin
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

    // Round trip of a lone read first
    if (i == 0) begin
      drain();
      $display("throughput: a lone read takes %0d cycles from the AR handshake to the last R beat",
               t.done_at - t.issued);
    end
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
  bound = 1.0 / 4.0;
  $display("throughput: %0d reads of 64 bytes in %0d cycles, %f reads per cycle (one per %f cycles)", reads,
           stop - start, rate, 1.0 / rate);
  if (rate < bound) fail($sformatf("read rate %f below one read every four cycles", rate));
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

// RECOVERY

function automatic void expect_events(string what, int count);
  if (count == 0) fail($sformatf("the scenario produced no %s", what));
endfunction

// Request and response copies lost once per piece at most: every transaction
// completes correctly after its resend and none ends in SLVERR. Writes whose
// response was lost are answered from the response cache.
task automatic test_drop();
  ctrl.timeout = TimeoutW'(400);
  p_drop_req = 25;
  p_drop_rsp = 25;
  random_traffic(500, 40);
  drain();
  read_back();
  expect_events("timeouts", ev_timeout);
  expect_events("resends", ev_resend);
  expect_events("answers from the response cache", cache_answers);
  expect_events("early NACKs", nacks_sent[NackEarly]);
endtask

// One response lost, then many more pieces to the same target: the span rule
// holds new pieces until the resend is answered, and nothing ends in SLVERR
task automatic test_dr2();
  ctrl.timeout = TimeoutW'(300);
  mix.dst_mask = 16'h0001 << 3;
  mix.p_unmapped = 0;
  drop_rsp_dst = 3;
  issue(make_txn(1'b1, 1));
  wait_cycles(100);
  random_traffic(120, 40);
  drain();
  expect_events("resends", ev_resend);
  expect_events("answers from the response cache", cache_answers);
endtask

// Poisoned write data (NACK lost), copies ejected on the way (NACK
// unreachable) and the early copies that follow: no failure ends in SLVERR
task automatic test_nack();
  ctrl.timeout = TimeoutW'(400);
  p_poison_req = 40;
  p_unreach = 20;
  mix.p_write = 60;
  random_traffic(400, 32);
  drain();
  read_back();
  expect_events("lost NACKs", nacks_sent[NackLost]);
  expect_events("unreachable NACKs", nacks_sent[NackUnreachable]);
  expect_events("NACK events", ev_nack);
endtask

// Critical pieces on both paths: a corrupted copy is rejected by its CRC and
// the other one wins, a lost copy costs nothing, a copy held past the lifetime
// is dropped by the target, and every later copy is dropped as a duplicate
task automatic test_critical();
  ctrl.timeout = TimeoutW'(400);
  mix.p_critical = 70;
  p_corrupt_rsp = 60;
  p_drop_req = 20;
  p_drop_rsp = 20;
  p_late_req = 10;
  random_traffic(250, 32);
  drain();
  ctrl.force_critical = 1'b1;
  mix.p_critical = 0;
  random_traffic(150, 32);
  drain();
  ctrl.force_critical = 1'b0;
  read_back();
  expect_events("CRC drops", ev_crc);
  expect_events("duplicate drops", ev_dup);
  expect_events("copies expired at a target", expired_at_target);
endtask

// The slave answers after the timeout: the resend is parked at the target and
// answered with the slave's own status, the write runs once
task automatic test_slow();
  ctrl.timeout = TimeoutW'(300);
  p_slow_svc = 40;
  random_traffic(300, 32);
  drain();
  read_back();
  expect_events("parked resends", parked);
  expect_events("timeouts", ev_timeout);
endtask

// Responses held past the lifetime are dropped as stale and the slot recovers
task automatic test_late();
  ctrl.timeout = TimeoutW'(300);
  p_late_rsp = 30;
  random_traffic(300, 32);
  drain();
  read_back();
  expect_events("stale drops", ev_stale);
endtask

// Every copy to one target is lost: each of its transactions ends with
// exactly one SLVERR after the second failure, the others are untouched
task automatic test_blackhole();
  ctrl.timeout = TimeoutW'(200);
  blackhole_dst = 6;
  for (int i = 0; i < 200; i++) begin
    txn_c t = make_txn($urandom_range(99) < 50);
    if (t.mapped && int'(t.dst) == blackhole_dst) t.exp_resp = RespSlvErr;
    while (outstanding() >= 32) @(posedge clk);
    issue(t);
  end
  drain();
  read_back();
  expect_events("SLVERR events", ev_slverr);
  expect_events("resends", ev_resend);
endtask

// A lost response of a read makes its resend run again after younger reads of
// the same ID have run. Those are repeated, so the data each ID sees never
// goes back in time. Reads of the versioned target return the cycle of their
// execution.
task automatic test_reexec();
  ctrl.timeout = TimeoutW'(1500);
  versioned_dst = 9;
  mix.dst_mask = 16'h0001 << 9;
  mix.id_count = 3;
  mix.p_unmapped = 0;
  mix.p_exclusive = 0;
  p_drop_rsp = 15;
  for (int i = 0; i < 300; i++) begin
    txn_c t = make_txn(1'b0, 1);
    t.size = 3'd4;
    t.len = 8'((4 << $urandom_range(2)) - 1);
    t.addr = (40'd9 << 32) | AddrW'(32'h0020_0000 + i * 256);
    t.user = $urandom_range(7) == 0;
    while (outstanding() >= 16) @(posedge clk);
    issue(t);
  end
  drain();
  expect_events("re-executions at the target", reexecutions);
  expect_events("version checks", version_checks);
endtask

// The local router dies under traffic: every transaction outstanding then, and
// every one that arrives while it is dead, ends with one SLVERR at most. After
// it comes back, traffic completes normally.
task automatic test_local_dead();
  longint dead_from;
  longint dead_to;
  int during;
  ctrl.timeout = TimeoutW'(400);
  random_traffic(150, 32);
  wait_cycles(50);
  foreach (all_txns[i]) all_txns[i].slverr_ok = 1'b1;
  local_dead <= 1'b1;
  dead_from = cycle + 1;
  for (int i = 0; i < 40; i++) begin
    txn_c t = make_txn($urandom_range(1));
    t.slverr_ok = 1'b1;
    issue(t);
    wait_cycles(5);
  end
  wait_cycles(200);
  foreach (all_txns[i]) all_txns[i].slverr_ok = 1'b1;
  local_dead <= 1'b0;
  dead_to = cycle;
  restore <= 1'b1;
  @(posedge clk);
  restore <= 1'b0;
  drain();
  random_traffic(200, 32);
  drain();
  read_back();
  expect_events("SLVERR events", ev_slverr);

  // Requests taken while the router was dead end with SLVERR, DECERR aside
  during = 0;
  foreach (all_txns[i]) begin
    txn_c t = all_txns[i];
    if (t.issued > dead_from && t.issued < dead_to && t.mapped) begin
      during++;
      if (t.got_resp != RespSlvErr) fail($sformatf("%s taken while dead ended with %0d", t.text(), t.got_resp));
    end
  end
  expect_events("requests taken while dead", during);
endtask

// The endpoint side is reset under traffic: nothing is returned for the lost
// transactions, new requests wait until every slot is free, and an access in
// the first cycle after the reset completes normally
task automatic test_ep_reset();
  txn_c first;
  ctrl.timeout = TimeoutW'(400);
  p_drop_rsp = 10;
  random_traffic(120, 32);
  wait_cycles(30);
  ep_reset <= 1'b1;
  @(posedge clk);
  foreach (ar_queue[i]) ar_queue[i].abandoned = 1'b1;
  foreach (aw_queue[i]) aw_queue[i].abandoned = 1'b1;
  ar_queue.delete();
  aw_queue.delete();
  w_queue.delete();
  w_beat = 0;
  foreach (active[i]) begin
    active[i].abandoned = 1'b1;
    abandoned.push_back(active[i]);
  end
  active.delete();
  for (int i = 0; i < NumIds; i++) begin
    rd_expect[i].delete();
    wr_expect[i].delete();
  end
  wait_cycles(100);
  first = make_txn(1'b0, 1);
  issue(first);
  ep_reset <= 1'b0;
  drain();
  random_traffic(200, 32);
  drain();
  read_back();
endtask

// Paths ruled out by the source router's own registers: with its east link
// dead, pieces to the east take YX; with every link dead, pieces to other
// tiles end at once with SLVERR and no sequence number
task automatic test_path();
  int remote_done;
  dr[PortE] <= '0;
  wait_cycles(4);
  random_traffic(200, 32);
  drain();
  for (int d = 0; d < 4; d++) dr[d] <= '0;
  wait_cycles(4);
  for (int i = 0; i < 60; i++) begin
    txn_c t = make_txn($urandom_range(1));
    if (t.mapped && t.dst != Tile) t.exp_resp = RespSlvErr;
    while (outstanding() >= 16) @(posedge clk);
    issue(t);
  end
  drain();
  remote_done = copies_seen;
  for (int d = 0; d < 4; d++) dr[d] <= edge_distance(tile_coord(Tile), port_e'(d));
  restore <= 1'b1;
  @(posedge clk);
  restore <= 1'b0;
  random_traffic(200, 32);
  drain();
  read_back();
  expect_events("SLVERR events", ev_slverr);
endtask

// PROTOCOL CASES
// Directed forms of the protocol model's counterexamples that concern the
// initiator side. Target 9 is idempotent.

function automatic rule_c add_rule(bit response, int d, int seq, int attempt, rule_action_e action,
                                   longint hold = 0, int skip = 0, int alg = -1);
  rule_c r = new();
  r.response = response;
  r.dst = d;
  r.seq = SeqW'(seq);
  r.attempt = attempt;
  r.action = action;
  r.hold = hold;
  r.skip = skip;
  r.alg = alg;
  rules.push_back(r);
  return r;
endfunction

function automatic txn_c line_read(int d, int line, logic [IdW-1:0] id);
  txn_c t = make_txn(1'b0, 1);
  t.id = id;
  t.size = 3'd4;
  t.len = 8'd3;
  t.addr = (AddrW'(d) << 32) | AddrW'(32'h0030_0000 + line * 64);
  t.user = 1'b0;
  t.lock = 1'b0;
  t.mapped = 1'b1;
  t.dst = tile_t'(d);
  t.exp_resp = RespOkay;
  return t;
endfunction

task automatic wait_done(txn_c t, int limit = 20_000);
  longint start = cycle;
  while (!t.completed && cycle - start < limit) @(posedge clk);
  if (!t.completed) fail($sformatf("%s did not complete within %0d cycles", t.text(), limit));
endtask

task automatic quiet_fabric();
  p_noise = 0;
  lat_min = 4;
  lat_max = 16;
  svc_max = 8;
  mix.p_unmapped = 0;
  mix.p_exclusive = 0;
  mix.p_critical = 0;
  mix.id_count = 1;
endtask

// Every request to the target vanishes while the source gives up on more than
// half the sequence space. No more than the cap is drawn past the confirmed
// number, the held pieces end with SLVERR without a sequence number, and after
// the fault a sync lets a write and a read of its data through.
task automatic test_confirm_cap();
  int   given_up;
  txn_c capped_reads[$];
  txn_c w;
  txn_c r;
  ctrl.timeout = TimeoutW'(96);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 9;
  mix.max_len = 0;
  mix.strobe_mode = 1;
  blackhole_dst = 9;
  for (int i = 0; i < (1 << (SeqW - 1)) + 4; i++) begin
    txn_c t = make_txn(1'b1, 1);
    t.exp_resp = RespSlvErr;
    while (outstanding() >= 40) @(posedge clk);
    issue(t);
  end
  drain(400_000);

  // Reads held by the cap end the same way
  for (int i = 0; i < 3; i++) begin
    txn_c t = make_txn(1'b0, 1);
    t.exp_resp = RespSlvErr;
    issue(t);
    capped_reads.push_back(t);
  end
  drain();
  given_up = 0;
  foreach (all_txns[i]) if (all_txns[i].copies == 0 && all_txns[i].got_resp == RespSlvErr) given_up++;
  foreach (capped_reads[i]) begin
    if (capped_reads[i].copies != 0) fail($sformatf("%s was sent past the cap", capped_reads[i].text()));
  end
  foreach (all_txns[i]) begin
    if (all_txns[i].copies == 0 && !slverr_addr.exists(all_txns[i].addr)) begin
      fail($sformatf("%s ended at the cap without an error record of its address", all_txns[i].text()));
    end
  end
  $display("confirm_cap: %0d drawn, %0d pieces ended at the cap, %0d syncs", tb_next[9], given_up, syncs_seen);
  if (tb_next[9] != SeqW'(Cap)) fail($sformatf("%0d sequence numbers drawn before the cap, %0d expected",
                                               tb_next[9], Cap));
  expect_events("pieces ended at the cap", given_up);
  expect_events("syncs", syncs_seen);

  blackhole_dst = -1;
  stale_at_target = 0;
  cache_answers = 0;
  w = make_txn(1'b1, 1);
  issue(w);
  wait_done(w);
  r = new();
  r.serial = serial++;
  r.write = 1'b0;
  r.id = w.id;
  r.addr = w.addr;
  r.len = w.len;
  r.size = w.size;
  r.burst = w.burst;
  r.lock = 1'b0;
  r.cache = w.cache;
  r.prot = w.prot;
  r.qos = w.qos;
  r.user = 1'b0;
  r.mapped = 1'b1;
  r.dst = w.dst;
  r.exp_resp = RespOkay;
  issue(r);
  drain();
  if (w.got_resp != RespOkay || r.got_resp != RespOkay) fail("write or read after the fault not OKAY");
  expect_events("sync acknowledges", sync_acks);
  expect_events("syncs that moved the expected number", syncs_moved);
  if (stale_at_target != 0) fail($sformatf("%0d copies stale at the target after the sync", stale_at_target));
  if (cache_answers != 0) fail("answer from the response cache after the sync");
endtask

// Built with a cap of 8. Responses are held so the cap binds, the first sync
// waits in the fabric almost for its lifetime while the cap lifts and new
// writes move the target past its base. The target leaves its expected number
// alone, and every write runs once and ends OKAY.
task automatic test_late_sync();
  if (Cap > 64) fail("ini_late_sync needs the test build with a lowered cap");
  ctrl.timeout = TimeoutW'(400);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 9;
  mix.p_write = 100;
  hold_rsp_dst = 9;
  hold_rsp_cycles = 150;
  hold_rsp_count = 2 * Cap;
  hold_sync_cycles = 400 - 2 * lat_max - 20;
  random_traffic(20 * Cap, 40);
  drain();
  read_back();
  expect_events("syncs", syncs_seen);
  expect_events("syncs that found the target past their base", syncs_behind);
  if (syncs_moved != 0) fail("a late sync moved the target's expected number");
endtask

// R0 runs and its response is lost. R1's first copy is lost and its resend is
// held in the fabric. R0's resend runs again, so R1 is repeated, and the
// repeat is ejected as unreachable, which is R1's second failure. R2 then
// passes R1, and R1's held resend arrives last.
task automatic test_repeat_give_up();
  txn_c r0;
  txn_c r1;
  txn_c r2;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  versioned_dst = 9;
  void'(add_rule(1'b1, 9, 0, -1, RuleDrop));
  void'(add_rule(1'b0, 9, 1, 0, RuleDrop));
  void'(add_rule(1'b0, 9, 1, 1, RuleHold, 1200));
  void'(add_rule(1'b0, 9, 1, 1, RuleUnreach));
  r0 = line_read(9, 0, 2);
  r1 = line_read(9, 1, 2);
  r1.exp_resp = RespSlvErr;
  issue(r0);
  wait_cycles(3);
  issue(r1);
  wait_done(r1);
  r2 = line_read(9, 2, 2);
  issue(r2);
  drain();
  while (late_requests.size() != 0) @(posedge clk);
  wait_cycles(100);
  foreach (rules[i]) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (r0.got_resp != RespOkay || r1.got_resp != RespSlvErr || r2.got_resp != RespOkay) begin
    fail($sformatf("responses %0d %0d %0d, expected OKAY SLVERR OKAY", r0.got_resp, r1.got_resp, r2.got_resp));
  end
  expect_events("re-executions", reexecutions);
  expect_events("unreachable NACKs", nacks_sent[NackUnreachable]);
endtask

// R0 runs and its response is lost, R1's first copy is held in the fabric.
// R0's resend runs again with newer data, R1 is repeated and the repeat runs
// first. R1's data is not older than R0's.
task automatic test_repeat_overtake();
  txn_c r0;
  txn_c r1;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  versioned_dst = 9;
  void'(add_rule(1'b1, 9, 0, -1, RuleDrop));
  void'(add_rule(1'b0, 9, 1, 0, RuleHold, 900));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 1);
  issue(r0);
  wait_cycles(100);
  issue(r1);
  drain();
  while (late_requests.size() != 0) @(posedge clk);
  wait_cycles(100);
  foreach (rules[i]) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (r0.got_resp != RespOkay || r1.got_resp != RespOkay) fail("R0 or R1 not OKAY");
  if (r1.done_at < r0.done_at) fail("R1 completed before R0");
  expect_events("re-executions", reexecutions);
  if (version_checks < 8) fail($sformatf("%0d version checks, 8 beats expected", version_checks));
endtask

// A critical write whose XY copy is ejected as unreachable: the NACK names the
// XY copy, the YX copy completes, and no resend or timeout follows. The XY
// path of the target is then marked failed, so the next write goes on YX.
task automatic test_nack_copy();
  txn_c w;
  txn_c n;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 9;
  mix.max_len = 3;
  void'(add_rule(1'b0, 9, 0, 0, RuleUnreach, 0, 0, int'(AlgXy)));
  w = make_txn(1'b1, 1);
  w.user = 1'b1;
  issue(w);
  drain();
  n = make_txn(1'b1, 1);
  issue(n);
  drain();
  if (!rules[0].used) fail("the XY copy was never ejected");
  if (w.got_resp != RespOkay || n.got_resp != RespOkay) fail("write not OKAY");
  if (ev_nack != 1 || ev_unreach != 1) fail($sformatf("%0d NACK and %0d unreachable events, one each expected",
                                                      ev_nack, ev_unreach));
  if (ev_resend != 0 || ev_timeout != 0) fail("a resend or timeout after a NACK of one critical copy");
  if (last_alg[9] != AlgYx) fail("the write after the unreachable NACK did not take YX");
endtask

// R0 runs and its response is lost. R1 runs after it, and its response is held
// in the fabric, still young, until R0's resend has run again. R1 waits then,
// so it is repeated and its held response is refused: R1's data is not older
// than R0's.
task automatic test_repeat_waiting();
  txn_c r0;
  txn_c r1;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  versioned_dst = 9;
  void'(add_rule(1'b1, 9, 0, -1, RuleDrop));
  void'(add_rule(1'b1, 9, 1, -1, RuleHold, 220));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 1);
  issue(r0);
  wait_cycles(150);
  issue(r1);
  drain();
  foreach (rules[i]) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (r0.got_resp != RespOkay || r1.got_resp != RespOkay) fail("R0 or R1 not OKAY");
  expect_events("re-executions", reexecutions);
  if (executions != 4) fail($sformatf("%0d executions, 4 expected (R0 twice, R1 and its repeat)", executions));
  if (version_checks != 8) fail($sformatf("%0d version checks, 8 beats expected", version_checks));
endtask

// R0's response and R1's request are lost on XY. C2, critical, has its XY copy
// refused as unreachable, which rules XY out, and its YX copy NACKed early, so
// it waits to go again behind R0 and R1. Both time out and are resent on YX,
// R0 runs again and R1 is repeated. With no copy left on XY the destination
// has changed to YX, so the repeat goes there. On XY it would be refused as
// unreachable and R1 would end in SLVERR after its second failure.
task automatic test_repeat_switch();
  txn_c r0;
  txn_c r1;
  txn_c c2;
  rule_c repeat_on_xy;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  versioned_dst = 9;
  void'(add_rule(1'b1, 9, 0, 0, RuleDrop));
  void'(add_rule(1'b0, 9, 1, 0, RuleDrop));
  void'(add_rule(1'b0, 9, 2, 0, RuleUnreach, 0, 0, int'(AlgXy)));
  repeat_on_xy = add_rule(1'b0, 9, 1, 1, RuleUnreach, 0, 0, int'(AlgXy));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 1);
  c2 = line_read(9, 2, 2);
  c2.user = 1'b1;
  issue(r0);
  wait_cycles(20);
  issue(r1);
  wait_cycles(20);
  issue(c2);
  drain();
  while (late_requests.size() != 0) @(posedge clk);
  wait_cycles(100);
  for (int i = 0; i < 3; i++) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (repeat_on_xy.used) fail("a copy of R1 with the attempt bit went on XY after XY was ruled out");
  if (r0.got_resp != RespOkay || r1.got_resp != RespOkay || c2.got_resp != RespOkay) begin
    fail($sformatf("responses %0d %0d %0d, expected OKAY OKAY OKAY", r0.got_resp, r1.got_resp, c2.got_resp));
  end
  expect_events("re-executions", reexecutions);
  expect_events("early NACKs", nacks_sent[NackEarly]);
  if (last_alg[9] != AlgYx) fail("the last copy to target 9 did not take YX");
endtask

// R0 runs and its response is lost, R1's first copy is lost, and H, of another
// ID, is held on XY and NACKed early, so it keeps XY as the destination's
// algorithm while it waits behind R1. R0 and R1 time out, which sets the XY
// health bit, and are resent on YX. R1's answer is held until R0 has run
// again, so R1 is repeated while H still holds XY. The repeat must take YX, the
// preferred algorithm. On XY it would be refused as unreachable, R1's second
// failure, and R1 would end in SLVERR.
task automatic test_repeat_health();
  txn_c  r0;
  txn_c  r1;
  txn_c  h;
  rule_c repeat_on_xy;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  versioned_dst = 9;
  void'(add_rule(1'b1, 9, 0, 0, RuleDrop));
  void'(add_rule(1'b0, 9, 1, 0, RuleDrop));
  void'(add_rule(1'b0, 9, 2, 0, RuleHold, 200, 0, int'(AlgXy)));
  void'(add_rule(1'b1, 9, 1, 0, RuleHold, 150));
  repeat_on_xy = add_rule(1'b0, 9, 1, 1, RuleUnreach, 0, 0, int'(AlgXy));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 1);
  h = line_read(9, 2, 2);
  issue(r0);
  wait_cycles(20);
  issue(r1);
  wait_cycles(20);
  issue(h);
  drain();
  while (late_requests.size() != 0 || late_responses.size() != 0) @(posedge clk);
  wait_cycles(100);
  for (int i = 0; i < 4; i++) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (repeat_on_xy.used) fail("R1 was repeated on XY after its health bit was set");
  if (r0.got_resp != RespOkay || r1.got_resp != RespOkay || h.got_resp != RespOkay) begin
    fail($sformatf("responses %0d %0d %0d, expected OKAY OKAY OKAY", r0.got_resp, r1.got_resp, h.got_resp));
  end
  if (ev_timeout != 2) fail($sformatf("%0d timeouts, two expected (R0 and R1)", ev_timeout));
  if (reexecutions != 2) fail($sformatf("%0d re-executions, two expected (R0's resend and R1's repeat)",
                                        reexecutions));
  expect_events("early NACKs", nacks_sent[NackEarly]);
  if (version_checks != 12) fail($sformatf("%0d version checks, 12 beats expected", version_checks));
endtask

// Target 14 lies east and north of the source, so a dead north register rules
// YX out and leaves XY. With it dead, R0 runs and its response is lost, and
// R1's first copy is lost. Both time out and are resent on XY, R0's resend is
// held and R1's answer is held longer. A restore then brings YX back and clears
// the health bits, and P, of another ID, is refused on XY as unreachable, which
// sets the XY health bit while R0's and R1's resends still hold XY. R0 runs
// again, so R1 is repeated once its own answer is in, and R1 then holds the
// last copy on the destination's algorithm, the one it last sent on. Its repeat
// must take YX. On XY it would be refused, R1's second failure, and R1 would
// end in SLVERR.
task automatic test_repeat_own_path();
  txn_c   r0;
  txn_c   r1;
  txn_c   p;
  rule_c  repeat_on_xy;
  longint start;
  ctrl.timeout = TimeoutW'(600);
  quiet_fabric();
  versioned_dst = 14;
  void'(add_rule(1'b1, 14, 0, 0, RuleDrop));
  void'(add_rule(1'b0, 14, 1, 0, RuleDrop));
  void'(add_rule(1'b0, 14, 0, 1, RuleHold, 200, 0, int'(AlgXy)));
  void'(add_rule(1'b1, 14, 1, 0, RuleHold, 350));
  void'(add_rule(1'b0, 14, 2, 0, RuleUnreach, 0, 0, int'(AlgXy)));
  repeat_on_xy = add_rule(1'b0, 14, 1, 1, RuleUnreach, 0, 1, int'(AlgXy));
  r0 = line_read(14, 0, 1);
  r1 = line_read(14, 1, 1);
  p = line_read(14, 2, 2);
  issue(r0);
  wait_cycles(20);
  issue(r1);
  wait_cycles(20);
  dr[PortN] <= '0;

  start = cycle;
  while ((r0.copies < 2 || r1.copies < 2) && cycle - start < 2000) @(posedge clk);
  if (r0.copies < 2 || r1.copies < 2) fail("R0 or R1 was not resent");
  if (last_alg[14] != AlgXy) fail("R1's resend did not take XY while YX was ruled out");
  dr[PortN] <= edge_distance(tile_coord(Tile), PortN);
  restore <= 1'b1;
  @(posedge clk);
  restore <= 1'b0;
  wait_cycles(10);
  issue(p);
  drain();
  while (late_requests.size() != 0 || late_responses.size() != 0) @(posedge clk);
  wait_cycles(100);
  for (int i = 0; i < 5; i++) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (repeat_on_xy.used) fail("R1 was repeated on XY after its health bit was set");
  if (r0.got_resp != RespOkay || r1.got_resp != RespOkay || p.got_resp != RespOkay) begin
    fail($sformatf("responses %0d %0d %0d, expected OKAY OKAY OKAY", r0.got_resp, r1.got_resp, p.got_resp));
  end
  if (reexecutions != 2) fail($sformatf("%0d re-executions, two expected (R0's resend and R1's repeat)",
                                        reexecutions));
  if (version_checks != 12) fail($sformatf("%0d version checks, 12 beats expected", version_checks));
  if (last_alg[14] != AlgYx) fail("the last copy to target 14 did not take YX");
endtask

// R0's copies are lost on XY and then on YX, so R0 ends with SLVERR after two
// timeouts. R1's first copy is lost on XY too, and its resend on YX arrives
// while R0 has not run, so it is NACKed early. A restore then clears the
// health bits, and R0's second timeout sets the YX health bit. Once R0 has
// ended, R1's early copy is due. It must leave on the preferred algorithm, XY.
// On YX it is refused as unreachable, R1's second failure, and R1 ends with
// SLVERR although XY is healthy.
task automatic test_early_health();
  txn_c  r0;
  txn_c  r1;
  rule_c early_on_yx;
  longint start;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  void'(add_rule(1'b0, 9, 0, 0, RuleDrop, 0, 0, int'(AlgXy)));
  void'(add_rule(1'b0, 9, 0, 1, RuleDrop, 0, 0, int'(AlgYx)));
  void'(add_rule(1'b0, 9, 1, 0, RuleDrop, 0, 0, int'(AlgXy)));
  early_on_yx = add_rule(1'b0, 9, 1, 1, RuleUnreach, 0, 1, int'(AlgYx));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 2);
  r0.exp_resp = RespSlvErr;
  issue(r0);
  wait_cycles(20);
  issue(r1);

  start = cycle;
  while (nacks_sent[NackEarly] == 0 && cycle - start < 2000) @(posedge clk);
  if (nacks_sent[NackEarly] == 0) fail("R1's resend was never NACKed early");
  if (r0.completed) fail("R0 ended before R1's resend was NACKed early");
  restore <= 1'b1;
  @(posedge clk);
  restore <= 1'b0;
  wait_done(r0, 2000);
  wait_done(r1, 2000);
  drain();
  for (int i = 0; i < 3; i++) if (!rules[i].used) fail($sformatf("fault rule %0d never applied", i));
  if (early_on_yx.used) fail("R1's early copy was sent again on YX after a restore left XY healthy");
  if (r0.got_resp != RespSlvErr) fail($sformatf("R0 ended with %0d, SLVERR expected", r0.got_resp));
  if (r1.got_resp != RespOkay) fail($sformatf("R1 ended with %0d, OKAY expected", r1.got_resp));
  if (ev_timeout != 3) fail($sformatf("%0d timeouts, three expected (R0 twice, R1 once)", ev_timeout));
  if (nacks_sent[NackEarly] != 1) fail($sformatf("%0d early NACKs, one expected", nacks_sent[NackEarly]));
  if (last_alg[9] != AlgXy) fail("R1's last copy did not take XY");
endtask

// Twelve single-piece reads and writes to target 9, whose copies all vanish,
// are waiting when the local router dies, so each of them ends with SLVERR in
// the same cycle. The error manager's SLVERR counter must equal the number of
// SLVERR responses the master saw, and the first error must name the piece of
// the lowest slot with its own sequence number and address, with OVERFLOW set.
task automatic test_slverr_count();
  txn_c        waiting[$];
  txn_c        lowest;
  int          seen;
  logic [31:0] count;
  logic [31:0] first;
  logic [31:0] first_seq;
  logic [31:0] addr_lo;
  logic [31:0] addr_hi;
  longint      start;
  ctrl.timeout = TimeoutW'(2000);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 9;
  mix.max_len = 0;
  mix.strobe_mode = 1;
  mix.id_count = 4;
  blackhole_dst = 9;
  for (int i = 0; i < 12; i++) begin
    txn_c t = (i % 3 == 2) ? make_txn(1'b1, 1) : line_read(9, i, IdW'(i % 4));
    t.exp_resp = RespSlvErr;
    issue(t);
    waiting.push_back(t);
  end
  start = cycle;
  foreach (waiting[i]) begin
    while (waiting[i].copies == 0 && cycle - start < 2000) @(posedge clk);
    if (waiting[i].copies == 0) fail($sformatf("%s never left", waiting[i].text()));
  end
  wait_cycles(10);
  if (ev_slverr != 0) fail("SLVERR before the router died");

  local_dead <= 1'b1;
  wait_cycles(20);
  local_dead <= 1'b0;
  restore <= 1'b1;
  @(posedge clk);
  restore <= 1'b0;
  drain();
  wait_cycles(10);

  seen = 0;
  lowest = null;
  foreach (waiting[i]) begin
    if (waiting[i].got_resp == RespSlvErr) seen++;
    if (lowest == null || waiting[i].tag < lowest.tag) lowest = waiting[i];
  end
  err_read(OffCntIni + 10'(CodeSlverr), count);
  err_read(OffErrFirst, first);
  err_read(OffErrFirstSeq, first_seq);
  err_read(OffErrFirstAddrLo, addr_lo);
  err_read(OffErrFirstAddrHi, addr_hi);
  $display("slverr_count: %0d SLVERR responses, %0d SLVERR events (%0d in the busiest cycle), counter %0d",
           seen, ev_slverr, slverr_most, count);
  if (seen != 12) fail($sformatf("%0d SLVERR responses, twelve expected", seen));
  if (slverr_most != 12) fail($sformatf("%0d SLVERR events in the busiest cycle, twelve expected", slverr_most));
  if (ev_slverr != seen) fail($sformatf("%0d SLVERR events for %0d SLVERR responses", ev_slverr, seen));
  if (count != 32'(seen)) fail($sformatf("SLVERR counter %0d after %0d SLVERR responses", count, seen));
  if (!first[0] || first[9:8] != 2'(UnitIniCode) || first[15:12] != 4'(Tile) || first[27:24] != 4'(CodeSlverr)) begin
    fail($sformatf("first error %h, a SLVERR of this initiator expected", first));
  end
  if (!first[1]) fail("OVERFLOW clear although twelve errors arrived in the capture cycle");
  if (first_seq[SeqW-1:0] != seq_of(lowest) || {addr_hi[7:0], addr_lo} != lowest.addr) begin
    fail($sformatf("first error seq %0d addr %h, expected seq %0d addr %h of %s in slot %0d", first_seq,
                   {addr_hi[7:0], addr_lo}, seq_of(lowest), lowest.addr, lowest.text(), lowest.tag));
  end
endtask

// A short endpoint reset while every answer is still on its way: the answers
// of the old transactions are dropped, and requests taken after the reset wait
// until every slot is free, so none of them gets an old answer.
task automatic test_ep_reset_short();
  longint reset_end;
  ctrl.timeout = TimeoutW'(800);
  lat_min = 100;
  lat_max = 150;
  mix.p_unmapped = 0;
  random_traffic(40, 32);
  wait_cycles(10);
  ep_reset <= 1'b1;
  @(posedge clk);
  foreach (ar_queue[i]) ar_queue[i].abandoned = 1'b1;
  foreach (aw_queue[i]) aw_queue[i].abandoned = 1'b1;
  ar_queue.delete();
  aw_queue.delete();
  w_queue.delete();
  w_beat = 0;
  foreach (active[i]) begin
    active[i].abandoned = 1'b1;
    abandoned.push_back(active[i]);
  end
  active.delete();
  for (int i = 0; i < NumIds; i++) begin
    rd_expect[i].delete();
    wr_expect[i].delete();
  end
  wait_cycles(2);
  ep_reset <= 1'b0;
  reset_end = cycle;
  random_traffic(60, 32);
  drain();
  begin
    longint first = -1;
    foreach (all_txns[i]) begin
      if (!all_txns[i].abandoned && all_txns[i].issued > reset_end && (first < 0 || all_txns[i].issued < first)) begin
        first = all_txns[i].issued;
      end
    end
    $display("ep_reset_short: last old answer %0d, first new request %0d cycles after the reset",
             last_old_answer - reset_end, first - reset_end);
    if (last_old_answer <= reset_end) fail("no answer of an old transaction came after the reset");
    if (first <= last_old_answer) fail("a request was taken before the last answer of the old ones had come");
  end
  read_back();
endtask

// The master leaves every field it may leave open unknown: the request
// channels while VALID is low and the write bytes without a strobe. No flit
// may carry an unknown bit (an assertion in the sender), and every result
// must be as in ini_random.
task automatic test_xfill();
  x_fill = 1'b1;
  random_traffic(300, 40);
  drain();
  read_back();
  expect_clean();
endtask

// Outstanding limits of 3 reads and 2 writes while no target answers:
// exactly that many pieces of each kind leave, whatever the order in which
// the master offers them, and raising the limits lets exactly the difference
// through.
task automatic test_qos_limit();
  int reads;
  int writes;
  ctrl.timeout = TimeoutW'(2000);
  ctrl.rd_limit = 6'd3;
  ctrl.wr_limit = 6'd2;
  quiet_fabric();
  blackhole_dst = 9;
  mix.dst_mask = 16'h0001 << 9;
  mix.id_count = 4;
  for (int i = 0; i < 14; i++) begin
    txn_c t = line_read(9, i, IdW'(i % 4));
    if (i % 7 >= 4) begin
      t = make_txn(1'b1, 1);
      t.exp_resp = RespSlvErr;
    end
    t.exp_resp = RespSlvErr;
    issue(t);
  end
  wait_cycles(300);
  count_first_sends(reads, writes);
  $display("qos_limit: limits 3 and 2, %0d reads and %0d writes sent", reads, writes);
  if (reads != 3 || writes != 2) fail($sformatf("%0d reads and %0d writes sent, limits 3 and 2", reads, writes));
  ctrl.rd_limit = 6'd5;
  ctrl.wr_limit = 6'd4;
  wait_cycles(200);
  count_first_sends(reads, writes);
  $display("qos_limit: limits 5 and 4, %0d reads and %0d writes sent", reads, writes);
  if (reads != 5 || writes != 4) fail($sformatf("%0d reads and %0d writes sent, limits 5 and 4", reads, writes));
  ctrl.rd_limit = 6'd63;
  ctrl.wr_limit = 6'd63;
  drain();
endtask

// Built with a cap of 8. Eight writes to tile 10 go on XY and their responses
// are held, so the cap binds. The source's east register then falls, which
// rules XY out while the destination's algorithm is still XY because copies
// are out on it. The sync goes on YX, and every write ends OKAY.
task automatic test_sync_other();
  if (Cap > 64) fail("ini_sync_other needs the test build with a lowered cap");
  ctrl.timeout = TimeoutW'(800);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 10;
  mix.max_len = 0;
  hold_rsp_dst = 10;
  hold_rsp_cycles = 400;
  hold_rsp_count = Cap;
  for (int i = 0; i < Cap; i++) issue(make_txn(1'b1, 1));
  wait_cycles(60);
  if (tb_next[10] != SeqW'(Cap)) fail($sformatf("%0d pieces drawn before the fault, %0d expected", tb_next[10], Cap));
  dr[PortE] <= '0;
  wait_cycles(4);
  issue(make_txn(1'b1, 1));
  drain();
  expect_events("syncs", syncs_seen);
  if (first_sync_alg != AlgYx) fail("the sync did not take YX while XY was ruled out");
endtask

// A re-send to a destination that the source's own registers rule out on both
// algorithms. Each such re-send is a failure, and the slot that fails twice is
// answered with SLVERR and reported once, with its own sequence number and
// address. An early copy runs into it first (R1, ended by two re-sends without
// a route), then the resend of a write whose copy was lost (W, a timeout and
// one re-send without a route).
function automatic logic [SeqW-1:0] seq_of(txn_c t);
  foreach (seq_owner[k]) if (seq_owner[k] == t) return k[SeqW-1:0];
  fail($sformatf("%s never drew a sequence number", t.text()));
  return '0;
endfunction

task automatic set_links(bit alive);
  for (int d = 0; d < 4; d++) dr[d] <= alive ? edge_distance(tile_coord(Tile), port_e'(d)) : '0;
  wait_cycles(4);
endtask

function automatic void expect_report(string what, event_report_t reports[$], txn_c t);
  if (reports.size() != 1) begin
    fail($sformatf("%0d %s events for %s, one expected", reports.size(), what, t.text()));
  end else if (reports[0].seq != seq_of(t) || reports[0].addr != t.addr) begin
    fail($sformatf("%s event reports seq %0d addr %h, expected seq %0d addr %h of %s", what, reports[0].seq,
                   reports[0].addr, seq_of(t), t.addr, t.text()));
  end
endfunction

function automatic void expect_record(int code, txn_c t);
  if (!record_valid) fail("no error captured");
  else if (record_code != code || record_seq != seq_of(t) || record_addr != t.addr) begin
    fail($sformatf("first error code %0d seq %0d addr %h, expected code %0d seq %0d addr %h", record_code,
                   record_seq, record_addr, code, seq_of(t), t.addr));
  end
endfunction

task automatic test_noroute();
  txn_c r0;
  txn_c r1;
  txn_c w;
  int   nacks;
  int   resends;
  longint start;
  ctrl.timeout = TimeoutW'(300);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 9;
  mix.max_len = 0;
  mix.strobe_mode = 1;

  // R0's copy is held, so R1 arrives first and is NACKed early. The links die
  // before R0 completes, and R1's early copy is due only then.
  void'(add_rule(1'b0, 9, 0, 0, RuleHold, 200));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 2);
  r1.exp_resp = RespSlvErr;
  issue(r0);
  issue(r1);
  start = cycle;
  while (ev_nack == 0 && cycle - start < 1000) @(posedge clk);
  if (ev_nack == 0) fail("R1 was never NACKed early");
  if (r0.completed) fail("R0 completed before the links died");
  set_links(1'b0);
  wait_done(r0, 2000);
  wait_done(r1, 2000);
  if (r0.got_resp != RespOkay) fail("R0 not OKAY");
  if (r1.got_resp != RespSlvErr) fail("R1 not SLVERR");
  if (nacks_sent[NackEarly] != 1 || ev_nack != 1) fail("one early NACK expected");
  if (ev_timeout != 0 || ev_resend != 0) fail("a timeout or resend for R1");
  if (r1.copies != 1) fail($sformatf("R1 left %0d times, once expected", r1.copies));
  expect_report("SLVERR", slverr_reports, r1);
  expect_record(2, r1);

  // W's copy is lost. It times out, and its resend finds no route.
  set_links(1'b1);
  restore <= 1'b1;
  @(posedge clk);
  restore <= 1'b0;
  record_valid = 1'b0;
  slverr_reports.delete();
  timeout_reports.delete();
  nacks = ev_nack;
  resends = ev_resend;
  void'(add_rule(1'b0, 9, int'(tb_next[9]), 0, RuleDrop));
  w = make_txn(1'b1, 1);
  w.exp_resp = RespSlvErr;
  issue(w);
  start = cycle;
  while (w.copies == 0 && cycle - start < 1000) @(posedge clk);
  if (w.copies == 0) fail("W never left");
  set_links(1'b0);
  wait_done(w, 2000);
  if (w.got_resp != RespSlvErr) fail("W not SLVERR");
  if (!rules[1].used) fail("W's copy was not dropped");
  if (w.copies != 1) fail($sformatf("W left %0d times, once expected", w.copies));
  if (ev_resend != resends || ev_nack != nacks) fail("a resend or NACK for W");
  expect_report("timeout", timeout_reports, w);
  expect_report("SLVERR", slverr_reports, w);
  expect_record(0, w);
  set_links(1'b1);
endtask

// A critical read (R1) whose copies are NACKed early while an older read (R0)
// is held, with every link of the source router dead before R0 completes, so
// each early copy that comes due has no route on either algorithm. With
// one_path set only R1's XY copy is early and its YX copy is still out, so
// the refused copy idles without a failure and R1 ends OKAY from the YX copy.
// Otherwise both copies are early, the refusal is a failure, the resend is
// refused as well, and R1 ends with one SLVERR reported with its own
// sequence number and address.
task automatic test_noroute_critical(bit one_path);
  txn_c   r0;
  txn_c   r1;
  int     first_seq;
  longint start;
  ctrl.timeout = TimeoutW'(2000);
  quiet_fabric();
  mix.dst_mask = 16'h0001 << 9;
  mix.max_len = 0;
  mix.strobe_mode = 1;

  first_seq = int'(tb_next[9]);
  void'(add_rule(1'b0, 9, first_seq, 0, RuleHold, 200));
  if (one_path) void'(add_rule(1'b0, 9, first_seq + 1, 0, RuleHold, 700, 0, int'(AlgYx)));
  r0 = line_read(9, 0, 1);
  r1 = line_read(9, 1, 2);
  r1.user = 1'b1;
  r1.exp_resp = one_path ? RespOkay : RespSlvErr;
  issue(r0);
  issue(r1);

  start = cycle;
  while (nacks_sent[NackEarly] < (one_path ? 1 : 2) && cycle - start < 1000) @(posedge clk);
  if (nacks_sent[NackEarly] != (one_path ? 1 : 2)) begin
    fail($sformatf("%0d early NACKs for R1 before R0 completed", nacks_sent[NackEarly]));
  end
  if (r0.completed) fail("R0 completed before the links died");
  set_links(1'b0);
  wait_done(r0, 2000);
  wait_done(r1, 3000);

  if (r0.got_resp != RespOkay) fail("R0 not OKAY");
  if (r1.got_resp != r1.exp_resp) fail($sformatf("R1 ended with %0d, expected %0d", r1.got_resp, r1.exp_resp));
  if (r1.copies != 2) fail($sformatf("R1 left %0d times, twice expected (its two first copies)", r1.copies));
  if (ev_timeout != 0 || ev_resend != 0) fail("a timeout or resend for R1");
  if (one_path) begin
    if (!rules[1].used) fail("R1's YX copy was not held");
    if (slverr_reports.size() != 0) fail($sformatf("%0d SLVERR events, none expected", slverr_reports.size()));
  end else begin
    expect_report("SLVERR", slverr_reports, r1);
    expect_record(2, r1);
  end
  set_links(1'b1);
endtask

// WRAP bursts of every size and wrapping length from every start beat,
// written, read back and read as exclusives. A container within one 64-byte
// window must reach the target as one WRAP piece of the burst's own address
// and length, and a larger one as INCR pieces cut at the window boundaries.
function automatic void shape_wrap(txn_c t, int size, int len, int beat, logic [AddrW-1:0] base);
  int step;
  step = 1 << size;
  t.size = 3'(size);
  t.len = 8'(len);
  t.burst = 2'b10;
  t.mapped = 1'b1;
  t.addr = (AddrW'(t.dst) << 32) | (base & 40'hFFFF_FFFF) | AddrW'(beat * step);
  t.exp_resp = (t.lock && (len + 1) * step <= 64) ? RespExOkay : RespOkay;
  t.wdata.delete();
  t.wstrb.delete();
  if (t.write) begin
    for (int b = 0; b <= len; b++) begin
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
endfunction

// The pieces a burst must become, from its beat addresses alone
function automatic void check_wrap_pieces(txn_c t);
  head_t want[$];
  head_t h;
  int total;
  total = (int'(t.len) + 1) << t.size;
  if (total <= 64) begin
    h = '0;
    h.addr = t.addr;
    h.len = t.len;
    h.burst = 2'b10;
    h.lock = t.lock;
    want.push_back(h);
  end else begin
    for (int i = 0; i <= int'(t.len); i++) begin
      logic [AddrW-1:0] a;
      a = t.beat_addr(i);
      if (i == 0 || (a >> 6) != (want[$].addr >> 6)) begin
        h = '0;
        h.addr = a;
        h.len = '0;
        h.burst = 2'b01;
        want.push_back(h);
      end else begin
        want[$].len++;
      end
    end
  end
  if (t.piece_heads.size() != want.size()) begin
    fail($sformatf("%s sent as %0d pieces, %0d expected", t.text(), t.piece_heads.size(), want.size()));
    return;
  end
  foreach (want[i]) begin
    h = t.piece_heads[i];
    if (h.addr != want[i].addr || h.len != want[i].len || h.burst != want[i].burst || h.size != t.size
        || h.lock != want[i].lock) begin
      fail($sformatf("%s piece %0d: addr %h len %0d size %0d burst %0d lock %0d, expected addr %h len %0d burst %0d lock %0d",
                     t.text(), i, h.addr, h.len, h.size, h.burst, h.lock, want[i].addr, want[i].len,
                     want[i].burst, want[i].lock));
    end
  end
endfunction

task automatic test_wrap();
  int checked;
  mix.p_unmapped = 0;
  mix.p_exclusive = 0;

  // Two 2-byte beats at 0x792 to tile 2, below the range the others take
  begin
    txn_c t = make_txn(1'b1, 2);
    t.dst = 2;
    shape_wrap(t, 1, 1, 1, 40'h790);
    issue(t);
    write_ptr[2] = 40'h800;
  end

  // Writes, then every write read back with its own shape
  for (int size = 0; size <= 4; size++) begin
    for (int l = 0; l < 4; l++) begin
      int len = (2 << l) - 1;
      for (int beat = 0; beat <= len; beat++) begin
        txn_c t = make_txn(1'b1, 2);
        int total = (len + 1) << size;
        shape_wrap(t, size, len, beat, take_range(write_ptr[t.dst], total, total, 40'h0, ReadArea));
        while (outstanding() >= 16) @(posedge clk);
        issue(t);
      end
    end
  end
  drain();
  read_back();

  // Exclusive reads, kept exclusive when the container fits a window
  for (int size = 0; size <= 4; size++) begin
    for (int l = 0; l < 4; l++) begin
      int len = (2 << l) - 1;
      txn_c t = make_txn(1'b0, 2);
      int total = (len + 1) << size;
      t.lock = 1'b1;
      shape_wrap(t, size, len, $urandom_range(len), take_range(read_ptr[t.dst], total, total, 40'(ReadArea),
                                                               ReadAreaSize));
      while (outstanding() >= 16) @(posedge clk);
      issue(t);
    end
  end
  drain();

  checked = 0;
  foreach (all_txns[i]) begin
    if (all_txns[i].burst == 2'b10) begin
      check_wrap_pieces(all_txns[i]);
      checked++;
    end
  end
  $display("ini_wrap: pieces of %0d WRAP bursts checked", checked);
  if (checked < 300) fail($sformatf("only %0d WRAP bursts checked", checked));
  expect_clean();
endtask

// The local router dies while a response packet is passing its local output,
// comes back and is restored, and traffic goes on. The cut packet is dropped
// as a CRC drop, every transaction outstanding then ends with SLVERR at most,
// and the responses after the restore keep their own rows.
task automatic test_local_cut();
  bit traffic_done;
  int kills;
  ctrl.timeout = TimeoutW'(400);
  mix.p_write = 25;
  mix.p_critical = 10;
  p_noise = 0;
  traffic_done = 1'b0;
  kills = 0;
  fork
    begin
      for (int round = 0; round < 8; round++) random_traffic(60, 32);
      traffic_done = 1'b1;
    end
    while (!traffic_done) begin
      int n;
      repeat ($urandom_range(600, 200)) @(negedge clk);
      n = 0;
      while (!traffic_done && n < 2000 && !((lane_pkt[0] != null && lane_pos[0] > 0)
                                            || (lane_pkt[1] != null && lane_pos[1] > 0))) begin
        @(negedge clk);
        n++;
      end
      if (traffic_done || n == 2000) continue;
      foreach (all_txns[i]) all_txns[i].slverr_ok = 1'b1;
      local_dead = 1'b1;
      kills++;
      $display("%0d: local router killed, %0d transactions issued", cycle, all_txns.size());
      // Requests taken while it is dead end with SLVERR
      repeat ($urandom_range(300, 20)) begin
        @(negedge clk);
        foreach (all_txns[i]) all_txns[i].slverr_ok = 1'b1;
      end
      local_dead = 1'b0;
      $display("%0d: local router back, %0d transactions issued", cycle, all_txns.size());
      @(negedge clk);
      restore = 1'b1;
      @(negedge clk);
      restore = 1'b0;
    end
  join
  drain();
  mix.p_critical = 0;
  random_traffic(100, 32);
  drain();
  read_back();
  $display("%s: %0d local router deaths, %0d response packets cut", test_name, kills, rsp_cut);
  if (rsp_cut < 3) fail($sformatf("only %0d response packets cut in %0d deaths", rsp_cut, kills));
  if (ev_crc != rsp_cut) fail($sformatf("%0d response packets cut, %0d CRC drops", rsp_cut, ev_crc));
endtask

// The local router dies while its VC still holds requests of the NI and comes
// back before it has sent them all, as a router that drains slowly does. The
// NI sends only into places the router has free, also after giving up the
// place of the tail that closes a cut packet, and every credit comes back.
task automatic test_local_revive();
  bit traffic_done;
  int kills;
  int held;  // revivals with requests of the NI still in the router's VC
  int full;  // kills with the router's VC full and a request packet open in it
  ctrl.timeout = TimeoutW'(400);
  mix.p_write = 60;
  full = 0;
  p_noise = 0;
  traffic_done = 1'b0;
  kills = 0;
  held = 0;
  fork
    begin
      // Until the VC was found full inside a packet at two kills, as the
      // random timing decides how often
      for (int round = 0; round < 6 || (full < 2 && round < 20); round++) random_traffic(60, 32);
      traffic_done = 1'b1;
    end
    while (!traffic_done) begin
      int n;
      int dead_for;
      repeat ($urandom_range(300, 100)) @(negedge clk);
      // Every other kill waits, with the router's VC held, until it is full
      // inside a packet, so the NI has no credit left to give up
      if (kills % 2 == 1) req_hold_until = cycle + 600;
      n = 0;
      while (!traffic_done && n < 2000
             && !(kills % 2 == 1 && n < 600 ? req_vc_used == VcDepth && req_pkt != null
                  : req_vc_used > 0 && (req_pkt != null || $urandom_range(3) == 0))) begin
        @(negedge clk);
        n++;
      end
      if (traffic_done || n == 2000) continue;
      if (req_vc_used == VcDepth && req_pkt != null) full++;
      foreach (all_txns[i]) all_txns[i].slverr_ok = 1'b1;
      dead_for = $urandom_range(30, 3);
      req_hold_until = cycle + dead_for + $urandom_range(20);
      local_dead = 1'b1;
      kills++;
      repeat (dead_for) begin
        @(negedge clk);
        foreach (all_txns[i]) all_txns[i].slverr_ok = 1'b1;
      end
      local_dead = 1'b0;
      if (req_vc_used > 0) held++;
      @(negedge clk);
      restore = 1'b1;
      @(negedge clk);
      restore = 1'b0;
    end
  join
  drain();
  random_traffic(100, 32);
  drain();
  read_back();
  $display("%s: %0d local router deaths, %0d of them with the VC full, %0d revivals with requests still in the router, %0d cut packets closed",
           test_name, kills, full, held, req_tails);
  if (full < 2) fail($sformatf("only %0d kills with the router's VC full inside a packet", full));
  if (held < 3) fail($sformatf("only %0d of %0d revivals found requests in the router", held, kills));
  if (req_tails < 2) fail($sformatf("only %0d request packets cut in %0d deaths", req_tails, kills));
  if (req_vc_used != 0) fail($sformatf("%0d requests left in the router at the end", req_vc_used));
  if (dut.u_inject.credit_q != VcDepth) begin
    fail($sformatf("the NI holds %0d of %0d credits at the end", dut.u_inject.credit_q, VcDepth));
  end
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
    "ini_wrap": test_wrap();
    "ini_drop": test_drop();
    "ini_dr2": test_dr2();
    "ini_nack": test_nack();
    "ini_critical": test_critical();
    "ini_slow": test_slow();
    "ini_late": test_late();
    "ini_blackhole": test_blackhole();
    "ini_reexec": test_reexec();
    "ini_local_dead": test_local_dead();
    "ini_local_cut": test_local_cut();
    "ini_local_revive": test_local_revive();
    "ini_ep_reset": test_ep_reset();
    "ini_path": test_path();
    "ini_confirm_cap": test_confirm_cap();
    "ini_late_sync": test_late_sync();
    "ini_repeat_give_up": test_repeat_give_up();
    "ini_repeat_overtake": test_repeat_overtake();
    "ini_nack_copy": test_nack_copy();
    "ini_repeat_waiting": test_repeat_waiting();
    "ini_repeat_switch": test_repeat_switch();
    "ini_repeat_health": test_repeat_health();
    "ini_repeat_own_path": test_repeat_own_path();
    "ini_early_health": test_early_health();
    "ini_slverr_count": test_slverr_count();
    "ini_ep_reset_short": test_ep_reset_short();
    "ini_xfill": test_xfill();
    "ini_qos_limit": test_qos_limit();
    "ini_sync_other": test_sync_other();
    "ini_noroute": test_noroute();
    "ini_noroute_crit_one": test_noroute_critical(1'b1);
    "ini_noroute_crit_both": test_noroute_critical(1'b0);
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
