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

// SHARED TOOLS
localparam int EventNack = 4;
localparam int EventLateDrop = 11;

// The AW channel of one target port can be shut. The valid toward the slave and the ready
// toward the fabric are both forced low, so neither side sees a handshake and both stay in
// step. Reads of the same port run on.
localparam int BlockedTarget = 6;
localparam int BlockedIndex = group_index(Cfg.tgt_width, BlockedTarget);

bit aw_shut = 1'b0;

always @(aw_shut) begin
  if (aw_shut) begin
    force tgt128_req[BlockedIndex].aw_valid = 1'b0;
    force tgt128_rsp[BlockedIndex].aw_ready = 1'b0;
  end else begin
    release tgt128_req[BlockedIndex].aw_valid;
    release tgt128_rsp[BlockedIndex].aw_ready;
  end
end

task automatic aw_gate(bit shut);
  @(negedge ep_clk[BlockedTarget]);
  aw_shut = shut;
endtask

// Lets exactly one AW from one source through the shut channel
task automatic aw_pass_one(int src, int max_cycles);
  int unsigned taken_before = slave_aw_taken[BlockedTarget][src];
  longint deadline = fabric_cycle + longint'(max_cycles);
  aw_gate(1'b0);
  while (slave_aw_taken[BlockedTarget][src] == taken_before && fabric_cycle < deadline) begin
    @(negedge ep_clk[BlockedTarget]);
  end
  aw_shut = 1'b1;
  if (slave_aw_taken[BlockedTarget][src] == taken_before) test_error("the AW let through never reached the slave");
endtask

// First head of a request copy seen on the watched bundles after a given cycle, or -1
function automatic int find_head(int src, int dst, opcode_e opcode, int seq, int attempt,
                                 longint after);
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].cycle < after || h.src != src || h.dst != dst || h.opcode != opcode) continue;
    if (seq >= 0 && int'(h.seq) != seq) continue;
    if (attempt >= 0 && int'(h.attempt) != attempt) continue;
    return i;
  end
  return -1;
endfunction

// Heads of one kind seen on one bundle within a span of cycles
function automatic int count_on(int dir, int y, int x, int src, int dst, opcode_e opcode, int seq,
                                int attempt, longint from_cycle, longint to_cycle);
  int count = 0;
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].dir != dir || link_heads[i].y != y || link_heads[i].x != x) continue;
    if (link_heads[i].cycle < from_cycle || link_heads[i].cycle > to_cycle) continue;
    if (h.src != src || h.dst != dst || h.opcode != opcode) continue;
    if (seq >= 0 && int'(h.seq) != seq) continue;
    if (attempt >= 0 && int'(h.attempt) != attempt) continue;
    count++;
  end
  return count;
endfunction

// AW handshakes at the port of the same target, by offset inside the target
typedef struct {
  logic [31:0] offset;
  longint      cycle;
} aw_taken_t;

aw_taken_t aw_taken_log[$];
bit        aw_log_on = 1'b0;

always @(posedge ep_clk[BlockedTarget]) begin
  if (aw_log_on && tgt128_req[BlockedIndex].aw_valid && tgt128_rsp[BlockedIndex].aw_ready) begin
    aw_taken_log.push_back('{offset: tgt128_req[BlockedIndex].aw.addr[31:0], cycle: fabric_cycle});
  end
end

// Writes of one address that the slave took, and the cycle of the first
function automatic int exec_count(addr_t addr, output longint first_cycle);
  int count = 0;
  first_cycle = -1;
  foreach (aw_taken_log[i]) begin
    if (aw_taken_log[i].offset != addr[31:0]) continue;
    if (count == 0) first_cycle = aw_taken_log[i].cycle;
    count++;
  end
  return count;
endfunction

// A write completion that comes after its window entry was taken by a newer execution. W0 of
// tile 0 (ID 1, slave error region of tile 6) reaches the slave port, whose AW channel is shut,
// and its slot gives up after two timeouts. 31 reads of ID 2 go through the read channel, so
// W1 (ID 1) draws W0's sequence number plus 32 and lands on W0's window entry while W0 still
// waits at the port. W1 times out too. W0 alone is let through before W1's resend arrives,
// and W1 is let through after it. The resend must be parked until W1's own B, so W1 ends OKAY
// after its execution. Taking W0's B for W1's entry would answer the resend SLVERR from the
// cache before W1 ran.
//
// This is a lap of the window, not of the sequence space. The full lap of 8,192 pieces does
// not fit the run time of a whole-fabric test.
task automatic protocol_completion_after_lap();
  int src = 0;
  int dst = BlockedTarget;
  int unsigned bus = ini_bytes(src);
  int unsigned timeout = 300;
  axi_txn w0;
  axi_txn w1;
  axi_txn reads[$];
  int head0, head1, resend1;
  longint exec0, exec1;
  int count0, count1;
  watchdog_limit = fabric_cycle + 12_000;
  aw_log_on = 1'b1;
  apb_write_check(ni_reg(src, 0), 32'(timeout));
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  aw_gate(1'b1);

  // W0 waits at the port and its slot gives up
  w0 = make_txn(src, 1'b1, error_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
  issue(w0);
  wait_txn(w0);
  if (w0.resp != RespSlvErr) test_error($sformatf("W0 ended %s while its AW was held", resp_name(w0.resp)));

  // 31 pieces through the read channel
  for (int i = 0; i < 31; i++) begin
    axi_txn r = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * i), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, 2);
    issue(r);
    reads.push_back(r);
  end
  foreach (reads[i]) wait_txn(reads[i]);

  // W1 on W0's window entry
  w1 = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h800), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 1);
  issue(w1);
  head0 = find_head(src, dst, OpWrite, -1, 0, 0);
  while (find_head(src, dst, OpWrite, -1, 0, w1.start_cycle) < 0 && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  head1 = find_head(src, dst, OpWrite, -1, 0, w1.start_cycle);
  if (head0 < 0 || head1 < 0) begin
    test_error("the first copies of W0 and W1 were not seen leaving tile 0");
    aw_gate(1'b0);
    return;
  end
  $display("completion_after_lap: W0 seq %0d, W1 seq %0d, W1 left at cycle %0d",
           link_heads[head0].head.seq, link_heads[head1].head.seq, link_heads[head1].cycle);
  if (link_heads[head1].head.seq != link_heads[head0].head.seq + SeqW'(32)) begin
    test_error($sformatf("W1 drew sequence number %0d, W0's plus 32 (%0d) expected",
                         link_heads[head1].head.seq, link_heads[head0].head.seq + SeqW'(32)));
  end

  // W0's B comes late, before W1's resend
  wait_fabric(60);
  aw_pass_one(src, 400);
  while (find_head(src, dst, OpWrite, int'(link_heads[head1].head.seq), 1, link_heads[head1].cycle) < 0
         && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  resend1 = find_head(src, dst, OpWrite, int'(link_heads[head1].head.seq), 1, link_heads[head1].cycle);
  wait_fabric(80);
  aw_gate(1'b0);
  wait_txn(w1);
  wait_fabric(50);

  // The sequence of events
  count0 = exec_count(w0.addr, exec0);
  count1 = exec_count(w1.addr, exec1);
  $display("completion_after_lap: W0 ended %s at %0d and ran at %0d; W1 resend left at %0d, W1 ran at %0d and ended %s at %0d",
           resp_name(w0.resp), w0.done_cycle, exec0, resend1 >= 0 ? link_heads[resend1].cycle : -1,
           exec1, resp_name(w1.resp), w1.done_cycle);
  if (count0 != 1 || count1 != 1) begin
    test_error($sformatf("W0 ran %0d times and W1 %0d times, once each expected", count0, count1));
    foreach (aw_taken_log[i]) begin
      $display("completion_after_lap: AW at %h taken at %0d", aw_taken_log[i].offset, aw_taken_log[i].cycle);
    end
  end
  if (resend1 < 0) test_error("W1 was never resent");
  else if (!(exec0 > link_heads[head1].cycle && exec0 < link_heads[resend1].cycle
             && link_heads[resend1].cycle < exec1)) begin
    test_error("the order W1 sent, W0 run, W1 resent, W1 run did not happen");
  end
  if (w0.done_cycle >= exec0) test_error("W0's slot had not given up when W0 ran");
  if (w1.resp != RespOkay) test_error($sformatf("W1 ended %s", resp_name(w1.resp)));
  if (w1.done_cycle <= exec1) test_error("W1 was answered before the slave ran it");
  drain(3000);
endtask

// Every request flit on two bundles is corrupted while this runs
bit vanish_on = 1'b0;

task automatic vanish_requests(int dir, int y, int x, int dir2, int y2, int x2);
  while (vanish_on) begin
    if (!corrupt_request.armed) corrupt_next_either(dir, y, x, dir2, y2, x2, 1'b0, 1'b0);
    @(posedge clk);
  end
  corrupt_request.armed = 1'b0;
endtask

function automatic int count_heads(int src, int dst, opcode_e opcode, longint from_cycle,
                                  longint to_cycle);
  int count = 0;
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].cycle < from_cycle || link_heads[i].cycle > to_cycle) continue;
    if (h.src == src && h.dst == dst && h.opcode == opcode) count++;
  end
  return count;
endfunction

function automatic void expect_slverr(axi_txn t);
  sb_entry e = sb.start(t);
  e.allowed = AllowSlvErr;
  ini_queue[t.tile].push_back(t);
endfunction

// The confirmation cap, in the test build where tile 0 has a cap of 8 (tb_top_cap.f). Every
// request flit on the last links into tile 6 is corrupted, so each copy is swallowed without
// an answer. Eleven reads of tile 0 go to tile 6: the first eight draw sequence numbers 0 to
// 7 and end with SLVERR after two timeouts, and the last three are held by the cap and end
// with SLVERR without a sequence number, while the syncs that tile 0 sends vanish too. Once
// the fault is gone a write and a read of its data must pass after a sync and its
// acknowledge, with no copy dropped at the target.
task automatic protocol_confirm_cap_sync();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned timeout = 200;
  int unsigned cap = TileZeroCap;
  axi_txn lost[$];
  axi_txn write;
  axi_txn read;
  bit seen[int];
  longint fault_end;
  longint last_sync = -1;
  int syncs = 0;
  int drawn = 0;
  int count;
  longint first_exec;
  logic [31:0] stale_before, dup_before, late_before, stale_after, dup_after, late_after;
  if (cap > 64) begin
    test_error("confirm_cap_sync needs the test build with a lowered cap (dv/top/tb_top_cap.f)");
    return;
  end
  watchdog_limit = fabric_cycle + 12_000;
  aw_log_on = 1'b1;
  apb_write_check(ni_reg(src, 0), 32'(timeout));
  apb_write_check(RegFaultCtrl, FaultCtrlReset | 32'h0000_00FF);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirWest, 0, 0, 1'b1);
  watch_bundle(DirSouth, 0, 0, 1'b1);

  // Copies into tile 6 vanish on both algorithms
  vanish_on = 1'b1;
  fork
    vanish_requests(DirNorth, 0, 2, DirEast, 1, 1);
  join_none
  for (int i = 0; i < int'(cap) + 3; i++) begin
    axi_txn t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * i), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, i % 4);
    expect_slverr(t);
    lost.push_back(t);
  end
  foreach (lost[i]) wait_txn(lost[i]);
  wait_fabric(2 * int'(timeout));
  vanish_on = 1'b0;
  wait_fabric(4);
  fault_end = fabric_cycle;

  // What happened while the copies vanished
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (h.src != src || h.dst != dst) continue;
    if (h.opcode == OpRead && h.attempt == 1'b0 && !seen.exists(int'(h.seq))) begin
      seen[int'(h.seq)] = 1'b1;
      drawn++;
    end
    if (h.opcode == OpSync) begin
      if (last_sync >= 0 && link_heads[i].cycle - last_sync < longint'(timeout)) begin
        test_error($sformatf("syncs at cycles %0d and %0d, less than one lifetime apart", last_sync,
                             link_heads[i].cycle));
      end
      last_sync = link_heads[i].cycle;
      syncs++;
    end
  end
  $display("confirm_cap_sync: %0d sequence numbers drawn with a cap of %0d, %0d syncs, %0d flits corrupted, fault over at %0d",
           drawn, cap, syncs, corrupt_hits, fault_end);
  if (drawn != int'(cap)) test_error($sformatf("%0d sequence numbers drawn, the cap is %0d", drawn, cap));
  foreach (seen[seq]) if (seq >= int'(cap)) test_error($sformatf("sequence number %0d drawn past the cap", seq));
  if (syncs == 0) test_error("no sync left tile 0 while the cap held its pieces");
  foreach (lost[i]) begin
    if (lost[i].resp != RespSlvErr) test_error($sformatf("%s ended %s", lost[i].describe(), resp_name(lost[i].resp)));
    if (i >= int'(cap) && lost[i].done_cycle - lost[i].request_cycle <= 2 * longint'(timeout)) begin
      test_error($sformatf("%s held by the cap ended after %0d cycles, within two timeouts",
                           lost[i].describe(), lost[i].done_cycle - lost[i].request_cycle));
    end
  end

  // After the fault one sync must let a write and its read-back through
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_before);
  write = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h1000), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 1);
  issue(write);
  wait_txn(write);
  read = make_txn(src, 1'b0, write.addr, write.len, write.size, BurstIncr, 1);
  issue(read);
  wait_txn(read);
  wait_fabric(50);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_after);
  count = exec_count(write.addr, first_exec);
  $display("confirm_cap_sync: after the fault %0d syncs and %0d acknowledges, write ended %s (ran %0d times), read ended %s; target stale_drop %0d to %0d, dup_drop %0d to %0d, late_drop %0d to %0d",
           count_heads(src, dst, OpSync, fault_end, fabric_cycle),
           count_heads(dst, src, OpSyncAck, fault_end, fabric_cycle), resp_name(write.resp), count,
           resp_name(read.resp), stale_before, stale_after, dup_before, dup_after, late_before, late_after);
  if (count_heads(dst, src, OpSyncAck, fault_end, fabric_cycle) == 0) test_error("no sync acknowledge reached tile 0 after the fault");
  if (write.resp != RespOkay || read.resp != RespOkay) test_error("the write or the read after the fault did not end OKAY");
  if (count != 1) test_error($sformatf("the write after the fault ran %0d times", count));
  if (find_head(src, dst, OpWrite, int'(cap), 0, fault_end) < 0) begin
    test_error($sformatf("the write after the fault did not go out with sequence number %0d", cap));
  end
  if (stale_after != stale_before || dup_after != dup_before || late_after != late_before) begin
    test_error("the target dropped a copy after the fault");
  end
  drain(3000);
endtask

// A late sync, in the test build where tile 0 has a cap of 8. The slave of tile 6 holds eight
// writes of tile 0, so their responses stay away and the cap binds at the ninth. Its sync
// (base 0) is held in router (1,0) by withholding the credits of request VC 0 on (1,0)-(2,0).
// The slave is then let go, the cap lifts, and four critical reads of the written data pass on
// Extended-YX, so tile 6 expects sequence number 12. The sync is let through short of its
// lifetime. Its base
// is behind, so nothing may change at the target: four more writes must pass with no NACK
// and no stale drop, and every write runs once.
task automatic protocol_late_sync();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned timeout = 700;
  int unsigned cap = TileZeroCap;
  axi_txn first[$];
  axi_txn critical[$];
  axi_txn last[$];
  int sync_head;
  int sync_through;
  longint age;
  logic [31:0] stale_before, nack_before, stale_after, nack_after, dup_before, dup_after;
  if (cap > 64) begin
    test_error("late_sync needs the test build with a lowered cap (dv/top/tb_top_cap.f)");
    return;
  end
  watchdog_limit = fabric_cycle + 12_000;
  aw_log_on = 1'b1;
  apb_write_check(ni_reg(src, 0), 32'(timeout));
  apb_write_check(ni_reg(dst, 0), 32'(timeout));
  hold_prepare(DirEast, 0, 1, VcReq0);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirEast, 0, 1, 1'b1);
  wait_fabric(20);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);
  apb_read(RegCntIni + 4 * EventNack, nack_before);

  // Eight writes wait at the slave
  slave_hold[dst] = 1'b1;
  for (int i = 0; i < int'(cap); i++) begin
    axi_txn t = make_txn(src, 1'b1, private_base(src, dst) + addr_t'(64 * i), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, 0);
    issue(t);
    first.push_back(t);
  end
  while (count_on(DirEast, 0, 1, src, dst, OpWrite, -1, -1, 0, fabric_cycle) < int'(cap)
         && fabric_cycle < watchdog_limit) @(posedge clk);
  wait_fabric(30);

  // Use up the credits with traffic from tile 1 to tile 2
  hold_start();
  while (hold_available() > 0) begin
    int unsigned tile_bus = ini_bytes(1);
    bit is_write = hold_available() >= 5;
    axi_txn t = make_txn(1, is_write, private_base(1, 2) + addr_t'(64 * hold_available()),
                         PieceBytes / tile_bus - 1, log2_bytes(tile_bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end

  // The ninth piece is held by the cap and its sync by the credit hold. Four critical reads
  // leave room in router (1,0) for their Extended-XY copies, so none waits in router (0,0)
  // ahead of an Extended-YX copy.
  for (int i = 0; i < 4; i++) begin
    axi_txn t = make_txn(src, 1'b0, first[i].addr, PieceBytes / bus - 1, log2_bytes(bus),
                         BurstIncr, 1);
    t.user = 1'b1;
    issue(t);
    critical.push_back(t);
    if (i == 0) begin
      while (find_head(src, dst, OpSync, -1, -1, 0) < 0 && fabric_cycle < watchdog_limit) @(posedge clk);
    end
  end
  sync_head = find_head(src, dst, OpSync, -1, -1, 0);
  if (sync_head < 0) begin
    test_error("no sync left tile 0 at the cap");
    hold_end(500);
    return;
  end
  $display("late_sync: sync with base %0d left tile 0 at cycle %0d", link_heads[sync_head].head.seq,
           link_heads[sync_head].cycle);
  wait_fabric(50);
  slave_hold[dst] = 1'b0;
  foreach (first[i]) wait_txn(first[i]);
  foreach (critical[i]) wait_txn(critical[i]);

  // The sync goes on short of its lifetime
  while (fabric_cycle < link_heads[sync_head].cycle + longint'(timeout) - 150) @(posedge clk);
  hold_end(500);
  wait_fabric(100);
  sync_through = -1;
  foreach (link_heads[i]) begin
    if (link_heads[i].dir == DirEast && link_heads[i].x == 1 && link_heads[i].head.opcode == OpSync
        && link_heads[i].head.src == src) sync_through = i;
  end
  if (sync_through < 0) test_error("the held sync never went on toward tile 6");
  else begin
    age = link_heads[sync_through].cycle - link_heads[sync_head].cycle;
    $display("late_sync: the sync crossed (1,0)-(2,0) %0d cycles after it left, with every critical read done by %0d",
             age, critical[critical.size()-1].done_cycle);
    if (age < longint'(timeout) - 200 || age >= longint'(timeout)) begin
      test_error($sformatf("the sync was held %0d cycles, not just short of its lifetime of %0d", age, timeout));
    end
    if (critical[critical.size()-1].done_cycle > link_heads[sync_through].cycle) begin
      test_error("the critical reads had not all ended before the sync went on");
    end
  end

  // Writes after the late sync
  for (int i = 0; i < 4; i++) begin
    axi_txn t = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h1000 + 64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 2);
    issue(t);
    last.push_back(t);
  end
  foreach (last[i]) wait_txn(last[i]);
  wait_fabric(50);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  apb_read(RegCntIni + 4 * EventNack, nack_after);
  $display("late_sync: target stale_drop %0d to %0d, dup_drop %0d to %0d, initiator nack %0d to %0d",
           stale_before, stale_after, dup_before, dup_after, nack_before, nack_after);
  if (stale_after != stale_before) test_error("the target dropped a copy as stale");
  if (nack_after != nack_before) test_error("a NACK reached an initiator");
  if (dup_after - dup_before != critical.size()) begin
    test_error($sformatf("%0d second copies dropped at the target, %0d expected (the held copies of the critical reads)",
                         dup_after - dup_before, critical.size()));
  end
  foreach (first[i]) if (first[i].resp != RespOkay) test_error($sformatf("%s ended %s", first[i].describe(), resp_name(first[i].resp)));
  foreach (critical[i]) if (critical[i].resp != RespOkay) test_error($sformatf("%s ended %s", critical[i].describe(), resp_name(critical[i].resp)));
  foreach (last[i]) if (last[i].resp != RespOkay) test_error($sformatf("%s ended %s", last[i].describe(), resp_name(last[i].resp)));
  foreach (first[i]) begin
    longint when;
    if (exec_count(first[i].addr, when) != 1) test_error($sformatf("%s did not run exactly once", first[i].describe()));
  end
  foreach (last[i]) begin
    longint when;
    if (exec_count(last[i].addr, when) != 1) test_error($sformatf("%s did not run exactly once", last[i].describe()));
  end
  drain(3000);
  hold_check_settled(500);
endtask

// A repeat followed by a give-up, with copies that outlive their slot. Tile 0 reads tile 6
// twice with ID 3. Once R0's first copy has crossed (1,0)-(2,0), the credits of request VC 0
// on that bundle are withheld, so router (1,0) keeps everything tile 0 sends on Extended-XY
// from then on. R0's response is lost on (2,1)-(2,0), so R0 is resent on Extended-YX and
// executes again. R1 leaves 260 cycles after R0 and its first copy is held. R0's re-executed
// data marks R1 for a repeat, which waits for R1's first copy to time out. The repeat then
// leaves on Extended-XY (the protocol note leaves the order of the algorithm change and the
// repeat free) and is held too. Its timeout is R1's first failure, the resend on Extended-YX
// is swallowed on (0,0)-(0,1), and R1 ends with SLVERR at the second. Tile 6 keeps a
// lifetime of 1,500 cycles against tile 0's timeout of 300, so R1's copies stay alive. A
// critical read R2 of the same ID passes on Extended-YX with a base that skips R1. When the
// hold ends, both copies of R1 reach a window entry that never executed, and the target must
// count each as a late drop and none as stale.
//
// In the model R1's repeat fails while its resend is still alive. The initiator NI holds a
// repeat until the copy before it is answered or has timed out, so with one lifetime on every
// tile no copy of a given-up read is alive, and the longer lifetime of tile 6 stands in for
// that.
task automatic protocol_repeat_then_give_up();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned timeout = 300;
  int unsigned lifetime = 1500;
  axi_txn r0;
  axi_txn r1;
  axi_txn r2;
  int seq0, seq1;
  int reexec, first1, copy2, repeats1, held1, early1;
  longint released;
  logic [31:0] stale_before, late_before, dup_before, stale_after, late_after, dup_after;
  watchdog_limit = fabric_cycle + 10_000;
  apb_write_check(ni_reg(src, 0), 32'(timeout));
  apb_write_check(ni_reg(dst, 0), 32'(lifetime));
  apb_write_check(RegFaultCtrl, FaultCtrlReset | 32'h0000_00FF);
  hold_prepare(DirEast, 0, 1, VcReq0);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirEast, 0, 1, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirSouth, 0, 0, 1'b1);
  watch_bundle(DirWest, 0, 0, 1'b1);
  wait_fabric(20);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_before);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);

  // R0 runs and its response is lost
  corrupt_hits = 0;
  corrupt_next(DirSouth, 0, 2, 1'b1, 1'b1);
  r0 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h200), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 3);
  issue(r0);
  while (find_head(src, dst, OpRead, -1, 0, 0) < 0 && fabric_cycle < watchdog_limit) @(posedge clk);
  seq0 = find_head(src, dst, OpRead, -1, 0, 0) >= 0
      ? int'(link_heads[find_head(src, dst, OpRead, -1, 0, 0)].head.seq) : -1;

  // Hold request VC 0 on (1,0)-(2,0) behind R0's first copy, using up the credits with traffic
  // from tile 1 to tile 2
  while (count_on(DirEast, 0, 1, src, dst, OpRead, seq0, 0, 0, fabric_cycle) == 0
         && fabric_cycle < watchdog_limit) @(posedge clk);
  hold_start();
  while (hold_available() > 0) begin
    int unsigned tile_bus = ini_bytes(1);
    bit is_write = hold_available() >= 5;
    axi_txn t = make_txn(1, is_write, private_base(1, 2) + addr_t'(64 * hold_available()),
                         PieceBytes / tile_bus - 1, log2_bytes(tile_bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
  end
  if (corrupt_hits != 1) test_error("R0's response was not corrupted");

  // R1 is held, repeated and held again, and its resend is swallowed on (0,0)-(0,1)
  while (fabric_cycle < r0.start_cycle + 260) @(posedge clk);
  r1 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h240), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 3);
  expect_slverr(r1);
  while (find_head(src, dst, OpRead, -1, 0, r1.start_cycle) < 0 && fabric_cycle < watchdog_limit) @(posedge clk);
  seq1 = find_head(src, dst, OpRead, -1, 0, r1.start_cycle) >= 0
      ? int'(link_heads[find_head(src, dst, OpRead, -1, 0, r1.start_cycle)].head.seq) : -1;
  while (count_on(DirEast, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle) == 0 && !r1.done
         && fabric_cycle < watchdog_limit) @(posedge clk);
  corrupt_hits = 0;
  corrupt_next(DirNorth, 0, 0, 1'b0, 1'b0);
  wait_txn(r0);
  wait_txn(r1);
  if (corrupt_hits != 1) test_error("R1's resend was not corrupted");

  // R2 skips R1 on Extended-YX
  r2 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h280), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 3);
  r2.user = 1'b1;
  issue(r2);
  wait_txn(r2);
  wait_fabric(50);
  released = fabric_cycle;
  hold_end(500);
  wait_fabric(200);

  // The sequence of events
  first1 = find_head(src, dst, OpRead, -1, 0, r1.start_cycle);
  reexec = -1;
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (reexec < 0 && h.src == dst && h.dst == src && h.opcode == OpReadRsp && int'(h.seq) == seq0
        && h.attempt) reexec = i;
  end
  copy2 = find_head(src, dst, OpRead, -1, 0, r2.start_cycle);
  repeats1 = count_on(DirEast, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle)
      + count_on(DirNorth, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle);
  early1 = count_on(DirEast, 0, 1, src, dst, OpRead, seq1, -1, 0, released);
  held1 = count_on(DirEast, 0, 1, src, dst, OpRead, seq1, -1, released, fabric_cycle);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_after);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  $display("repeat_then_give_up: R0 seq %0d ended %s, its re-executed data reached tile 0 at %0d; R1 seq %0d left at %0d and ended %s at %0d",
           seq0, resp_name(r0.resp), reexec >= 0 ? link_heads[reexec].cycle : -1, seq1,
           first1 >= 0 ? link_heads[first1].cycle : -1, resp_name(r1.resp), r1.done_cycle);
  $display("repeat_then_give_up: %0d copies of R1 with attempt 1 left tile 0, %0d copies of R1 went on after the hold ended at %0d; R2 seq %0d base offset %0d ended %s",
           repeats1, held1, released, copy2 >= 0 ? int'(link_heads[copy2].head.seq) : -1,
           copy2 >= 0 ? int'(link_heads[copy2].head.base_offset) : -1, resp_name(r2.resp));
  $display("repeat_then_give_up: target stale_drop %0d to %0d, late_drop %0d to %0d, dup_drop %0d to %0d",
           stale_before, stale_after, late_before, late_after, dup_before, dup_after);
  if (seq0 < 0 || first1 < 0) test_error("the first copies of R0 and R1 were not seen leaving tile 0");
  if (reexec < 0) test_error("no re-executed response of R0 reached tile 0");
  else if (first1 < 0 || !(link_heads[first1].cycle < link_heads[reexec].cycle
                           && link_heads[reexec].cycle < r1.done_cycle)) begin
    test_error("R1 was not waiting when R0's re-executed data arrived");
  end
  if (r0.resp != RespOkay) test_error($sformatf("R0 ended %s", resp_name(r0.resp)));
  if (r1.resp != RespSlvErr) test_error($sformatf("R1 ended %s", resp_name(r1.resp)));
  if (r2.resp != RespOkay) test_error($sformatf("R2 ended %s", resp_name(r2.resp)));
  if (repeats1 != 2) test_error($sformatf("%0d copies of R1 with attempt 1, a repeat and a resend expected", repeats1));
  if (early1 != 0 || held1 != 2) begin
    test_error($sformatf("%0d copies of R1 passed (1,0)-(2,0) during the hold and %0d after it, 0 and 2 expected",
                         early1, held1));
  end
  if (copy2 < 0 || int'(link_heads[copy2].head.seq) != seq1 + 1) test_error("R2 did not draw the sequence number after R1's");
  else if (link_heads[copy2].head.base_offset != '0) test_error("R2's base did not skip R1");
  if (late_after - late_before != held1) begin
    test_error($sformatf("%0d late drops at the target, %0d expected (R1's held copies)",
                         late_after - late_before, held1));
  end
  if (dup_after - dup_before != 1) begin
    test_error($sformatf("%0d second copies dropped at the target, one expected (R2's held copy)",
                         dup_after - dup_before));
  end
  if (stale_after != stale_before) test_error("the target logged a copy as stale");
  drain(3000);
  hold_check_settled(500);
endtask

task automatic test_protocol();
  string name = "";
  void'($value$plusargs("case=%s", name));
  case (name)
    "filter_reexec_no_entry": protocol_filter_reexec();
    "repeat_overtakes_original": protocol_repeat_overtakes();
    "completion_after_lap": protocol_completion_after_lap();
    "confirm_cap_sync": protocol_confirm_cap_sync();
    "late_sync": protocol_late_sync();
    "repeat_then_give_up": protocol_repeat_then_give_up();
    default: test_error($sformatf("no top-level form of protocol case '%s'", name));
  endcase
endtask
