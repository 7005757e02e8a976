// SECOND RESPONSE COPY WHOSE PATH IS LOST
// Tile 3 reads tile 6 as a critical transaction, so tile 6 answers on both algorithms, the
// Extended-XY copy first (east from (2,1)) and then the Extended-YX copy (south from (2,1)).
// Credits of the class 0 response VC on (2,1) east to (3,1) are withheld, and a write
// response from tile 6 to tile 7 waits in the local input of router (2,1) ahead of the read's
// XY copy, so that copy takes the last credit of the local input and the YX copy cannot
// start. The held hop is eastbound because a westbound response may take the class 1 VC on
// an early hop, which would leave the held class 0 VC unfilled. Link (2,0)-(2,1) is then
// killed by software. The routing model must show that router (2,1) itself now rules the YX
// path to tile 3 out while the XY path stays. The target NI must drop the waiting copy as
// unreachable (one target unreachable event, none at an initiator). After a restore of that
// link the held link is killed, and the read must end with one OKAY and correct data from
// its resend.
localparam int EventUnreachable = 8;

// The slave has seen the request of a transaction still open
function automatic bit seen_at_slave(axi_txn t);
  foreach (sb.outstanding[i]) begin
    if (sb.outstanding[i].t == t) return sb.outstanding[i].first_exec_valid >= 0;
  end
  return 1'b0;
endfunction

