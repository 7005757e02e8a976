// A COPY HELD PAST ITS LIFETIME (DR-3)
// Credits of request VC 0 from (1,1) east to (2,1) are withheld, so two write copies wait in
// router (1,1): first the only copy of a plain write from tile 4 to tile 10, which times out
// and is resent on Extended-YX, then the Extended-YX copy of a critical write from tile 0 to
// tile 6, whose other copy executes at once. Both are released after the lifetime. The targets
// must drop them as expired (stale_drop), not as second copies (dup_drop), and each write must
// execute once. Traffic among the tiles of columns 2 and 3 goes on meanwhile.
//
// The held copies must sit in a transit VC. A copy held in the local input of its source
// router would also hold every later request of that tile, its resend included, and the
// resend would then wait for the hold without a timeout.
task automatic test_lifetime();
  traffic_t c = traffic_default();
  int unsigned lifetime = int'(Cfg.limits.ni_timeout);
  axi_txn crit_write;
  axi_txn plain_write;
  axi_txn more[$];
  logic [31:0] stale_before, dup_before, stale_after, dup_after, record;
  longint released;
  int held_seen = 0;
  watchdog_limit = fabric_cycle + 30_000;

  hold_prepare(DirEast, 1, 1, VcReq0);
  watch_bundle(DirEast, 1, 1, 1'b1);
  wait_fabric(100);

  random_knobs();
  c.count = 1 << 30;
  c.max_open = 2;
  c.full_pieces = 1'b1;
  c.critical_pct = 0;
  c.targets = 16'hCCCC;
  traffic_stop = 1'b0;
  fork
    random_all(c, 16'hCCCC);
  join_none

  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);
  hold_start();

  // Use up the credits of the VC with writes and reads from tile 5 to tile 6
  while (hold_available() > 0) begin
    int unsigned bus = ini_bytes(5);
    bit write = hold_available() >= 5;
    axi_txn t = make_txn(5, write, private_base(5, 6) + addr_t'(64 * hold_available()),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end
  $display("lifetime: the sender holds no credit of VC 0 at cycle %0d", fabric_cycle);

  crit_write = make_txn(0, 1'b1, private_base(0, 6) + addr_t'('h200), PieceBytes / 8 - 1, 3,
                        BurstIncr, 2);
  crit_write.user = 1'b1;
  plain_write = make_txn(4, 1'b1, private_base(4, 10) + addr_t'('h200), PieceBytes / 16 - 1, 4,
                         BurstIncr, 3);
  issue(plain_write);
  wait_fabric(60);
  issue(crit_write);
  for (int i = 0; i < 8; i++) begin
    axi_txn t = make_txn(0, i % 2 == 0, private_base(0, 6) + addr_t'('h400 + 64 * i),
                         PieceBytes / 8 - 1, 3, BurstIncr, 1);
    issue(t);
    more.push_back(t);
  end
  wait_txn(crit_write);
  if (crit_write.resp != RespOkay) test_error($sformatf("DR-3 %s ended %s", crit_write.describe(),
                                                        resp_name(crit_write.resp)));
  wait_txn(plain_write);
  if (plain_write.resp != RespOkay) test_error($sformatf("DR-3 %s ended %s",
                                                         plain_write.describe(),
                                                         resp_name(plain_write.resp)));
  $display("lifetime: critical write done at cycle %0d, plain write done at %0d after its resend",
           crit_write.done_cycle, plain_write.done_cycle);
  foreach (more[i]) wait_txn(more[i]);

  // Release both copies once the younger is past the lifetime
  while (fabric_cycle < plain_write.request_cycle + longint'(lifetime) + 200) @(posedge clk);
  clear_first_error();
  released = fabric_cycle;
  hold_end(500);
  wait_fabric(400);

  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].cycle < released || h.opcode != OpWrite) continue;
    if (h.src == 0 && h.dst == 6 || h.src == 4 && h.dst == 10) begin
      held_seen++;
      $display("lifetime: held copy %0d to %0d seq %0d attempt %0d crossed at cycle %0d, %0d cycles after its request",
               h.src, h.dst, h.seq, h.attempt, link_heads[i].cycle,
               link_heads[i].cycle - (h.src == 0 ? crit_write.request_cycle
                                                : plain_write.request_cycle));
    end
  end
  if (held_seen != 2) test_error($sformatf("%0d held write copies crossed after the hold, expected 2",
                                           held_seen));

  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  apb_read(RegErrFirst, record);
  $display("lifetime: target stale_drop %0d to %0d, dup_drop %0d to %0d, first error %h",
           stale_before, stale_after, dup_before, dup_after, record);
  if (stale_after - stale_before != 2) begin
    test_error($sformatf("DR-3: %0d copies dropped as expired, expected 2",
                         stale_after - stale_before));
  end
  if (dup_after != dup_before) begin
    test_error($sformatf("DR-3: %0d copies dropped as second copies, expected none",
                         dup_after - dup_before));
  end
  if (!record[0] || record[9:8] != 2'd2 || record[27:24] != 4'(EventStaleDrop)
      || !(record[15:12] inside {4'd6, 4'd10})) begin
    test_error($sformatf("DR-3: first error record %h, expected a target NI stale drop at tile 6 or 10",
                         record));
  end

  traffic_stop = 1'b1;
  wait fork;
  drain(10_000);
  hold_check_settled(500);
endtask

// MIXED XY AND YX TRAFFIC AROUND ONE 2x2 SQUARE (DR-1)
// Tiles 5, 6, 10 and 9 form the square. Tile 5 writes and reads tile 10 (Extended-XY east then
// north), 6 reads and writes 9 (Extended-YX north then west), 10 goes to 5 (XY west then
// south) and 9 to 6 (YX south then east), which are the four turns of the cycle in the design
// review. Tiles 6 and 9 are force-critical, so they send on both algorithms, and half of the
// transactions of 5 and 10 are critical. The slaves answer at once and the masters never
// apply backpressure, so the square runs saturated. Every transaction must end OKAY.
task automatic square_master(int tile, int target, int count, int critical_pct);
  int unsigned bus = ini_bytes(tile);
  int n = 0;
  while (n < count) begin
    axi_txn t = new();
    int pieces = 1 + $urandom_range(3);
    int tries = 0;
    while (open_count(tile) >= 24) @(posedge ep_clk[tile]);
    do begin
      t = new();
      t.tile = tile;
      t.write = roll(50);
      t.id = $urandom_range(3);
      t.burst = BurstIncr;
      t.size = log2_bytes(bus);
      t.len = pieces * PieceBytes / bus - 1;
      t.addr = private_base(tile, target) + addr_t'(256 * $urandom_range(63));
      t.user = roll(critical_pct);
      t.qos = 4'($urandom);
      fill_random(t, 90);
      tries++;
    end while (conflicts(t) && tries < 16);
    if (conflicts(t)) begin
      @(posedge ep_clk[tile]);
      continue;
    end
    issue(t);
    n++;
    @(posedge ep_clk[tile]);
  end
endtask

task automatic test_square();
  int flows[4][2] = '{'{5, 10}, '{6, 9}, '{10, 5}, '{9, 6}};
  int count = 60;
  longint begun;
  void'($value$plusargs("count=%d", count));
  watchdog_limit = fabric_cycle + 60_000;
  apb_write_check(ni_reg(6, 0), NiCtrlForceCritical);
  apb_write_check(ni_reg(9, 0), NiCtrlForceCritical);
  begun = fabric_cycle;
  foreach (flows[i]) begin
    automatic int src = flows[i][0];
    automatic int dst = flows[i][1];
    fork
      square_master(src, dst, count, (src == 5 || src == 10) ? 50 : 0);
    join_none
  end
  wait fork;
  drain(20_000);
  $display("square: %0d transactions in %0d fabric cycles", sb.completed, fabric_cycle - begun);
  if (sb.resp_count[RespOkay] != sb.completed) begin
    test_error($sformatf("DR-1: %0d of %0d transactions did not end OKAY",
                         sb.completed - sb.resp_count[RespOkay], sb.completed));
  end
endtask
