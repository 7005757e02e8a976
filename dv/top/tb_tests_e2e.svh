// END-TO-END PROTOCOL AT THE PORTS
// Slow slaves, held credits and faults that age or cut copies, judged by the scoreboard and by
// the counters and link heads that the protocol note names.

// TWO FAULTS APART
// A link dies under a packet, and a second link dies under a packet one timeout later, after
// the routers have announced the first one and while the resends of the copies it cut are in
// flight. The default sites are (1,0)-(2,0), on Extended-XY from row 0 to columns 2 and 3, and
// (2,0)-(2,1), on the Extended-YX detours around the first one. Tiles 0, 1, 4 and 5 send to
// columns 2 and 3 only, so that both faults cut many transactions. Every transaction is
// judged over the maps it lived under, and afterwards every live pair writes and reads back
// one piece against the model of the final map.
task automatic e2e_fault_apart();
  traffic_t c = traffic_default();
  traffic_t west = traffic_default();
  bit [NumTiles-1:0] west_tiles = 16'h0033;
  int site_a = NumRouters + 1;
  int site_b = NumRouters + NumHLinks + 2;
  int gap = int'(Cfg.limits.ni_timeout) + 40;
  ref_fault_map_t map;
  bit busy;
  int open_a;
  int open_b;
  int live;
  int delivered;
  int expected;
  void'($value$plusargs("site_a=%d", site_a));
  void'($value$plusargs("site_b=%d", site_b));
  void'($value$plusargs("gap=%d", gap));
  c.count = 1 << 30;
  c.max_open = 8;
  c.critical_pct = 25;
  c.no_self = 1'b1;
  west = c;
  west.targets = 16'hcccc;
  watchdog_limit = fabric_cycle + 60_000;
  sb.settle_cycles = 300;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, ~west_tiles);
    random_all(west, west_tiles);
  join_none
  wait_fabric(300 + $urandom_range(200));

  wait_site_busy(site_a, -1, 400, busy);
  if (!busy) test_error($sformatf("no packet crossed %s within 400 cycles", site_name(site_a)));
  open_a = open_issued();
  map = map_of(site_a, -1);
  sweep_inject(map);
  $display("fault_apart: %s dies at cycle %0d with %0d transactions open", site_name(site_a),
           fabric_cycle, open_a);

  wait_fabric(gap);
  wait_site_busy(site_b, -1, 400, busy);
  if (!busy) test_error($sformatf("no packet crossed %s within 400 cycles", site_name(site_b)));
  open_b = open_issued();
  map = add_fault(map, site_b);
  sweep_inject(map);
  $display("fault_apart: %s dies at cycle %0d with %0d transactions open", site_name(site_b),
           fabric_cycle, open_b);

  wait_fabric(1500);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  sweep_live_pairs(map, live, delivered, expected);
  $display("fault_apart: %0d live pairs, %0d delivered, the model %0d; %0d responses judged over several maps",
           live, delivered, expected, sb.seq_judged);
  if (delivered < expected) test_error($sformatf("%0d live pairs delivered, the model %0d", delivered, expected));
  drain(5000);
  release_faults();
endtask

// A RESEND CUT BY A LATER FAULT
// Directed form of the case above on an idle fabric. Tile 0 writes 64 bytes to tile 3 on
// Extended-XY along row 0. Link (1,0)-(2,0) dies under the head of that write, so its copy is
// cut. The routers announce the fault, the slot fails (a NACK for the cut copy, or a timeout)
// and resends on Extended-YX, whose detour around the dead link crosses (2,0)-(2,1), and that
// link dies under the head of the resend. The detour shows that the first fault was announced.
// The piece has then failed twice and must end in SLVERR without executing. The routing model
// delivers the pair under each of the two maps alone, so only the judgement over both maps
// allows that SLVERR, and the scoreboard must count it as such. A write and a read of the
// same pair afterwards must end OKAY.
function automatic int site_heads(int site, int src, int dst, opcode_e opcode, int attempt,
                                  longint after);
  int link;
  if (site < NumRouters + NumHLinks) begin
    link = site - NumRouters;
    return count_on(DirEast, link / (tmw_pkg::MeshX - 1), link % (tmw_pkg::MeshX - 1), src, dst,
                    opcode, -1, attempt, after, fabric_cycle)
        + count_on(DirWest, link / (tmw_pkg::MeshX - 1), link % (tmw_pkg::MeshX - 1), src, dst,
                   opcode, -1, attempt, after, fabric_cycle);
  end
  link = site - NumRouters - NumHLinks;
  return count_on(DirNorth, link / tmw_pkg::MeshX, link % tmw_pkg::MeshX, src, dst, opcode, -1,
                  attempt, after, fabric_cycle)
      + count_on(DirSouth, link / tmw_pkg::MeshX, link % tmw_pkg::MeshX, src, dst, opcode, -1,
                 attempt, after, fabric_cycle);