task automatic test_resp_skip();
  int src = 3;
  int dst = 6;
  int filler = 7;
  int unsigned bus = ini_bytes(src);
  ref_fault_map_t map = map_of(NumRouters + NumHLinks + 2, -1);  // link (2,0)-(2,1)
  ref_path_t yx_path;
  axi_txn setup;
  axi_txn blocker;
  axi_txn read;
  logic [31:0] tgt_before, tgt_after, ini_before, ini_after;
  watchdog_limit = fabric_cycle + 30_000;

  // Expected verdicts from the routing model
  yx_path = walk(compute_dr(map), dst, src, RefYx);
  if (yx_path.outcome != OutUnreachable || yx_path.hops != 0) begin
    test_error($sformatf("routing model: YX from %0d to %0d is not refused at its source under %s",
                         dst, src, map_name(map)));
  end
  if (!reachable(map, dst, src, RefXy)) begin
    test_error($sformatf("routing model: XY from %0d to %0d lost under %s", dst, src,
                         map_name(map)));
  end

  setup = make_txn(src, 1'b1, private_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus),
                   BurstIncr, 0);
  issue(setup);
  wait_txn(setup);

  // Use up the credits of the held VC with responses from tile 6 to tile 7
  hold_prepare(DirEast, 1, 2, VcRsp0);
  wait_fabric(20);
  hold_start();
  while (hold_available() > 0) begin
    int unsigned filler_bus = ini_bytes(filler);
    bit write = hold_available() < 5;
    axi_txn t = make_txn(filler, write,
                         private_base(filler, dst) + addr_t'(64 * hold_available()),
                         PieceBytes / filler_bus - 1, log2_bytes(filler_bus), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end
  $display("resp_skip: router (2,1) holds no credit of VC %0d east at cycle %0d", VcRsp0,
           fabric_cycle);

  blocker = make_txn(filler, 1'b1, private_base(filler, dst) + addr_t'('h800),
                     PieceBytes / ini_bytes(filler) - 1, log2_bytes(ini_bytes(filler)),
                     BurstIncr, 2);
  issue(blocker);
  while (!seen_at_slave(blocker)) @(posedge clk);
  wait_fabric(40);

  apb_read(RegCntTgt + 4 * EventUnreachable, tgt_before);
  apb_read(RegCntIni + 4 * EventUnreachable, ini_before);
  read = make_txn(src, 1'b0, private_base(src, dst), PieceBytes / bus - 1, log2_bytes(bus),
                  BurstIncr, 1);
  read.user = 1'b1;
  issue(read);
  while (!seen_at_slave(read)) @(posedge clk);
  wait_fabric(60);
  if (read.done) test_error("the critical read ended while its response was held");

  apb_write(RegLinkKillV, 32'(1) << 2);
  sb.fault_change(map);
  wait_fabric(100);
  if (read.done) test_error("the critical read ended before the hold was released");
  apb_read(RegCntTgt + 4 * EventUnreachable, tgt_after);
  apb_read(RegCntIni + 4 * EventUnreachable, ini_after);
  $display("resp_skip: target unreachable %0d to %0d, initiator unreachable %0d to %0d",
           tgt_before, tgt_after, ini_before, ini_after);
  if (tgt_after - tgt_before != 1) begin
    test_error($sformatf("%0d response copies dropped as unreachable at targets, expected 1",
                         tgt_after - tgt_before));
  end
  if (ini_after != ini_before) begin
    test_error($sformatf("%0d unreachable events at initiators, expected none",
                         ini_after - ini_before));
  end

  // Bring (2,0)-(2,1) back, then free the held copies by killing the held link instead of
  // refunding its credits. The XY copy is drained with the link, and the read must end OKAY
  // after its timeout from a resend answered on Extended-YX.
  apb_write(RegLinkKillV, 32'h0);
  begin
    logic [31:0] status;
    logic [31:0] other;
    int attempts = 0;
    do begin
      sb.fault_change('0);
      apb_write(RegRestore, 32'h1);
      attempts++;
      wait_fabric(60);
      apb_read(router_reg(2, 0), status);
      apb_read(router_reg(6, 0), other);
    end while ((status[3:0] | other[3:0]) != '0 && attempts < 2);
    if ((status[3:0] | other[3:0]) != '0) test_error("(2,0)-(2,1) still dead after the restores");
  end
  if (read.done) test_error("the critical read ended while its XY copy was still held");
  apb_write(RegLinkKillH, 32'(1) << 5);
  sb.fault_change(map_of(NumRouters + 5, -1));  // link (2,1)-(3,1)
  wait_fabric(20);
  hold_mode = HoldOff;
  hold_tracking = 1'b0;

  wait_txn(read);
  wait_txn(blocker);
  if (read.resp != RespOkay) test_error($sformatf("%s ended %s", read.describe(),
                                                  resp_name(read.resp)));
  drain(5000);
endtask

// A WRITE COPY LEFT BEHIND BY ITS SLOT
// Credits of request VC 0 on (2,0) east to (3,0) are withheld, so the only copy of a write
// from tile 0 to tile 7 (Extended-XY, east along row 0) waits in router (2,0). Router 0 is
// then killed by software, which ends the write with SLVERR at once, and restored. With link
// (0,0)-(1,0) killed, later requests from tile 0 to tile 7 go on Extended-YX around the held
// copy, and their base moves the target past the held sequence number. One read is enough to
// leave the held copy inside the window, on an entry that never executed (window), and 40
// reads leave it behind the window (behind). The lifetime of tiles 0 and 7 is raised to 2000
// cycles, so the copy is released well within it. It must then be dropped without executing,
// as a stale write copy in the window, logged as the first error, and as a late drop behind
// it, which is counted and never logged.
localparam logic [31:0] Lifetime = 32'd2000;

task automatic revive_all(string when);
  logic [31:0] status;
  int attempts = 0;
  bit alive;
  sb.restore_allow = 1'b1;
  do begin
    sb.fault_change('0);
    apb_write(RegRestore, 32'h1);
    attempts++;
    wait_fabric(60);
    alive = 1'b1;
    for (int r = 0; r < NumTiles; r++) begin
      apb_read(router_reg(r, 0), status);
      if (status[4:0] != '0) alive = 1'b0;
    end
  end while (!alive && attempts < 2);
  sb.restore_allow = 1'b0;
  if (!alive) test_error($sformatf("dead ports remain %s after %0d restores", when, attempts));
endtask

// Cycle at which a head from src to dst crossed (1,0) east to (2,0) since the given cycle, or -1
function automatic longint copy_crossed(int src, int dst, longint since);
  foreach (link_heads[i]) begin
    if (link_heads[i].cycle >= since && link_heads[i].head.src == src
        && link_heads[i].head.dst == dst) return link_heads[i].cycle;
  end
  return -1;
endfunction

task automatic test_copy_left_behind(bit behind);
  int src = 0;
  int dst = 7;
  int unsigned bus = ini_bytes(src);
  int reads = behind ? 40 : 1;
  ref_fault_map_t side = map_of(NumRouters + 0, -1);  // link (0,0)-(1,0)
  axi_txn held;
  axi_txn check;
  axi_txn later[$];
  logic [31:0] stale_before, stale_after, late_before, late_after, record;
  longint sent;
  watchdog_limit = fabric_cycle + 30_000;

  // A lifetime of 2000 cycles at the source and the target leaves the held copy alive at its
  // release, also after the 40 reads
  set_lifetime(Lifetime);

  if (reachable(side, src, dst, RefXy) || !reachable(side, src, dst, RefYx)) begin
    test_error($sformatf("routing model: %s does not leave tile %0d only Extended-YX to %0d",
                         map_name(side), src, dst));
  end

  // Use up the credits of the held VC with requests from tile 2 to tile 3
  hold_prepare(DirEast, 0, 2, VcReq0);
  watch_bundle(DirEast, 0, 1, 1'b1);
  wait_fabric(20);
  hold_start();
  while (hold_available() > 0) begin
    int unsigned bus2 = ini_bytes(2);
    bit write = hold_available() >= 5;
    axi_txn t = make_txn(2, write, private_base(2, 3) + addr_t'(64 * hold_available()),
                         PieceBytes / bus2 - 1, log2_bytes(bus2), BurstIncr, 1);
    issue(t);
    wait_txn(t);
    wait_fabric(20);
  end

  held = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h400), PieceBytes / bus - 1,
                  log2_bytes(bus), BurstIncr, 1);
  sent = fabric_cycle;
  issue(held);
  while (copy_crossed(src, dst, sent) < 0) @(posedge clk);
  sent = copy_crossed(src, dst, sent);
  wait_fabric(20);

  apb_write(RegRouterKill, 32'h1);
  sb.fault_change(map_of(src, -1));
  wait_txn(held);
  if (held.resp != RespSlvErr) begin
    test_error($sformatf("%s ended %s when its router died, expected SLVERR", held.describe(),
                         resp_name(held.resp)));
  end
  apb_write(RegRouterKill, 32'h0);
  revive_all("after the router kill");
  apb_write(RegLinkKillH, 32'h1);
  sb.fault_change(side);
  wait_fabric(40);

  for (int i = 0; i < reads; i++) begin
    axi_txn t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h1000 + 64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 2);
    issue(t);
    later.push_back(t);
    if (later.size() % 8 == 0) wait_txn(t);
  end
  foreach (later[i]) begin
    wait_txn(later[i]);
    if (later[i].resp != RespOkay) test_error($sformatf("%s ended %s", later[i].describe(),
                                                        resp_name(later[i].resp)));
  end

  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_before);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_before);
  clear_first_error();
  if (fabric_cycle - sent > longint'(Lifetime) - 200) begin
    test_error($sformatf("the held copy is released %0d cycles after it crossed (1,0)-(2,0), %s",
                         fabric_cycle - sent, "too near its lifetime"));
  end
  hold_end(500);
  wait_fabric(200);
  apb_read(RegCntTgt + 4 * EventStaleDrop, stale_after);
  apb_read(RegCntTgt + 4 * EventLateDrop, late_after);
  apb_read(RegErrFirst, record);
  $display("copy_left_behind: released %0d cycles after crossing (1,0)-(2,0)", fabric_cycle - sent);
  $display("copy_left_behind: stale_drop %0d to %0d, late_drop %0d to %0d, first error %h",
           stale_before, stale_after, late_before, late_after, record);
  if (stale_after - stale_before != (behind ? 0 : 1)
      || late_after - late_before != (behind ? 1 : 0)) begin
    test_error($sformatf("stale_drop up by %0d and late_drop by %0d, expected %0d and %0d",
                         stale_after - stale_before, late_after - late_before, behind ? 0 : 1,
                         behind ? 1 : 0));
  end
  if (behind && record[0]) begin
    test_error($sformatf("first error record %h after a late drop, expected none", record));
  end
  if (!behind && (!record[0] || record[9:8] != 2'd2 || record[15:12] != 4'(dst)
                  || record[27:24] != 4'(EventStaleDrop))) begin
    test_error($sformatf("first error record %h, expected a target NI stale drop at tile %0d",
                         record, dst));
  end

  // The held write must never have executed
  check = make_txn(src, 1'b0, held.addr, held.len, held.size, BurstIncr, 3);
  issue(check);
  wait_txn(check);
  foreach (check.data[i]) begin
    if (check.data[i] != init_byte(byte_addr(check, i))) begin
      test_error($sformatf("byte %h reads %h after the held write was dropped, expected %h",
                           byte_addr(check, i), check.data[i], init_byte(byte_addr(check, i))));
      break;
    end
  end
  drain(5000);
  hold_check_settled(500);
endtask

// TWO FAULTS IN ONE ROW UNDER TRAFFIC
// Tiles 5 and 6 send 64-byte reads and writes to each other over (1,1)-(2,1), both ways, as
// fast as their slots allow. Links (0,1)-(1,1) and (2,1)-(3,1) are killed by one register
// write, so both die in the same cycle. Routers 5 and 6 then announce their faults toward each
// other on the outputs that carry the traffic, and the two announcements cross. The domain
// registers of every router must end as the routing model gives them for the map, and every
// transaction must end OKAY with correct data.
task automatic test_row_faults();
  traffic_t c = traffic_default();
  ref_fault_map_t map = map_of(NumRouters + 3, NumRouters + 5);
  watchdog_limit = fabric_cycle + 60_000;
  c.count = 1 << 30;
  c.max_open = 16;
  c.full_pieces = 1'b1;
  c.critical_pct = 0;
  c.no_self = 1'b1;
  c.targets = (1 << 5) | (1 << 6);
  traffic_stop = 1'b0;
  fork
    random_all(c, (1 << 5) | (1 << 6));
  join_none
  wait_fabric(400);

  apb_write(RegLinkKillH, (32'(1) << 3) | (32'(1) << 5));
  sb.fault_change(map);
  wait_fabric(100);
  check_domains("after two faults in row 1", compute_dr(map));
  wait_fabric(300);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  if (sb.resp_count[RespOkay] != sb.completed) begin
    test_error($sformatf("%0d of %0d transactions ended other than OKAY",
                         sb.completed - sb.resp_count[RespOkay], sb.completed));
  end
endtask
