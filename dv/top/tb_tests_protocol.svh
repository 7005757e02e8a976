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
// The repeat leaves on the preferred algorithm, Extended-YX, because R0's timeout set the
// health bit of Extended-XY. If it reaches the target first, the original copy must then be
// dropped as a second copy (target dup_drop up by one). If not, the original executes as the
// next sequence number and the repeat executes again. Either way only the original copy of R1
// crosses the held link after the hold, both reads must return the new data with one
// response each, and the target must drop nothing as stale or corrupt.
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
    if (h.attempt != 1'b0) test_error("R1's repeat took the held link on Extended-XY");
  end
  if (crossed != 1) test_error($sformatf("%0d copies of R1 crossed after the hold, expected 1", crossed));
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
// and its slot gives up after two timeouts. Reads of ID 2 go through the read channel, so W1
// (ID 1) lands on W0's window entry while W0 still waits at the port. W1 times out too. W0
// alone is let through before W1's resend arrives, and W1 is let through after it. The resend
// must be parked until W1's own B, so W1 ends OKAY after its execution. Taking W0's B for
// W1's entry would answer the resend SLVERR from the cache before W1 ran.
//
// With 31 reads W1 draws W0's sequence number plus 32, a lap of the window. With 8,191 reads
// it draws W0's own sequence number after a lap of the whole sequence space, which is the
// model's case: a completion matched by sequence number alone would then take W1's entry.
// The long form takes about 20,000 fabric cycles, so W0's response, which echoes a tick that
// old, is still recognised as expired at tile 0.
task automatic protocol_completion_after_lap(int unsigned fillers);
  int src = 0;
  int dst = BlockedTarget;
  int unsigned bus = ini_bytes(src);
  int unsigned timeout = 300;
  axi_txn w0;
  axi_txn w1;
  sb_entry w0_entry;
  int w0_key;
  bit w0_kept;
  sb_entry w0_stream[$];
  axi_txn reads[$];
  int head0, head1, resend1;
  longint exec0, exec1;
  int count0, count1;
  watchdog_limit = fabric_cycle + 12_000 + 3 * longint'(fillers);
  aw_log_on = 1'b1;
  set_lifetime(timeout);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  aw_gate(1'b1);

  // W0 waits at the port and its slot gives up
  w0 = make_txn(src, 1'b1, error_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
  w0_entry = sb.start(w0);
  ini_queue[src].push_back(w0);
  wait_txn(w0);
  if (w0.resp != RespSlvErr) test_error($sformatf("W0 ended %s while its AW was held", resp_name(w0.resp)));

  // Reads through the read channel, with the head monitor off so that its record stays short
  watch_bundle(DirEast, 0, 0, 1'b0);
  watch_bundle(DirNorth, 0, 0, 1'b0);
  for (int i = 0; i < int'(fillers); i++) begin
    axi_txn r;
    if (fillers <= 32) begin
      r = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * i), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 2);
    end else begin
      while (open_count(src) >= 32) @(posedge clk);
      r = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * (i % 64)), 0,
                   log2_bytes(bus), BurstIncr, 2);
    end
    issue(r);
    reads.push_back(r);
    while (reads.size() > 0 && reads[0].done) void'(reads.pop_front());
  end
  foreach (reads[i]) wait_txn(reads[i]);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);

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
  if (link_heads[head1].head.seq != link_heads[head0].head.seq + SeqW'(fillers + 1)) begin
    test_error($sformatf("W1 drew sequence number %0d, W0's plus %0d (%0d) expected",
                         link_heads[head1].head.seq, fillers + 1,
                         link_heads[head0].head.seq + SeqW'(fillers + 1)));
  end

  // W0's B comes late, before W1's resend. The scoreboard retires a write 4,000 cycles after
  // its response, so W0's record is put back to match its execution in the long form.
  w0_key = sb.stream_key(w0_entry.target, src, int'(w0.id), 1'b1);
  w0_kept = 1'b0;
  if (sb.streams.exists(w0_key)) foreach (sb.streams[w0_key][i]) w0_kept |= sb.streams[w0_key][i] == w0_entry;
  // The stream is changed in a copy, because Verilator 5.052 gives a method called on an
  // element of another object's associative array a read-only element
  if (!w0_kept) begin
    w0_stream = sb.streams[w0_key];
    w0_stream.push_front(w0_entry);
    sb.streams[w0_key] = w0_stream;
  end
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
  set_lifetime(timeout);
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

// SWALLOWED REQUESTS
// Request flits on a few bundles get a double error, so the router behind the bundle drops
// the packet and sends no answer. A bundle swallows every request flit while swallow_all is
// set, or the next swallow_left of them. Unlike vanish_requests this catches flits on several
// bundles in the same cycle.
bit swallow_all[4][tmw_pkg::MeshY][tmw_pkg::MeshX];
int swallow_left[4][tmw_pkg::MeshY][tmw_pkg::MeshX];
int swallowed = 0;

`define TB_SWALLOW_LINK(name, net, d, yy, xx) \
  link_fwd_t name; \
  always @(negedge clk) begin \
    if ((swallow_all[d][yy][xx] || swallow_left[d][yy][xx] > 0) \
        && flit_matches(u_dut.u_mesh.net[yy][xx], 1'b0, 1'b0)) begin \
      name = u_dut.u_mesh.net[yy][xx]; \
      name.flit = name.flit ^ FlitCodeW'(3); \
      force u_dut.u_mesh.net[yy][xx].flit = name.flit; \
      swallowed++; \
      if (swallow_left[d][yy][xx] > 0) swallow_left[d][yy][xx]--; \
      @(posedge clk); \
      #(FabricPeriod / 8); \
      release u_dut.u_mesh.net[yy][xx].flit; \
    end \
  end

// Forces on members of link array elements, which slang refuses (see the credit hold)
`pragma diagnostic push
`pragma diagnostic ignore="-Wbad-procedural-force"
`TB_SWALLOW_LINK(swallow_north_0_2, fwd_north, 2, 0, 2)
`TB_SWALLOW_LINK(swallow_east_1_1, fwd_east, 0, 1, 1)
`TB_SWALLOW_LINK(swallow_east_0_0, fwd_east, 0, 0, 0)
`pragma diagnostic pop

// The last links into tile 6, (2,0)-(2,1) for Extended-XY from tile 0 and (1,1)-(2,1) for
// Extended-YX
function automatic void swallow_into_six(bit on);
  swallow_all[DirNorth][0][2] = on;
  swallow_all[DirEast][1][1] = on;
endfunction

// The confirmation cap on the shipped configuration, where it is 4,095. Every request flit on
// the last links into tile 6 is swallowed, with the uncorrectable threshold at zero (detector
// off) so that no port dies. Tile 0 keeps 32 one-beat reads to tile 6 open with a timeout of
// 16 cycles until 4,098 have ended. The first 4,095 draw sequence numbers 0 to 4,094 and end
// with SLVERR after two timeouts, and the last three are held by the cap and end with SLVERR
// without a sequence number, while the syncs vanish too. Tile 6 has seen nothing, so its
// expected number is still 0, 4,095 behind tile 0's next one. Once the fault is gone and the
// timeout is 300, a write must go out as sequence number 4,095 behind a sync with that base,
// run once and end OKAY, and a read must return its data, with no copy dropped at the target.
// Without the cap tile 0 would draw 4,096 and more, and the next copy would look stale.
task automatic protocol_confirm_cap_shipped();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned fault_timeout = 16;
  int unsigned timeout = 300;
  int unsigned cap = TileZeroCap;
  int unsigned pieces = cap + 3;
  axi_txn open_reads[$];
  axi_txn held[$];
  axi_txn write;
  axi_txn read;
  bit seen[int];
  longint fault_end;
  longint last_sync = -1;
  int syncs = 0;
  int close_syncs = 0;
  int drawn = 0;
  int past_cap = 0;
  int not_slverr = 0;
  int sync_after, ack_after;
  int count;
  int unsigned reads_before;
  longint first_exec;
  logic [31:0] stale_before, dup_before, late_before, stale_after, dup_after, late_after;
  logic [31:0] timeouts_before, timeouts_after;
  if (cap != (1 << (SeqW - 1)) - 1) begin
    test_error("confirm_cap_sync_shipped needs the shipped cap (dv/top/tb_top.f)");
    return;
  end
  watchdog_limit = fabric_cycle + 40_000;
  aw_log_on = 1'b1;
  set_lifetime(fault_timeout);
  apb_write_check(RegFaultCtrl, FaultCtrlReset & 32'hFFFF_FF00);
  apb_read(RegCntIni + 4 * EventTimeout, timeouts_before);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirWest, 0, 0, 1'b1);
  watch_bundle(DirSouth, 0, 0, 1'b1);

  // Copies into tile 6 vanish on both algorithms
  reads_before = slave_ar_taken[dst][src];
  swallow_into_six(1'b1);
  for (int i = 0; i < int'(pieces); i++) begin
    axi_txn t;
    while (open_count(src) >= 32) @(posedge clk);
    t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * (i % 64)), 0, log2_bytes(bus),
                 BurstIncr, i % 4);
    expect_slverr(t);
    open_reads.push_back(t);
    if (i >= int'(cap)) held.push_back(t);
    while (open_reads.size() > 0 && open_reads[0].done) begin
      if (open_reads[0].resp != RespSlvErr) not_slverr++;
      void'(open_reads.pop_front());
    end
  end
  foreach (open_reads[i]) begin
    wait_txn(open_reads[i]);
    if (open_reads[i].resp != RespSlvErr) not_slverr++;
  end
  wait_fabric(4 * int'(fault_timeout) + 100);
  swallow_into_six(1'b0);
  wait_fabric(4);
  fault_end = fabric_cycle;
  apb_read(RegCntIni + 4 * EventTimeout, timeouts_after);

  // What happened while the copies vanished
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (h.src != src || h.dst != dst) continue;
    if (h.opcode == OpRead && h.attempt == 1'b0 && !seen.exists(int'(h.seq))) begin
      seen[int'(h.seq)] = 1'b1;
      drawn++;
      if (int'(h.seq) >= int'(cap)) past_cap++;
    end
    if (h.opcode == OpSync) begin
      if (last_sync >= 0 && link_heads[i].cycle - last_sync < longint'(fault_timeout)) close_syncs++;
      last_sync = link_heads[i].cycle;
      syncs++;
    end
  end
  $display("confirm_cap_sync_shipped: %0d sequence numbers drawn with a cap of %0d, %0d syncs, %0d request flits swallowed, %0d timeouts, fault over at %0d",
           drawn, cap, syncs, swallowed, timeouts_after - timeouts_before, fault_end);
  if (drawn != int'(cap)) test_error($sformatf("%0d sequence numbers drawn, the cap is %0d", drawn, cap));
  if (past_cap > 0) test_error($sformatf("%0d sequence numbers drawn at or past the cap", past_cap));
  if (syncs == 0) test_error("no sync left tile 0 while the cap held its pieces");
  if (close_syncs > 0) test_error($sformatf("%0d syncs left less than one lifetime after the one before", close_syncs));
  if (not_slverr > 0) test_error($sformatf("%0d reads did not end SLVERR while every copy vanished", not_slverr));
  if (slave_ar_taken[dst][src] != reads_before) test_error("a read reached tile 6 while its copies should vanish");
  foreach (held[i]) begin
    if (held[i].done_cycle - held[i].request_cycle <= 2 * longint'(fault_timeout)) begin
      test_error($sformatf("%s held by the cap ended after %0d cycles, within two timeouts",
                           held[i].describe(), held[i].done_cycle - held[i].request_cycle));
    end
  end

  // After the fault one sync must carry tile 6 over 4,095 sequence numbers
  set_lifetime(timeout);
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
  sync_after = -1;
  ack_after = -1;
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].cycle < fault_end) continue;
    if (sync_after < 0 && h.src == src && h.dst == dst && h.opcode == OpSync) sync_after = i;
    if (ack_after < 0 && h.src == dst && h.dst == src && h.opcode == OpSyncAck) ack_after = i;
  end
  $display("confirm_cap_sync_shipped: after the fault sync base %0d, acknowledge of base %0d, write ended %s (ran %0d times), read ended %s; target stale_drop %0d to %0d, dup_drop %0d to %0d, late_drop %0d to %0d",
           sync_after >= 0 ? int'(link_heads[sync_after].head.seq) : -1,
           ack_after >= 0 ? int'(link_heads[ack_after].head.seq) : -1, resp_name(write.resp), count,
           resp_name(read.resp), stale_before, stale_after, dup_before, dup_after, late_before, late_after);
  if (sync_after < 0) test_error("no sync left tile 0 after the fault");
  else if (int'(link_heads[sync_after].head.seq) != int'(cap)) begin
    test_error($sformatf("the sync after the fault carried base %0d, %0d expected",
                         link_heads[sync_after].head.seq, cap));
  end
  if (ack_after < 0) test_error("no sync acknowledge reached tile 0 after the fault");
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

// Lets exactly a number of credits of the held VC reach the sender, then withholds them again
task automatic hold_release_some(int count, int max_cycles);
  int credited = hold_credited;
  longint deadline = fabric_cycle + longint'(max_cycles);
  @(negedge clk);
  hold_mode = HoldRefund;
  while (hold_credited - credited < count && fabric_cycle < deadline) @(negedge clk);
  hold_mode = HoldBlock;
  if (hold_credited - credited != count) begin
    test_error($sformatf("%0d credits reached the sender of the held VC, %0d wanted",
                         hold_credited - credited, count));
  end
endtask

// A late sync. In the test build, where tile 0 has a cap of 8, four critical reads of tile 0
// to tile 6 vanish on the last links into tile 6 (timeout 100, uncorrectable threshold 255),
// so tile 0 gives up sequence numbers 0 to 3 while tile 6 still expects 0. The credits of
// request VC 0 on (1,0)-(2,0) are then withheld and the timeout is raised to 700 on tiles 0
// and 6. Four reads (4 to 7) wait in router (1,0), and the ninth piece, a critical read, is
// held by the cap, so tile 0 sends a sync with base 4. That base is ahead of tile 6's expected
// number when it leaves. Exactly four credits are then given back, so the reads go on and the
// sync stays. Their base moves tile 6 to 4, their responses lift the cap, and the ninth read
// and three more critical reads pass on Extended-YX, which takes tile 6 to 12. The sync goes
// on 400 cycles after it left, with a base now behind, and must change nothing: the held
// Extended-XY copies of the four critical reads must each be dropped as a second copy, four
// writes after it must pass, and no copy may be NACKed or dropped as stale or late.
//
// On the shipped configuration, with a cap of 4,095, the first step gives up 4,091 critical
// reads (32 open, timeout 16, uncorrectable detector off), and the sync carries base 4,091.
task automatic protocol_late_sync();
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned cap = TileZeroCap;
  bit shipped = cap > 64;
  int unsigned fault_timeout = shipped ? 16 : 100;
  int unsigned timeout = 700;
  int unsigned given_up = shipped ? cap - 4 : cap / 2;
  int not_slverr = 0;
  axi_txn lost[$];
  axi_txn waiting[$];
  axi_txn critical[$];
  axi_txn last[$];
  longint phase_start;
  int sync_head;
  int sync_through;
  int ack;
  int crossed_early;
  int executed_at_sync;
  int unsigned ar_before;
  longint age;
  logic [31:0] stale_before, late_before, nack_before, tgt_nack_before, dup_before;
  logic [31:0] stale_after, late_after, nack_after, tgt_nack_after, dup_after;
  watchdog_limit = fabric_cycle + 15_000 + 6 * longint'(given_up);
  aw_log_on = 1'b1;
  set_lifetime(fault_timeout);
  apb_write_check(RegFaultCtrl, shipped ? FaultCtrlReset & 32'hFFFF_FF00
                                        : FaultCtrlReset | 32'h0000_00FF);
  wait_fabric(20);
  ar_before = slave_ar_taken[dst][src];

  // The sequence numbers below the last four short of the cap are given up unseen. The head
  // monitor is still off, so that its record stays short.
  swallow_into_six(1'b1);
  for (int i = 0; i < int'(given_up); i++) begin
    axi_txn t;
    while (open_count(src) >= 32) @(posedge clk);
    t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * (i % 64)), 0, log2_bytes(bus),
                 BurstIncr, 0);
    t.user = 1'b1;
    expect_slverr(t);
    lost.push_back(t);
    while (lost.size() > 0 && lost[0].done) begin
      if (lost[0].resp != RespSlvErr) not_slverr++;
      void'(lost.pop_front());
    end
  end
  foreach (lost[i]) begin
    wait_txn(lost[i]);
    if (lost[i].resp != RespSlvErr) not_slverr++;
  end
  wait_fabric(2 * int'(fault_timeout));
  swallow_into_six(1'b0);
  $display("late_sync: %0d critical reads given up unseen, %0d request flits swallowed", given_up,
           swallowed);
  if (not_slverr > 0) test_error($sformatf("%0d reads did not end SLVERR while every copy vanished", not_slverr));
  if (slave_ar_taken[dst][src] != ar_before) test_error("a read reached tile 6 while its copies should vanish");

  // Withhold the credits, using them up with traffic from tile 1 to tile 2
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirEast, 0, 1, 1'b1);
  watch_bundle(DirWest, 0, 0, 1'b1);
  set_lifetime(timeout);
  hold_prepare(DirEast, 0, 1, VcReq0);
  wait_fabric(20);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_before);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);
  apb_read(RegCntTgt + 4 * EventNack, tgt_nack_before);
  apb_read(RegCntIni + 4 * EventNack, nack_before);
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

  // Four reads wait in router (1,0), and the ninth piece sends the sync
  phase_start = fabric_cycle;
  for (int i = 0; i < int'(cap - given_up); i++) begin
    axi_txn t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'(64 * i), 0, log2_bytes(bus),
                         BurstIncr, 1);
    issue(t);
    waiting.push_back(t);
  end
  while (count_on(DirEast, 0, 0, src, dst, OpRead, -1, 0, phase_start, fabric_cycle) < int'(cap - given_up)
         && fabric_cycle < watchdog_limit) @(posedge clk);
  for (int i = 0; i < 4; i++) begin
    axi_txn t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h400 + 64 * i), 0,
                         log2_bytes(bus), BurstIncr, 2);
    t.user = 1'b1;
    issue(t);
    critical.push_back(t);
    if (i == 0) begin
      while (find_head(src, dst, OpSync, -1, -1, phase_start) < 0 && fabric_cycle < watchdog_limit) @(posedge clk);
    end
  end
  sync_head = find_head(src, dst, OpSync, -1, -1, phase_start);
  if (sync_head < 0) begin
    test_error("no sync left tile 0 at the cap");
    hold_end(500);
    return;
  end
  crossed_early = count_on(DirEast, 0, 1, src, dst, OpRead, -1, -1, phase_start, fabric_cycle);
  executed_at_sync = int'(slave_ar_taken[dst][src] - ar_before);
  $display("late_sync: sync with base %0d left tile 0 at cycle %0d; %0d reads of tile 0 had passed (1,0)-(2,0) and tile 6 had run %0d",
           link_heads[sync_head].head.seq, link_heads[sync_head].cycle, crossed_early, executed_at_sync);
  if (int'(link_heads[sync_head].head.seq) != int'(given_up)) begin
    test_error($sformatf("the sync carried base %0d, %0d expected (the oldest open sequence number)",
                         link_heads[sync_head].head.seq, given_up));
  end
  if (crossed_early != 0 || executed_at_sync != 0) test_error("tile 6 could have seen a copy of tile 0 before the sync left");

  // The four reads go on, the cap lifts and the critical reads pass on Extended-YX
  wait_fabric(20);
  hold_release_some(int'(cap - given_up), 200);
  foreach (waiting[i]) wait_txn(waiting[i]);
  foreach (critical[i]) wait_txn(critical[i]);
  if (find_head(src, dst, OpSync, -1, -1, link_heads[sync_head].cycle + 1) >= 0) test_error("a second sync left tile 0");
  if (slave_ar_taken[dst][src] - ar_before != cap - given_up + critical.size()) begin
    test_error($sformatf("tile 6 ran %0d reads of tile 0 before the sync went on, %0d expected",
                         slave_ar_taken[dst][src] - ar_before, cap - given_up + critical.size()));
  end

  // The sync goes on, behind
  while (fabric_cycle < link_heads[sync_head].cycle + 400) @(posedge clk);
  hold_end(500);
  wait_fabric(100);
  sync_through = -1;
  foreach (link_heads[i]) begin
    if (sync_through < 0 && link_heads[i].dir == DirEast && link_heads[i].x == 1
        && link_heads[i].head.opcode == OpSync && link_heads[i].head.src == src) sync_through = i;
  end
  ack = find_head(dst, src, OpSyncAck, -1, -1, phase_start);
  if (sync_through < 0) test_error("the held sync never went on toward tile 6");
  else begin
    age = link_heads[sync_through].cycle - link_heads[sync_head].cycle;
    $display("late_sync: the sync crossed (1,0)-(2,0) %0d cycles after it left; the last critical read had ended at %0d",
             age, critical[critical.size()-1].done_cycle);
    if (age >= longint'(timeout) - 100) test_error($sformatf("the sync was held %0d cycles, too close to its lifetime of %0d", age, timeout));
    if (critical[critical.size()-1].done_cycle > link_heads[sync_through].cycle) begin
      test_error("the critical reads had not all ended before the sync went on");
    end
  end
  if (ack < 0) test_error("no sync acknowledge reached tile 0");
  else begin
    $display("late_sync: acknowledge of base %0d reached tile 0 at cycle %0d", link_heads[ack].head.seq,
             link_heads[ack].cycle);
    if (link_heads[ack].head.seq != link_heads[sync_head].head.seq) test_error("the acknowledge did not echo the sync's base");
  end

  // Writes after the late sync
  for (int i = 0; i < 4; i++) begin
    axi_txn t = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h1000 + 64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 3);
    issue(t);
    last.push_back(t);
  end
  foreach (last[i]) wait_txn(last[i]);
  wait_fabric(50);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_after);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  apb_read(RegCntTgt + 4 * EventNack, tgt_nack_after);
  apb_read(RegCntIni + 4 * EventNack, nack_after);
  $display("late_sync: target stale_drop %0d to %0d, late_drop %0d to %0d, dup_drop %0d to %0d, nack %0d to %0d; initiator nack %0d to %0d",
           stale_before, stale_after, late_before, late_after, dup_before, dup_after, tgt_nack_before,
           tgt_nack_after, nack_before, nack_after);
  if (stale_after != stale_before || late_after != late_before) test_error("the target dropped a copy as stale or late");
  if (nack_after != nack_before || tgt_nack_after != tgt_nack_before) test_error("a NACK was sent after the sync was held");
  if (dup_after - dup_before != critical.size()) begin
    test_error($sformatf("%0d second copies dropped at the target, %0d expected (the held copies of the critical reads)",
                         dup_after - dup_before, critical.size()));
  end
  foreach (waiting[i]) if (waiting[i].resp != RespOkay) test_error($sformatf("%s ended %s", waiting[i].describe(), resp_name(waiting[i].resp)));
  foreach (critical[i]) if (critical[i].resp != RespOkay) test_error($sformatf("%s ended %s", critical[i].describe(), resp_name(critical[i].resp)));
  foreach (last[i]) begin
    longint when;
    if (last[i].resp != RespOkay) test_error($sformatf("%s ended %s", last[i].describe(), resp_name(last[i].resp)));
    if (exec_count(last[i].addr, when) != 1) test_error($sformatf("%s did not run exactly once", last[i].describe()));
  end
  drain(3000);
  hold_check_settled(500);
endtask

// Config flits that cross (1,1)-(2,1) while the credit hold tracks it. They take no credit and
// the hold leaves them out of its count.
int hold_configs = 0;

always @(posedge clk) begin : count_hold_configs
  link_ctrl_t control;
  control = link_ctrl_t'(u_dut.u_mesh.fwd_east[1][1].ctrl[CtrlW-1:0]);
  if (hold_tracking && hold_dir == DirEast && hold_y == 1 && hold_x == 1 && control.ctrl.valid
      && control.ctrl.ftype == FlitConfig && control.ctrl.vc == hold_vc) begin
    hold_configs++;
  end
end

// First head of a request copy on one bundle after a given cycle, or -1
function automatic int find_head_on(int dir, int y, int x, int src, int dst, opcode_e opcode,
                                    int seq, int attempt, longint after);
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].dir != dir || link_heads[i].y != y || link_heads[i].x != x) continue;
    if (link_heads[i].cycle < after || h.src != src || h.dst != dst || h.opcode != opcode) continue;
    if (seq >= 0 && int'(h.seq) != seq) continue;
    if (attempt >= 0 && int'(h.attempt) != attempt) continue;
    return i;
  end
  return -1;
endfunction

// A repeat followed by a give-up, in the model's order and inside one lifetime. Tile 0 reads
// tile 6 twice with ID 3 (R0, then R1 a few cycles later), both on Extended-XY. Before that,
// the credits of request VC 0 on (1,1)-(2,1), the last link of Extended-YX, are withheld until
// one is left, and tile 6's slave answers after 60 cycles. R0 runs and its response is lost on
// (2,1)-(2,0). R1's first copy is swallowed on (0,0)-(1,0). Both time out. R0's resend on
// Extended-YX takes the last credit and runs again, and R1's resend is held in router (1,1).
// R0's re-executed data marks R1 for a repeat. As that data reaches router (0,0), the links
// (0,1)-(1,1) and (0,2)-(1,2) are killed by software, which tile 0's own registers do not see,
// so the repeat leaves on Extended-YX, detours north and is ejected as unreachable. The
// unreachable NACK is R1's second failure, and R1 ends with SLVERR. A critical read R2 of the
// same ID then runs through its Extended-XY copy with a base that skips R1. When the hold
// ends, R1's resend reaches a window entry that never executed and must be counted as a late
// drop, not as stale.
//
// Every NI judges copies by the one lifetime of 400 cycles. The allowance is zero, so that
// the late drop count holds the window case alone. R1's resend must still be alive when it
// reaches tile 6, so the hold ends 60 cycles before the resend expires at the latest, whether
// or not R1 and R2 have run by then. Each event is checked on the links, at the slave or at
// the master, so the test fails when the sequence is not reached in this order.
//
// With by_router set, R1 gives up another way while its repeat waits. Router (0,0) is killed
// by software once R0 has ended, which ends R1 with SLVERR at once, and is restored before the
// links are killed. The repeat must then never leave, and the rest of the sequence is the same.
task automatic protocol_repeat_then_give_up(bit by_router);
  int src = 0;
  int dst = 6;
  int unsigned bus = ini_bytes(src);
  int unsigned lifetime = 400;
  int unsigned release_margin = 60;  // cycles left of the resend's lifetime when the hold ends
  int unsigned arrival_cycles = 20;  // (1,1)-(2,1) to the filter of tile 6, with room
  int unreachable_event = 8;  // declared as EventUnreachable further down the testbench
  ref_fault_map_t map = map_of(NumRouters + 3, NumRouters + 6);  // (0,1)-(1,1), (0,2)-(1,2)
  ref_path_t yx_path;
  ref_path_t xy_path;
  axi_txn use_up;
  axi_txn r0;
  axi_txn r1;
  axi_txn r2;
  int seq0, seq1;
  int first0, first1, resend0, resend1, repeat1, reexec, nack1, copy2, through1;
  int attempts1, detoured, early1, passed0;
  longint killed, router_killed, release_by, released, r2_ran;
  int unsigned reads_before;
  logic [31:0] stale_before, late_before, dup_before, unreach_before, nack_before;
  logic [31:0] stale_after, late_after, dup_after, unreach_after, nack_after;
  logic [31:0] record;
  yx_path = walk(compute_dr(map), src, dst, RefYx);
  xy_path = walk(compute_dr(map), src, dst, RefXy);
  $display("repeat_then_give_up: with %s the routing model gives Extended-YX %s and Extended-XY %s",
           map_name(map), path_text(yx_path), path_text(xy_path));
  if (yx_path.outcome != OutUnreachable || xy_path.outcome != OutDelivered) begin
    test_error("the fault map does not cut Extended-YX alone");
  end
  watchdog_limit = fabric_cycle + 10_000;
  set_lifetime(lifetime);
  apb_write_check(RegFaultCtrl, FaultCtrlReset | 32'h0000_00FF);
  slave_min_latency[dst] = 60;
  slave_max_latency[dst] = 60;
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirNorth, 1, 0, 1'b1);
  watch_bundle(DirEast, 1, 1, 1'b1);
  watch_bundle(DirSouth, 0, 0, 1'b1);
  watch_bundle(DirWest, 0, 0, 1'b1);
  hold_prepare(DirEast, 1, 1, VcReq0);
  hold_configs = 0;
  wait_fabric(20);

  // One credit is left on (1,1)-(2,1), after a write from tile 5
  hold_start();
  use_up = make_txn(5, 1'b1, private_base(5, dst), PieceBytes / ini_bytes(5) - 1,
                    log2_bytes(ini_bytes(5)), BurstIncr, 1);
  issue(use_up);
  wait_txn(use_up);
  wait_fabric(20);
  if (hold_available() != 1) test_error($sformatf("%0d credits left on (1,1)-(2,1), one wanted", hold_available()));
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_before);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_before);
  apb_read(RegCntTgt + 4 * unreachable_event, unreach_before);
  apb_read(RegCntIni + 4 * EventNack, nack_before);

  // R0 runs and loses its response, R1's first copy is swallowed
  corrupt_hits = 0;
  corrupt_next(DirSouth, 0, 2, 1'b1, 1'b1);
  reads_before = slave_ar_taken[dst][src];
  r0 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h200), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 3);
  issue(r0);
  while (find_head(src, dst, OpRead, -1, 0, 0) < 0 && fabric_cycle < watchdog_limit) @(posedge clk);
  first0 = find_head(src, dst, OpRead, -1, 0, 0);
  seq0 = first0 >= 0 ? int'(link_heads[first0].head.seq) : -1;
  swallow_left[DirEast][0][0] = 1;
  r1 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h240), PieceBytes / bus - 1,
                log2_bytes(bus), BurstIncr, 3);
  expect_slverr(r1);
  first1 = -1;
  while (first1 < 0 && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
    first1 = find_head(src, dst, OpRead, -1, 0, first0 >= 0 ? link_heads[first0].cycle + 1 : 0);
  end
  seq1 = first1 >= 0 ? int'(link_heads[first1].head.seq) : -1;

  // R0's re-executed data, which marks R1 for its repeat
  reexec = -1;
  while (reexec < 0 && !r0.done && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
    foreach (link_heads[i]) begin
      head_t h = link_heads[i].head;
      if (h.src == dst && h.dst == src && h.opcode == OpReadRsp && int'(h.seq) == seq0 && h.attempt) reexec = i;
    end
  end

  // The links are killed once that data has passed (1,1)-(0,1), before the repeat can leave
  if (!by_router) begin
    wait_fabric(2);
    killed = fabric_cycle;
    faults_injected = 1'b1;
    apb_write(RegLinkKillH, (32'(1) << 3) | (32'(1) << 6));
    sb.fault_change(map);
  end

  // R1's resend sets the cycle by which the hold must end
  while (find_head_on(DirNorth, 0, 0, src, dst, OpRead, seq1, 1, 0) < 0 && !r1.done
         && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  resend1 = find_head_on(DirNorth, 0, 0, src, dst, OpRead, seq1, 1, 0);
  release_by = resend1 >= 0 ? link_heads[resend1].cycle + longint'(lifetime) - longint'(release_margin) : fabric_cycle;

  // A dead local router ends R1 while its repeat waits, and is restored before R2
  router_killed = -1;
  if (by_router) begin
    wait_txn(r0);
    wait_fabric(2);
    router_killed = fabric_cycle;
    faults_injected = 1'b1;
    apb_write(RegRouterKill, 32'h1);
    sb.fault_change(map_of(src, -1));
    while (!r1.done && fabric_cycle < release_by) @(posedge clk);
    apb_write(RegRouterKill, 32'h0);
    revive_all("after the kill of router (0,0)");
    killed = fabric_cycle;
    apb_write(RegLinkKillH, (32'(1) << 3) | (32'(1) << 6));
    sb.fault_change(map);
  end

  // R2 follows R1's end, and the hold ends once R2 has run at tile 6 or when time is up
  r2 = null;
  r2_ran = -1;
  while (fabric_cycle < release_by) begin
    if (r2 == null && r1.done) begin
      r2 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h280), PieceBytes / bus - 1,
                    log2_bytes(bus), BurstIncr, 3);
      r2.user = 1'b1;
      issue(r2);
    end
    if (r2 != null && slave_ar_taken[dst][src] - reads_before >= 3) begin
      r2_ran = fabric_cycle;
      break;
    end
    @(posedge clk);
  end
  clear_first_error();
  released = fabric_cycle;
  hold_end(500);

  // Whatever happened during the hold, every read must end
  wait_txn(r1);
  if (r2 == null) begin
    r2 = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h280), PieceBytes / bus - 1,
                  log2_bytes(bus), BurstIncr, 3);
    r2.user = 1'b1;
    issue(r2);
  end
  wait_txn(r2);
  wait_fabric(200);

  // The sequence of events
  resend0 = find_head_on(DirNorth, 0, 0, src, dst, OpRead, seq0, 1, 0);
  passed0 = count_on(DirEast, 1, 1, src, dst, OpRead, seq0, 1, 0, released);
  repeat1 = -1;
  if (resend1 >= 0) begin
    int north = find_head_on(DirNorth, 0, 0, src, dst, OpRead, seq1, 1, link_heads[resend1].cycle + 1);
    int east = find_head_on(DirEast, 0, 0, src, dst, OpRead, seq1, 1, link_heads[resend1].cycle + 1);
    repeat1 = (east >= 0 && (north < 0 || east < north)) ? east : north;
  end
  attempts1 = count_on(DirNorth, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle)
      + count_on(DirEast, 0, 0, src, dst, OpRead, seq1, 1, 0, fabric_cycle);
  reexec = -1;
  nack1 = -1;
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (h.src != dst || h.dst != src) continue;
    if (reexec < 0 && h.opcode == OpReadRsp && int'(h.seq) == seq0 && h.attempt) reexec = i;
    if (nack1 < 0 && h.opcode == OpNack && int'(h.seq) == seq1 && h.status == 2'(NackUnreachable)) nack1 = i;
  end
  detoured = count_on(DirNorth, 1, 0, src, dst, OpRead, -1, -1, killed, fabric_cycle);
  early1 = count_on(DirEast, 1, 1, src, dst, OpRead, seq1, -1, 0, released);
  through1 = find_head_on(DirEast, 1, 1, src, dst, OpRead, seq1, 1, released);
  copy2 = find_head(src, dst, OpRead, -1, 0, r2.start_cycle);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_after);
  apb_read(RegCntTgt + 4 * EventDupDrop, dup_after);
  apb_read(RegCntTgt + 4 * unreachable_event, unreach_after);
  apb_read(RegCntIni + 4 * EventNack, nack_after);
  apb_read(RegErrFirst, record);
  $display("repeat_then_give_up: R0 seq %0d left at %0d, resent at %0d, its re-executed data reached tile 0 at %0d, R0 ended %s",
           seq0, first0 >= 0 ? link_heads[first0].cycle : -1, resend0 >= 0 ? link_heads[resend0].cycle : -1,
           reexec >= 0 ? link_heads[reexec].cycle : -1, resp_name(r0.resp));
  $display("repeat_then_give_up: R1 seq %0d left at %0d, resent at %0d, repeated at %0d, unreachable NACK at %0d, R1 ended %s at %0d; links killed at %0d",
           seq1, first1 >= 0 ? link_heads[first1].cycle : -1, resend1 >= 0 ? link_heads[resend1].cycle : -1,
           repeat1 >= 0 ? link_heads[repeat1].cycle : -1, nack1 >= 0 ? link_heads[nack1].cycle : -1,
           resp_name(r1.resp), r1.done_cycle, killed);
  if (by_router) $display("repeat_then_give_up: router (0,0) killed at %0d", router_killed);
  $display("repeat_then_give_up: the hold had to end by %0d and ended at %0d; R2 seq %0d base offset %0d %s, ended %s at %0d",
           release_by, released, copy2 >= 0 ? int'(link_heads[copy2].head.seq) : -1,
           copy2 >= 0 ? int'(link_heads[copy2].head.base_offset) : -1,
           r2_ran >= 0 ? $sformatf("ran at tile 6 by %0d", r2_ran) : "had not run at tile 6 then",
           resp_name(r2.resp), r2.done_cycle);
  $display("repeat_then_give_up: R1's resend crossed (1,1)-(2,1) at %0d, %0d cycles after it left tile 0; %0d copies of tile 0 detoured north",
           through1 >= 0 ? link_heads[through1].cycle : -1,
           (through1 >= 0 && resend1 >= 0) ? link_heads[through1].cycle - link_heads[resend1].cycle : -1,
           detoured);
  $display("repeat_then_give_up: target stale_drop %0d to %0d, late_drop %0d to %0d, dup_drop %0d to %0d, unreachable %0d to %0d; initiator nack %0d to %0d; tile 6 ran %0d reads of tile 0",
           stale_before, stale_after, late_before, late_after, dup_before, dup_after, unreach_before,
           unreach_after, nack_before, nack_after, slave_ar_taken[dst][src] - reads_before);
  $display("repeat_then_give_up: first error record %h since the hold ended", record);

  // R0 and R1 time out, R0 runs again, R1's resend is held
  if (seq0 < 0 || first1 < 0) test_error("the first copies of R0 and R1 were not seen leaving tile 0");
  else if (seq1 != seq0 + 1) test_error($sformatf("R1 drew sequence number %0d after R0's %0d", seq1, seq0));
  if (corrupt_hits != 1) test_error("R0's response was not corrupted");
  if (swallow_left[DirEast][0][0] != 0) test_error("R1's first copy was not swallowed");
  if (resend0 < 0 || passed0 != 1) test_error("R0's resend did not take the last credit of (1,1)-(2,1)");
  if (resend1 < 0) test_error("R1's resend did not leave tile 0 on Extended-YX");
  if (early1 != 0) test_error($sformatf("%0d copies of R1 crossed (1,1)-(2,1) during the hold", early1));
  if (reexec < 0) test_error("no re-executed response of R0 reached tile 0");
  else if (resend1 < 0 || link_heads[resend1].cycle >= link_heads[reexec].cycle) begin
    test_error("R1's resend had not left when R0's re-executed data arrived");
  end

  // The repeat is refused and R1 gives up, all while its resend is held
  if (by_router) begin
    if (repeat1 >= 0) test_error($sformatf("R1 was repeated at %0d although its router had died first", link_heads[repeat1].cycle));
    if (attempts1 != 1) test_error($sformatf("%0d copies of R1 with attempt 1 left tile 0, the resend alone expected", attempts1));
    if (nack1 >= 0) test_error("an unreachable NACK of R1 reached tile 0");
    if (router_killed < 0 || r1.done_cycle < router_killed) test_error("R1 ended before its router was killed");
  end else begin
    if (repeat1 < 0) test_error("R1 was not repeated");
    else begin
      if (link_heads[repeat1].cycle < killed) test_error("R1's repeat left before the links were killed");
      if (link_heads[repeat1].dir != DirNorth) test_error("R1's repeat did not leave on Extended-YX");
      if (link_heads[repeat1].cycle >= released) begin
        test_error($sformatf("R1's repeat left at %0d, %0d cycles after its resend, which had to be let go at %0d to arrive alive",
                             link_heads[repeat1].cycle,
                             resend1 >= 0 ? link_heads[repeat1].cycle - link_heads[resend1].cycle : -1,
                             released));
      end
    end
    if (attempts1 != 2) test_error($sformatf("%0d copies of R1 with attempt 1 left tile 0, a resend and a repeat expected", attempts1));
    if (nack1 < 0) test_error("no unreachable NACK of R1 reached tile 0");
    else if (repeat1 >= 0 && !(link_heads[repeat1].cycle < link_heads[nack1].cycle
                               && link_heads[nack1].cycle <= r1.done_cycle)) begin
      test_error("R1 did not end after the unreachable NACK of its repeat");
    end
  end
  if (r1.resp != RespSlvErr) test_error($sformatf("R1 ended %s", resp_name(r1.resp)));
  if (r1.done_cycle >= released) test_error($sformatf("R1 ended at %0d, after its held resend was let go at %0d", r1.done_cycle, released));
  if (unreach_after - unreach_before != detoured || detoured != (by_router ? 1 : 2)) begin
    test_error($sformatf("%0d copies detoured north and %0d unreachable events at targets, %s expected",
                         detoured, unreach_after - unreach_before,
                         by_router ? "R2's Extended-YX copy" : "R1's repeat and R2's Extended-YX copy"));
  end

  // R2 skips R1 at tile 6 before the resend arrives there alive
  if (copy2 < 0 || int'(link_heads[copy2].head.seq) != seq1 + 1) test_error("R2 did not draw the sequence number after R1's");
  else if (link_heads[copy2].head.base_offset != '0) test_error("R2's base did not skip R1");
  if (r2_ran < 0) test_error("R2 had not run at tile 6 when R1's resend had to be let go");
  if (r2.resp != RespOkay) test_error($sformatf("R2 ended %s", resp_name(r2.resp)));
  if (through1 < 0) test_error("R1's resend did not cross (1,1)-(2,1) after the hold");
  else if (resend1 >= 0 && link_heads[through1].cycle + longint'(arrival_cycles)
           >= link_heads[resend1].cycle + longint'(lifetime)) begin
    test_error($sformatf("R1's resend crossed (1,1)-(2,1) %0d cycles after it left, too late to reach tile 6 alive",
                         link_heads[through1].cycle - link_heads[resend1].cycle));
  end

  // One late drop, R1 never ran, each read answered once
  if (r0.resp != RespOkay) test_error($sformatf("R0 ended %s", resp_name(r0.resp)));
  if (slave_ar_taken[dst][src] - reads_before != 3) begin
    test_error($sformatf("tile 6 ran %0d reads of tile 0, R0 twice and R2 once expected",
                         slave_ar_taken[dst][src] - reads_before));
  end
  if (late_after - late_before != 1) begin
    test_error($sformatf("%0d late drops at the target, one expected (R1's held resend)", late_after - late_before));
  end
  if (stale_after != stale_before) test_error("the target logged a copy as stale");
  if (dup_after != dup_before) test_error("the target dropped a second copy");
  // The late drop must leave no record. R2's unreachable NACK is the one error event expected
  // after the hold ends, so a second event shows up as OVERFLOW.
  if (record[1] || (record[0] && record[9:8] == 2'd2 && record[15:12] == 4'(dst))) begin
    test_error($sformatf("first error record %h after the hold, at most one initiator event expected", record));
  end
  drain(3000);
  $display("repeat_then_give_up: %0d config flits crossed (1,1)-(2,1) during the hold", hold_configs);
  hold_check_settled(500);
endtask

task automatic test_protocol();
  string name = "";
  void'($value$plusargs("case=%s", name));
  case (name)
    "filter_reexec_no_entry": protocol_filter_reexec();
    "repeat_overtakes_original": protocol_repeat_overtakes();
    "completion_after_lap": protocol_completion_after_lap(31);
    "completion_after_seq_lap": protocol_completion_after_lap((1 << SeqW) - 1);
    "confirm_cap_sync": protocol_confirm_cap_sync();
    "confirm_cap_sync_shipped": protocol_confirm_cap_shipped();
    "late_sync": protocol_late_sync();
    "repeat_then_give_up": protocol_repeat_then_give_up(1'b0);
    "repeat_then_router_give_up": protocol_repeat_then_give_up(1'b1);
    default: test_error($sformatf("no top-level form of protocol case '%s'", name));
  endcase
endtask
