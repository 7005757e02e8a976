// PROTOCOL COUNTEREXAMPLES
// Directed forms of the model-checking counterexamples that the ports can produce. The
// default configuration makes tile 5 non-idempotent, so tile 6 stands in for an idempotent
// target.

// A resend of a read that already executed reaches a target whose outstanding table is full
// of reads held at the slave. The completions must still get through the filter, and the
// resend must then execute again.
task automatic protocol_filter_reexec();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  axi_txn first;
  axi_txn filler[$];
  watchdog_limit = fabric_cycle + 30_000;
  corrupt_hits = 0;
  corrupt_next_either(3, 0, 2, 1, 1, 1, 1'b1, 1'b1);
  first = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h300), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 2);
  issue(first);
  while (corrupt_hits == 0 && !first.done) @(posedge clk);
  slave_hold[dst] = 1'b1;
  for (int tile = 1; tile < NumTiles; tile++) begin
    for (int i = 0; i < 4; i++) begin
      int unsigned tile_bus = ini_bytes(tile);
      axi_txn t = make_txn(tile, 1'b0, private_base(tile, dst) + addr_t'(64 * i),
                           PieceBytes / tile_bus - 1, log2_bytes(tile_bus), BurstIncr, i);
      issue(t);
      filler.push_back(t);
    end
  end
  wait_fabric(int'(Cfg.limits.ni_timeout) + 300);
  slave_hold[dst] = 1'b0;
  wait_txn(first);
  foreach (filler[i]) wait_txn(filler[i]);
  if (corrupt_hits != 1) test_error("no response flit of the first read was corrupted");
  if (first.resp != RespOkay) test_error($sformatf("resent read ended %s", resp_name(first.resp)));
  drain(5000);
endtask

// A repeat that overtakes the original copy of a younger read. Tile 0 reads location A of
// tile 6 (R0) on Extended-XY and its response is lost. Tile 10 writes A. Shortly before R0
// times out, tile 0 reads A again with the same ID (R1); the credits of request VC 0 on
// (1,0)-(2,0) are withheld, so R1's copy waits in router (1,0). R0's resend executes again on
// Extended-YX and returns the new data, so R1 is repeated. The hold ends 200 cycles after R0,
// within R1's lifetime.
//
// The protocol note does not say whether the destination's algorithm has moved to
// Extended-YX by the time the repeat leaves. If it has, the repeat overtakes the original
// copy, which must then be dropped as a second copy (target dup_drop up by one). If not, the
// repeat waits behind the original, which executes as the next sequence number, and the
// repeat executes again. Either way both reads must return the new data with one response
// each, and the target must drop nothing as stale or corrupt.
task automatic protocol_repeat_overtakes();
  int src = 0;
  int dst = 6;
  int writer = 10;
  addr_t where = shared_base(dst) + addr_t'('h40);
  axi_txn r0;
  axi_txn r1;
  axi_txn write;
  logic [31:0] dup_before, stale_before, crc_before, dup_after, stale_after, crc_after;
  longint released;
  bit overtook;
  int crossed = 0;
  watchdog_limit = fabric_cycle + 30_000;
  hold_prepare(DirEast, 0, 1, VcReq0);
  watch_bundle(DirEast, 0, 1, 1'b1);
  wait_fabric(50);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventCrcDrop, crc_before);

  corrupt_hits = 0;
  corrupt_next(DirSouth, 0, 2, 1'b1, 1'b1);
  r0 = make_txn(src, 1'b0, where, PieceBytes / 8 - 1, 3, BurstIncr, 5);
  r0.shared = 1'b1;
  issue(r0);
  while (corrupt_hits == 0 && !r0.done) @(posedge clk);
  if (corrupt_hits == 0) test_error("R0's response was not corrupted");

  // Use up the credits with traffic from tile 1 to tile 2
  hold_start();
  while (hold_available() > 0) begin
    int unsigned bus = ini_bytes(1);
    bit is_write = hold_available() >= 5;
    axi_txn t = make_txn(1, is_write, private_base(1, 2) + addr_t'(64 * hold_available()),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end

  write = make_txn(writer, 1'b1, where, PieceBytes / ini_bytes(writer) - 1,
                   log2_bytes(ini_bytes(writer)), BurstIncr, 0);
  write.shared = 1'b1;
  issue(write);
  wait_txn(write);
  if (write.resp != RespOkay) test_error($sformatf("%s ended %s", write.describe(), resp_name(write.resp)));

  while (fabric_cycle < r0.request_cycle + longint'(Cfg.limits.ni_timeout) - 120) @(posedge clk);
  r1 = make_txn(src, 1'b0, where, PieceBytes / 8 - 1, 3, BurstIncr, 5);
  r1.shared = 1'b1;
  issue(r1);
  wait_txn(r0);
  while (!r1.done && fabric_cycle < r0.done_cycle + 200) @(posedge clk);
  overtook = r1.done;
  $display("repeat_overtakes: R0 ended %s at cycle %0d, R1 %s while its original copy was held",
           resp_name(r0.resp), r0.done_cycle, overtook ? "ended" : "did not end");

  released = fabric_cycle;
  hold_end(500);
  wait_txn(r1);
  wait_fabric(300);
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (h.src != src || h.dst != dst || h.opcode != OpRead || link_heads[i].cycle < released) continue;
    crossed++;
    $display("repeat_overtakes: a copy of R1 (seq %0d, attempt %0d) crossed at cycle %0d, %0d cycles after R1's request",
             h.seq, h.attempt, link_heads[i].cycle, link_heads[i].cycle - r1.request_cycle);
  end
  if (crossed != (overtook ? 1 : 2)) begin
    test_error($sformatf("%0d copies of R1 crossed after the hold, expected %0d", crossed,
                         overtook ? 1 : 2));
  end
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventCrcDrop, crc_after);
  $display("repeat_overtakes: the repeat %s the original; target dup_drop %0d to %0d, stale_drop %0d to %0d, crc_drop %0d to %0d",
           overtook ? "overtook" : "went behind", dup_before, dup_after, stale_before,
           stale_after, crc_before, crc_after);
  if (dup_after - dup_before != (overtook ? 1 : 0)) begin
    test_error($sformatf("%0d copies dropped as second copies, expected %0d",
                         dup_after - dup_before, overtook ? 1 : 0));
  end
  if (stale_after != stale_before || crc_after != crc_before) begin
    test_error("the target dropped a copy as stale or corrupt");
  end
  if (r0.resp != RespOkay || r1.resp != RespOkay) test_error("a read did not end OKAY");
  if (r0.data != write.data) test_error("R0's resend did not return the new data");
  if (r1.data != write.data) test_error("R1 returned older data than R0");
  drain(5000);
  hold_check_settled(500);
endtask

task automatic test_protocol();
  string name = "";
  void'($value$plusargs("case=%s", name));
  case (name)
    "filter_reexec_no_entry": protocol_filter_reexec();
    "repeat_overtakes_original": protocol_repeat_overtakes();
    default: test_error($sformatf("no top-level form of protocol case '%s'", name));
  endcase
endtask