endfunction

function automatic void watch_site(int site);
  int link;
  if (site < NumRouters + NumHLinks) begin
    link = site - NumRouters;
    watch_bundle(DirEast, link / (tmw_pkg::MeshX - 1), link % (tmw_pkg::MeshX - 1), 1'b1);
    watch_bundle(DirWest, link / (tmw_pkg::MeshX - 1), link % (tmw_pkg::MeshX - 1), 1'b1);
  end else begin
    link = site - NumRouters - NumHLinks;
    watch_bundle(DirNorth, link / tmw_pkg::MeshX, link % tmw_pkg::MeshX, 1'b1);
    watch_bundle(DirSouth, link / tmw_pkg::MeshX, link % tmw_pkg::MeshX, 1'b1);
  end
endfunction

task automatic wait_head_on_site(int site, int src, int dst, opcode_e opcode, int attempt,
                                 longint after, int max_cycles, output bit seen);
  longint deadline = fabric_cycle + longint'(max_cycles);
  seen = 1'b0;
  while (!seen && fabric_cycle < deadline) begin
    @(negedge clk);
    seen = site_heads(site, src, dst, opcode, attempt, after) > 0;
  end
endtask

task automatic e2e_resend_cut();
  int src = 0;
  int dst = 3;
  int unsigned bus = ini_bytes(src);
  int site_a = NumRouters + 1;                  // (1,0)-(2,0)
  int site_b = NumRouters + NumHLinks + 2;      // (2,0)-(2,1)
  ref_fault_map_t map = '0;
  ref_fabric model_a = new();
  ref_fabric model_ab = new();
  axi_txn write;
  axi_txn after_write;
  axi_txn after_read;
  longint cut_a;
  longint cut_b;
  int unsigned judged;
  bit seen;
  watchdog_limit = fabric_cycle + 20_000;
  model_a.set_map(map_of(site_a, -1));
  model_ab.set_map(map_of(site_a, site_b));
  if (model_a.piece_outcome(src, dst, 1'b1, 1'b0) != 2'b01
      || model_ab.piece_outcome(src, dst, 1'b1, 1'b0) != 2'b01) begin
    test_error("routing model: a map alone does not deliver the pair, so the case needs no sequence");
  end
  watch_site(site_a);
  watch_site(site_b);

  write = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h3000), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 1);
  issue(write);
  wait_head_on_site(site_a, src, dst, OpWrite, 0, write.start_cycle, 400, seen);
  if (!seen) test_error($sformatf("the write never crossed %s", site_name(site_a)));
  map = map_of(site_a, -1);
  sweep_inject(map);
  cut_a = fabric_cycle;

  wait_head_on_site(site_b, src, dst, OpWrite, 1, cut_a, 3000, seen);
  if (!seen) test_error($sformatf("the resend never crossed %s", site_name(site_b)));
  judged = sb.seq_judged;
  map = add_fault(map, site_b);
  sweep_inject(map);
  cut_b = fabric_cycle;
  wait_txn(write);
  wait_fabric(2);
  $display("resend_cut: %s died at cycle %0d under the write, %s at %0d under its resend; the write ended %s at %0d after %0d executions",
           site_name(site_a), cut_a, site_name(site_b), cut_b, resp_name(write.resp),
           write.done_cycle, slave_aw_taken[dst][src]);
  if (write.resp != RespSlvErr) test_error($sformatf("the write ended %s after two cut attempts",
                                                     resp_name(write.resp)));
  else if (sb.seq_judged != judged + 1) test_error("the scoreboard did not judge the SLVERR over both maps");
  if (slave_aw_taken[dst][src] != 0) test_error("a cut copy of the write executed");
  if (cut_b - cut_a < 4 * 2 * (tmw_pkg::MeshX - 1 + tmw_pkg::MeshY - 1)) begin
    test_error("the second fault came before the routers can have announced the first");
  end

  wait_fabric(200);
  after_write = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h3040), PieceBytes / bus - 1,
                         log2_bytes(bus), BurstIncr, 1);
  issue(after_write);
  wait_txn(after_write);
  after_read = make_txn(src, 1'b0, after_write.addr, after_write.len, after_write.size, BurstIncr, 1);
  issue(after_read);
  wait_txn(after_read);
  if (after_write.resp != RespOkay || after_read.resp != RespOkay) test_error("the pair was not delivered after the faults");
  drain(3000);
  release_faults();
endtask

// RESPONSES HELD AT A SLOW SLAVE
// Tile 0 sends one piece to a target whose slave holds it, so the slot times out and resends
// on the other algorithm. Two orders are driven, each with its own piece.
//
// - Answered late: the resend is held in router (0,1) by a credit hold on (0,1)-(1,1). The
//   slave is let go, and its response arrives at tile 0 past the lifetime and is dropped. Then
//   the hold ends and the resend finds the execution done: a write is answered OKAY from the
//   response cache without a second execution, a read of an idempotent target is executed
//   again and returns its data OKAY, and a read of a non-idempotent target ends in SLVERR.
// - Parked: the resend reaches the target while the execution is pending. The slave is let go
//   only after the resend has crossed the last link into the target, and the slave's response,
//   which echoes the resend's tick, must end the piece OKAY after a single execution.
//
// The write and the idempotent read go to tile 6, the non-idempotent read to tile 5. The
// fillers that use up the held credits go from tile 4 to tile 7.
function automatic int unsigned slave_taken(int dst, int src, bit write);
  return write ? slave_aw_taken[dst][src] : slave_ar_taken[dst][src];
endfunction

task automatic e2e_use_up_credits();
  hold_start();
  while (hold_available() > 0) begin
    int unsigned bus = ini_bytes(4);
    bit is_write = hold_available() >= 5;
    axi_txn t = make_txn(4, is_write, private_base(4, 7) + addr_t'(64 * hold_available()),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end
endtask

task automatic e2e_slow_slave(bit write, int dst);
  int src = 0;
  int unsigned bus = ini_bytes(src);
  bit refused = !write && non_idempotent(dst);
  int xy_last_x = (dst == 6) ? 2 : 1;
  int yx_last_x = (dst == 6) ? 1 : 0;
  opcode_e opcode = write ? OpWrite : OpRead;
  axi_txn parked;
  axi_txn late;
  sb_entry late_entry;
  int unsigned taken;
  int resend;
  longint released;
  int want_runs;
  watchdog_limit = fabric_cycle + 20_000;
  hold_prepare(DirEast, 1, 0, VcReq0);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirEast, 1, yx_last_x, 1'b1);
  watch_bundle(DirNorth, 0, xy_last_x, 1'b1);
  wait_fabric(20);

  // Answered late: the resend is held until the slave's response has expired at tile 0. The
  // piece leaves on Extended-XY, because no health bit is set yet, and its resend on
  // Extended-YX.
  slave_hold[dst] = 1'b1;
  taken = slave_taken(dst, src, write);
  late = make_txn(src, write, private_base(src, dst) + addr_t'('h1400), PieceBytes / bus - 1,
                  log2_bytes(bus), BurstIncr, 3);
  late_entry = sb.start(late);
  if (refused) late_entry.allowed = AllowSlvErr;
  ini_queue[src].push_back(late);
  while (slave_taken(dst, src, write) == taken && fabric_cycle < watchdog_limit) @(posedge clk);
  e2e_use_up_credits();
  while (find_head(src, dst, opcode, -1, 1, late.start_cycle) < 0 && !late.done
         && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  resend = find_head(src, dst, opcode, -1, 1, late.start_cycle);
  wait_fabric(20);
  released = fabric_cycle;
  slave_hold[dst] = 1'b0;
  wait_fabric(300);
  if (late.done) test_error($sformatf("%s ended %s before its resend reached the target",
                                      late.describe(), resp_name(late.resp)));
  if (count_on(DirEast, 1, yx_last_x, src, dst, opcode, -1, 1, late.start_cycle, fabric_cycle) != 0) begin
    test_error("the held resend reached the target before the hold ended");
  end
  hold_end(500);
  wait_txn(late);
  want_runs = (!write && !refused) ? 2 : 1;
  $display("slow_slave: late %s resent at cycle %0d, slave let go at %0d, ended %s at %0d after %0d executions",
           write ? "write" : "read", resend >= 0 ? link_heads[resend].cycle : -1, released,
           resp_name(late.resp), late.done_cycle, slave_taken(dst, src, write) - taken);
  if (resend < 0) test_error("the late piece was never resent on Extended-YX");
  if (late.resp != (refused ? RespSlvErr : RespOkay)) begin
    test_error($sformatf("the late piece ended %s, %s expected", resp_name(late.resp),
                         refused ? "SLVERR" : "OKAY"));
  end
  if (slave_taken(dst, src, write) - taken != want_runs) begin
    test_error($sformatf("the late piece executed %0d times, %0d expected",
                         slave_taken(dst, src, write) - taken, want_runs));
  end
  wait_fabric(200);

  // Parked: the slave answers after the resend has arrived. The timeout above set the health
  // bit of Extended-XY, so this piece may leave on either algorithm, and its resend is
  // looked for on the last link of both.
  slave_hold[dst] = 1'b1;
  taken = slave_taken(dst, src, write);
  parked = make_txn(src, write, private_base(src, dst) + addr_t'('h1000), PieceBytes / bus - 1,
                    log2_bytes(bus), BurstIncr, 2);
  issue(parked);
  while (count_on(DirEast, 1, yx_last_x, src, dst, opcode, -1, 1, parked.start_cycle, fabric_cycle)
         + count_on(DirNorth, 0, xy_last_x, src, dst, opcode, -1, 1, parked.start_cycle, fabric_cycle) == 0
         && !parked.done && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  resend = count_on(DirEast, 1, yx_last_x, src, dst, opcode, -1, 1, parked.start_cycle, fabric_cycle)
      + count_on(DirNorth, 0, xy_last_x, src, dst, opcode, -1, 1, parked.start_cycle, fabric_cycle);
  wait_fabric(40);
  if (parked.done) test_error($sformatf("parked %s ended %s while its slave held it", parked.describe(),
                                        resp_name(parked.resp)));
  released = fabric_cycle;
  slave_hold[dst] = 1'b0;
  wait_txn(parked);
  $display("slow_slave: parked %s resent before cycle %0d, slave let go at %0d, ended %s at %0d after %0d executions",
           write ? "write" : "read", released - 40, released, resp_name(parked.resp),
           parked.done_cycle, slave_taken(dst, src, write) - taken);
  if (resend == 0) test_error("the parked piece's resend never reached its target");
  if (parked.resp != RespOkay) test_error($sformatf("the parked piece ended %s", resp_name(parked.resp)));
  if (slave_taken(dst, src, write) - taken != 1) test_error("the parked piece did not execute exactly once");
  drain(3000);
  hold_check_settled(500);
endtask

// RESPONSE VC HELD AND REFUNDED
// The credits of the class 0 response VC on (1,1) east to (2,1) are withheld and used up by
// responses from tile 5 to tile 6. A read and a write of tile 6 to tile 5 then execute, and
// their responses, which return east on Extended-YX, wait in router (1,1) for 300 cycles,
// within the lifetime. The withheld credits are then given back through idle credit words.
// Both pieces must end OKAY from their first attempt, no request may be resent, and the sender
// must own every credit of the VC again. Responses that move east never take class 1 early, so
// they stay on the held VC.
task automatic e2e_response_hold();
  int src = 6;
  int dst = 5;
  int unsigned bus = ini_bytes(src);
  axi_txn read;
  axi_txn write;
  longint released;
  int resends;
  int responses;
  watchdog_limit = fabric_cycle + 20_000;
  hold_prepare(DirEast, 1, 1, VcRsp0);
  watch_bundle(DirEast, 1, 1, 1'b1);
  watch_bundle(DirWest, 1, 1, 1'b1);
  wait_fabric(20);
  hold_start();
  while (hold_available() > 0) begin
    bit is_read = hold_available() >= 5;
    axi_txn t = make_txn(src, !is_read, private_base(src, dst) + addr_t'(64 * hold_available()),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end
  $display("response_hold: router (1,1) holds no credit of VC %0d east at cycle %0d", VcRsp0,
           fabric_cycle);

  write = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h800), PieceBytes / bus - 1,
                   log2_bytes(bus), BurstIncr, 2);
  read = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h1000), PieceBytes / bus - 1,
                  log2_bytes(bus), BurstIncr, 3);
  issue(write);
  issue(read);
  wait_fabric(300);
  if (write.done || read.done) test_error("a piece ended while its response was held");
  released = fabric_cycle;
  hold_end(500);
  wait_txn(write);
  wait_txn(read);
  resends = count_on(DirWest, 1, 1, src, dst, OpWrite, -1, 1, write.start_cycle, fabric_cycle)
      + count_on(DirWest, 1, 1, src, dst, OpRead, -1, 1, write.start_cycle, fabric_cycle);
  responses = count_on(DirEast, 1, 1, dst, src, OpWriteRsp, -1, -1, released, fabric_cycle)
      + count_on(DirEast, 1, 1, dst, src, OpReadRsp, -1, -1, released, fabric_cycle);
  $display("response_hold: refund from cycle %0d, write ended %s at %0d, read %s at %0d, %0d responses crossed after the refund, %0d resends",
           released, resp_name(write.resp), write.done_cycle, resp_name(read.resp),
           read.done_cycle, responses, resends);
  if (write.resp != RespOkay || read.resp != RespOkay) test_error("a held piece did not end OKAY");
  if (responses != 2) test_error($sformatf("%0d held responses crossed after the refund, 2 expected", responses));
  if (resends != 0) test_error($sformatf("%0d requests were resent", resends));
  drain(3000);
  hold_check_settled(500);
endtask

// ANSWER ALLOWANCE
// A copy whose sequence number is not yet recorded and whose age is beyond the lifetime less
// the answer allowance is dropped unexecuted and counted as a late drop, and its resend then
// executes as a first copy. Tile 0 sends one piece at a time on Extended-XY, and its only copy
// is held in router (1,0) by a credit hold on (1,0)-(2,0) until it reaches the target at a
// chosen age: just inside the allowance, just past it, and for reads also shortly before the
// lifetime, where a copy that still executed would be answered after the slot's timeout.
// Every piece must end OKAY and execute exactly once. A copy inside the allowance executes
// with no resend and no late drop. A copy past it must be counted as one late drop, and the
// slave must see nothing before the resend leaves. The age of a copy is taken from the
// cycles at which its head crossed the first link and the last link into the target, which
// misses a few cycles of each NI, so the ages aimed at keep 40 cycles or more from each limit.
// The timeout of a copy past the limit sets the health bit of Extended-XY toward the target,
// so a restore clears it before the next piece.
localparam int AllowanceMargin = 40;

task automatic e2e_allowance_step(int dst, bit write, int age, ref int unsigned case_id);
  int src = 0;
  int unsigned bus = ini_bytes(src);
  int lifetime = int'(Cfg.limits.ni_timeout);
  int limit = lifetime - int'(Cfg.limits.answer_allowance);
  bit past = age > limit;
  opcode_e opcode = write ? OpWrite : OpRead;
  int last_y = (dst == 6) ? 0 : 1;
  axi_txn t;
  int first;
  int last;
  int resend;
  int arrival;
  int unsigned taken;
  int unsigned taken_at_resend;
  logic [31:0] late_before, late_after, stale_before, stale_after;
  string what = $sformatf("%s of tile %0d at age %0d (limit %0d)", write ? "write" : "read", dst,
                          age, limit);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_before);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);

  // Use up the credits with traffic from tile 1 to tile 2
  hold_start();
  while (hold_available() > 0) begin
    int unsigned filler_bus = ini_bytes(1);
    bit is_write = hold_available() >= 5;
    axi_txn f = make_txn(1, is_write, private_base(1, 2) + addr_t'(64 * hold_available()),
                         PieceBytes / filler_bus - 1, log2_bytes(filler_bus), BurstIncr, 1);
    issue(f);
    wait_txn(f);
    wait_fabric(20);
  end

  taken = slave_taken(dst, src, write);
  t = make_txn(src, write, private_base(src, dst) + addr_t'('h2000 + 64 * case_id),
               PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 1);
  case_id++;
  issue(t);
  while (find_head(src, dst, opcode, -1, 0, t.start_cycle) < 0 && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  first = find_head(src, dst, opcode, -1, 0, t.start_cycle);
  if (first < 0 || link_heads[first].dir != DirEast) begin
    test_error($sformatf("%s: its copy did not leave tile 0 on Extended-XY", what));
    hold_end(500);
    return;
  end

  // Three hops of about four cycles each remain after the hold, four to tile 10
  while (fabric_cycle < link_heads[first].cycle + longint'(age) - (dst == 6 ? 12 : 16)) @(posedge clk);
  if (t.done) test_error($sformatf("%s ended while its copy was held", what));
  hold_end(500);
  while (count_on(DirNorth, last_y, 2, src, dst, opcode, -1, 0, t.start_cycle, fabric_cycle) == 0
         && fabric_cycle < watchdog_limit) begin
    @(posedge clk);
  end
  arrival = -1;
  foreach (link_heads[i]) begin
    head_t h = link_heads[i].head;
    if (link_heads[i].dir != DirNorth || link_heads[i].y != last_y || link_heads[i].x != 2) continue;
    if (link_heads[i].cycle < t.start_cycle || h.src != src || h.dst != dst || h.opcode != opcode) continue;
    arrival = int'(link_heads[i].cycle - link_heads[first].cycle);
    break;
  end
  taken_at_resend = ~0;
  while (!t.done) begin
    @(posedge clk);
    if (taken_at_resend == ~0 && find_head(src, dst, opcode, -1, 1, t.start_cycle) >= 0) begin
      taken_at_resend = slave_taken(dst, src, write) - taken;
    end
  end
  resend = find_head(src, dst, opcode, -1, 1, t.start_cycle);
  wait_fabric(40);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_after);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  $display("allowance: %s reached the last link %0d cycles after the first, %s at %0d, %0d executions, resend %s, late drops %0d, stale drops %0d",
           what, arrival, resp_name(t.resp), t.done_cycle, slave_taken(dst, src, write) - taken,
           resend >= 0 ? $sformatf("at %0d", link_heads[resend].cycle) : "none",
           late_after - late_before, stale_after - stale_before);

  // The stimulus must have hit its band
  if (arrival < 0) test_error($sformatf("%s: the copy never crossed the last link", what));
  else if (past ? arrival < limit + AllowanceMargin / 2 || arrival > lifetime - AllowanceMargin / 2
                : arrival > limit - AllowanceMargin) begin
    test_error($sformatf("%s: the copy crossed the last link at age %0d, outside its band", what,
                         arrival));
  end

  if (t.resp != RespOkay) test_error($sformatf("%s ended %s", what, resp_name(t.resp)));
  if (slave_taken(dst, src, write) - taken != 1) begin
    test_error($sformatf("%s executed %0d times", what, slave_taken(dst, src, write) - taken));
  end
  if (stale_after != stale_before) test_error($sformatf("%s: a copy was dropped as stale", what));
  if (past) begin
    if (late_after - late_before != 1) test_error($sformatf("%s: %0d late drops, one expected", what,
                                                            late_after - late_before));
    if (resend < 0) test_error($sformatf("%s: no resend", what));
    else if (taken_at_resend != 0) test_error($sformatf("%s: the held copy executed before the resend left", what));

    // The timeout set the health bit of Extended-XY, which a restore clears
    apb_write(RegRestore, 32'h1);
    wait_fabric(100);
  end else begin
    if (late_after != late_before) test_error($sformatf("%s: %0d late drops, none expected", what,
                                                        late_after - late_before));
    if (resend >= 0) test_error($sformatf("%s: resent although the copy was inside the allowance", what));
  end
  wait_fabric(100);
endtask

task automatic e2e_allowance(int dst);
  int lifetime = int'(Cfg.limits.ni_timeout);
  int limit = lifetime - int'(Cfg.limits.answer_allowance);
  int unsigned case_id = 0;
  watchdog_limit = fabric_cycle + 40_000;
  hold_prepare(DirEast, 0, 1, VcReq0);
  watch_bundle(DirEast, 0, 0, 1'b1);
  watch_bundle(DirNorth, 0, 0, 1'b1);
  watch_bundle(DirNorth, dst == 6 ? 0 : 1, 2, 1'b1);
  wait_fabric(20);
  for (int write = 1; write >= 0; write--) begin
    e2e_allowance_step(dst, write[0], limit - 2 * AllowanceMargin, case_id);
    e2e_allowance_step(dst, write[0], limit + 2 * AllowanceMargin, case_id);
  end
  e2e_allowance_step(dst, 1'b0, lifetime - AllowanceMargin - 10, case_id);
  drain(3000);
  hold_check_settled(500);
endtask

task automatic test_e2e();
  string name = "";
  void'($value$plusargs("case=%s", name));
  case (name)
    "fault_apart": e2e_fault_apart();
    "resend_cut": e2e_resend_cut();
    "slow_write": e2e_slow_slave(1'b1, 6);
    "slow_read": e2e_slow_slave(1'b0, 6);
    "slow_read_non_idempotent": e2e_slow_slave(1'b0, 5);
    "response_hold": e2e_response_hold();
    "allowance_idempotent": e2e_allowance(6);
    "allowance_non_idempotent": e2e_allowance(10);
    default: test_error($sformatf("unknown end-to-end case '%s'", name));
  endcase
endtask
