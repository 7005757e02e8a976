// QOS THROUGH THE REGISTERS
// Level map: tile 5 gets a random map and sends one read and one write for every AxQOS value
// to tile 6, tile 9 keeps the reset map and does the same to tile 10. The level in each head
// on the first link must be the map's entry for the transaction's AxQOS.
task automatic qos_map_case(int src, int dst, int dir, int y, int x, logic [31:0] map);
  int unsigned bus = ini_bytes(src);
  axi_txn sent[$];
  link_heads.delete();
  watch_bundle(dir, y, x, 1'b1);
  for (int q = 0; q < 16; q++) begin
    for (int write = 0; write < 2; write++) begin
      axi_txn t = make_txn(src, write, private_base(src, dst) + addr_t'(64 * (2 * q + write)),
                           PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, q % 4);
      t.qos = 4'(q);
      issue(t);
      sent.push_back(t);
    end
  end
  foreach (sent[i]) wait_txn(sent[i]);
  watch_bundle(dir, y, x, 1'b0);
  foreach (sent[i]) begin
    int found = 0;
    logic [1:0] want = map[2*sent[i].qos+:2];
    foreach (link_heads[k]) begin
      head_t h = link_heads[k].head;
      if (h.src != src || h.dst != dst || h.addr != sent[i].addr) continue;
      if (h.opcode != (sent[i].write ? OpWrite : OpRead)) continue;
      found++;
      if (h.qos != want) begin
        test_error($sformatf("%s with AxQOS %0d left with level %0d, map %h gives %0d",
                             sent[i].describe(), sent[i].qos, h.qos, map, want));
      end
    end
    if (found == 0) test_error($sformatf("no head of %s seen on %s", sent[i].describe(),
                                         bundle_name(dir, y, x)));
  end
endtask

// Outstanding limits: tile 9 may have 3 reads and 2 writes in the fabric. Its targets hold
// every request, so exactly that many reach the slaves. Raised limits let more go at once.
function automatic int unsigned taken_from(int src, bit write, int targets[]);
  int unsigned total = 0;
  foreach (targets[i]) total += write ? slave_aw_taken[targets[i]][src] : slave_ar_taken[targets[i]][src];
  return total;
endfunction

task automatic qos_limit_case(string when);
  int src = 9;
  int targets[] = '{8, 13};
  int unsigned bus = ini_bytes(src);
  int unsigned reads_before = taken_from(src, 1'b0, targets);
  int unsigned writes_before = taken_from(src, 1'b1, targets);
  int unsigned reads, writes;
  axi_txn sent[$];
  apb_write_check(ni_reg(src, 3), 32'h0000_0203);
  foreach (targets[i]) slave_hold[targets[i]] = 1'b1;
  for (int i = 0; i < 8; i++) begin
    for (int write = 0; write < 2; write++) begin
      axi_txn t;
      if (write && i >= 6) continue;
      t = make_txn(src, write, private_base(src, targets[i%2]) + addr_t'('h1000 + 128 * i + 64 * write),
                   PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, i % 4);
      issue(t);
      sent.push_back(t);
    end
  end
  wait_fabric(300);
  reads = taken_from(src, 1'b0, targets) - reads_before;
  writes = taken_from(src, 1'b1, targets) - writes_before;
  $display("qos: %s, limits 3 and 2, %0d reads and %0d writes at the held slaves", when, reads,
           writes);
  if (reads != 3 || writes != 2) begin
    test_error($sformatf("%s: outstanding limits 3 reads and 2 writes, %0d and %0d reached the slaves",
                         when, reads, writes));
  end
  apb_write_check(ni_reg(src, 3), 32'h0000_0405);
  wait_fabric(200);
  reads = taken_from(src, 1'b0, targets) - reads_before;
  writes = taken_from(src, 1'b1, targets) - writes_before;
  $display("qos: %s, limits 5 and 4, %0d reads and %0d writes at the held slaves", when, reads,
           writes);
  if (reads != 5 || writes != 4) begin
    test_error($sformatf("%s: outstanding limits 5 reads and 4 writes, %0d and %0d reached the slaves",
                         when, reads, writes));
  end
  foreach (targets[i]) slave_hold[targets[i]] = 1'b0;
  foreach (sent[i]) wait_txn(sent[i]);
  foreach (sent[i]) begin
    if (sent[i].resp != RespOkay) test_error($sformatf("%s ended %s under the limits",
                                                       sent[i].describe(), resp_name(sent[i].resp)));
  end
  apb_write_check(ni_reg(src, 3), LimitsReset);
endtask

// Token bucket: tile 10 streams 64-byte reads, then 64-byte writes, to tile 11 with a rate of
// 32 flits per 256 cycles and a depth of 8 flits. A read request is one flit and a write
// five. Alone, the stream could carry a read every five cycles, so the bucket is the only
// limit: the count in a window must lie within the window's refill plus the depth, and not
// more than a tenth below the refill.
task automatic qos_bucket_case(bit write, int window);
  int src = 10;
  int dst = 11;
  int unsigned bus = ini_bytes(src);
  int unsigned rate = 32;
  int unsigned depth = 8;
  int unsigned flits = write ? 5 : 1;
  int unsigned count_before;
  int unsigned count;
  real refill = real'(rate) * real'(window) / 256.0 / real'(flits);
  real high = refill + real'(depth) / real'(flits) + 2.0;
  real low = 0.9 * refill - 2.0;
  bit stop = 1'b0;
  apb_write_check(ni_reg(src, 2), (32'(depth) << 8) | 32'(rate));
  fork
    begin
      int n = 0;
      while (!stop) begin
        axi_txn t;
        while (open_count(src) >= 12 && !stop) wait_ep(src, 1);
        if (stop) break;
        t = make_txn(src, write, private_base(src, dst) + addr_t'('h4000 + 64 * (n % 64)),
                     PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, n % 4);
        if (conflicts(t)) begin
          wait_ep(src, 1);
          continue;
        end
        issue(t);
        n++;
        wait_ep(src, 1);
      end
    end
  join_none
  wait_fabric(200);
  count_before = write ? slave_aw_taken[dst][src] : slave_ar_taken[dst][src];
  wait_fabric(window);
  count = (write ? slave_aw_taken[dst][src] : slave_ar_taken[dst][src]) - count_before;
  $display("qos: bucket rate %0d depth %0d, %0d %s in %0d cycles, refill allows %.1f (bounds %.1f to %.1f)",
           rate, depth, count, write ? "writes" : "reads", window, refill, low, high);
  if (real'(count) > high || real'(count) < low) begin
    test_error($sformatf("token bucket: %0d %s in %0d cycles, bounds %.1f to %.1f", count,
                         write ? "writes" : "reads", window, low, high));
  end
  stop = 1'b1;
  wait fork;
  while (open_count(src) > 0) @(posedge clk);
  apb_write_check(ni_reg(src, 2), BucketReset);
endtask

task automatic test_qos();
  logic [31:0] map = $urandom;
  int window = 800;
  void'($value$plusargs("window=%d", window));
  watchdog_limit = fabric_cycle + 40_000;
  random_knobs();
  for (int t = 0; t < NumTiles; t++) begin
    slave_min_latency[t] = 0;
    slave_max_latency[t] = 4;
  end
  master_ready_pct[10] = 100;
  slave_ready_pct[11] = 100;
  slave_valid_pct[11] = 100;
  qos_limit_case("tile 9");
  apb_write_check(ni_reg(5, 1), map);
  qos_map_case(5, 6, DirEast, 1, 1, map);
  qos_map_case(9, 10, DirEast, 2, 1, QosMapReset);
  qos_bucket_case(1'b0, window);
  qos_bucket_case(1'b1, window);
  drain(10_000);
endtask

// RESTORE UNDER TRAFFIC
// Link (1,1)-(2,1) is killed by software under random traffic from every tile, its kill is
// cleared and a restore is written while the traffic goes on. The domain registers must follow
// the routing model before and after, the link must come back and carry packets again, and
// every transaction must end as the model allows.
function automatic bit domains_match(ref_dr_table_t want, int router, logic [31:0] seen);
  for (int dir = 0; dir < 4; dir++) if (seen[4*dir+:2] != want[router][dir]) return 1'b0;
  return 1'b1;
endfunction

task automatic check_domains(string when, ref_dr_table_t want, int skip = -1);
  for (int r = 0; r < NumTiles; r++) begin
    logic [31:0] seen;
    if (r == skip) continue;
    apb_read(router_reg(r, 2), seen);
    if (!domains_match(want, r, seen)) begin
      test_error($sformatf("%s: router %0d domain registers %h, model N %0d E %0d S %0d W %0d",
                           when, r, seen, want[r][0], want[r][1], want[r][2], want[r][3]));
    end
  end
endtask

task automatic test_restore();
  traffic_t c = traffic_default();
  int link = 4;  // LINK_KILL_H bit y*3 + x of (1,1)-(2,1)
  ref_fault_map_t map = map_of(NumRouters + link, -1);
  ref_dr_table_t want;
  logic [31:0] status;
  logic [31:0] restore;
  int attempts = 0;
  int crossings = 0;
  longint restored;
  watchdog_limit = fabric_cycle + 60_000;
  random_knobs();
  c.count = 1 << 30;
  c.max_open = 4;
  c.full_pieces = 1'b1;
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(400);

  apb_write(RegLinkKillH, 32'(1) << link);
  sb.fault_change(map);
  wait_fabric(200);
  want = compute_dr(map);
  check_domains("after the kill", want);
  apb_read(router_reg(5, 0), status);
  if (status[3:0] != 4'b0010) test_error($sformatf("router 5 dead ports %b after the kill, expected E", status[3:0]));
  apb_read(router_reg(6, 0), status);
  if (status[3:0] != 4'b1000) test_error($sformatf("router 6 dead ports %b after the kill, expected W", status[3:0]));
  if (!irq_fault) test_error("irq_fault_o low after a link was killed");
  wait_fabric(300);

  // Clear the kill and restore until both ends are alive; the fault manager note lets a port
  // that still held flits wait for the next restore.
  apb_write(RegLinkKillH, 32'h0);
  do begin
    sb.fault_change('0);
    apb_write(RegRestore, 32'h1);
    apb_read(RegRestore, restore);
    if (!restore[1]) test_error($sformatf("RESTORE reads %h right after a restore, BUSY clear", restore));
    attempts++;
    wait_fabric(60);
    apb_read(router_reg(5, 0), status);
    begin
      logic [31:0] other;
      apb_read(router_reg(6, 0), other);
      status |= other;
    end
  end while (status[3:0] != '0 && attempts < 2);
  restored = fabric_cycle;
  $display("restore: link alive again after %0d restores, cycle %0d", attempts, restored);
  if (status[3:0] != '0) test_error($sformatf("the link is still dead after %0d restores", attempts));
  want = compute_dr('0);
  check_domains("after the restore", want);
  check_no_dead_ports();

  // New traffic must use the link again
  watch_bundle(DirEast, 1, 1, 1'b1);
  watch_bundle(DirWest, 1, 1, 1'b1);
  wait_fabric(800);
  foreach (link_heads[i]) if (link_heads[i].cycle > restored) crossings++;
  $display("restore: %0d heads crossed (1,1)-(2,1) after the restore", crossings);
  if (crossings == 0) test_error("no packet crossed the restored link");
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
endtask

// RESTORE OF A KILLED ROUTER UNDER TRAFFIC
// Router 9 is killed by software under random 64-byte traffic from every tile. Its own tile's
// transactions end in SLVERR and the others go around it. Then its kill is cleared and a
// restore is written; the router and its four neighbours' facing ports must come back, the
// domain registers must return to the edge distances, and tile 9 must be served again.
task automatic test_restore_router();
  traffic_t c = traffic_default();
  int victim = 9;
  int neighbour[4] = '{13, 10, 5, 8};  // north, east, south, west of (1,2)
  int facing[4] = '{2, 3, 0, 1};       // their port toward router 9: S, W, N, E
  ref_fault_map_t map = map_of(victim, -1);
  ref_dr_table_t want;
  logic [31:0] status;
  logic [31:0] reason;
  int attempts = 0;
  bit alive;
  axi_txn after[$];
  watchdog_limit = fabric_cycle + 60_000;
  random_knobs();
  c.count = 1 << 30;
  c.max_open = 4;
  c.full_pieces = 1'b1;
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(400);

  apb_write(RegRouterKill, 32'(1) << victim);
  sb.fault_change(map);
  wait_fabric(200);
  want = compute_dr(map);
  check_domains("after the router kill", want, victim);
  apb_read(router_reg(victim, 0), status);
  if (!status[4]) test_error($sformatf("router %0d status %h after its kill, ROUTER_DEAD clear", victim, status));
  foreach (neighbour[i]) begin
    apb_read(router_reg(neighbour[i], 0), status);
    apb_read(router_reg(neighbour[i], 1), reason);
    if (!status[facing[i]] || reason[4*facing[i]+:3] != 3'd5) begin
      test_error($sformatf("router %0d status %h reason %h, expected port %0d dead for a killed neighbour",
                           neighbour[i], status, reason, facing[i]));
    end
  end
  wait_fabric(300);

  // The model takes the restore from the write on. Transactions open across it, and those that
  // start before the router is seen alive again, may end either way.
  apb_write(RegRouterKill, 32'h0);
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
  $display("restore_router: router %0d alive again after %0d restores, cycle %0d", victim, attempts,
           fabric_cycle);
  if (!alive) test_error($sformatf("dead ports remain after %0d restores", attempts));
  want = compute_dr('0);
  check_domains("after the restore", want);

  for (int i = 0; i < 4; i++) begin
    int unsigned bus = ini_bytes(victim);
    int dst = (i < 2) ? 2 : 14;
    after.push_back(make_txn(victim, i % 2 == 0, private_base(victim, dst) + addr_t'('h7000 + 64 * (i / 2)),
                             PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 8));
  end
  foreach (after[i]) begin
    issue(after[i]);
    wait_txn(after[i]);
    if (after[i].resp != RespOkay) begin
      test_error($sformatf("%s after the restore of its router: %s", after[i].describe(),
                           resp_name(after[i].resp)));
    end
  end
  wait_fabric(300);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
endtask

// ONE LIFETIME FOR THE FABRIC
// Tiles (0,0) and (3,0) get 400 and 2,000 written where their per-tile timeouts used to be.
// Those bits read zero, and every NI keeps the fabric's lifetime and allowance. A LIFETIME of
// 400 then reaches all 32 NIs. A read from each of the two tiles to the other, held at the
// slave, must time out after 400 cycles at both initiators. A write that would leave the
// allowance at or above the lifetime is refused and changes nothing.
task automatic check_ni_settings(int unsigned lifetime, int unsigned allowance, string when);
  for (int t = 0; t < NumTiles; t++) begin
    if (u_dut.ini_ctrl[t].timeout != TimeoutW'(lifetime) || u_dut.tgt_ctrl[t].timeout != TimeoutW'(lifetime)
        || u_dut.ini_ctrl[t].allowance != TimeoutW'(allowance)
        || u_dut.tgt_ctrl[t].allowance != TimeoutW'(allowance)) begin
      test_error($sformatf("%s: tile %0d NIs have lifetimes %0d and %0d, allowances %0d and %0d, expected %0d and %0d",
                           when, t, u_dut.ini_ctrl[t].timeout, u_dut.tgt_ctrl[t].timeout,
                           u_dut.ini_ctrl[t].allowance, u_dut.tgt_ctrl[t].allowance, lifetime,
                           allowance));
    end
  end
endtask

task automatic lifetime_timeout_case(int src, int dst, int unsigned lifetime);
  int unsigned bus = ini_bytes(src);
  logic [31:0] count_before, count_now;
  longint sent;
  longint seen = -1;
  axi_txn t = make_txn(src, 1'b0, private_base(src, dst) + addr_t'('h40), PieceBytes / bus - 1,
                       log2_bytes(bus), BurstIncr, 1);
  apb_read(RegCntIni + 4 * EventTimeout, count_before);
  slave_hold[dst] = 1'b1;
  sent = fabric_cycle;
  issue(t);
  while (fabric_cycle - sent < longint'(lifetime) + 300) begin
    wait_fabric(4);
    apb_read(RegCntIni + 4 * EventTimeout, count_now);
    if (count_now != count_before) begin
      seen = fabric_cycle - sent;
      break;
    end
  end
  slave_hold[dst] = 1'b0;
  wait_txn(t);
  $display("regs_lifetime: read from tile %0d to tile %0d timed out %0d cycles after it was issued",
           src, dst, seen);
  if (seen < 0) begin
    test_error($sformatf("%s never timed out with a lifetime of %0d", t.describe(), lifetime));
  end else if (seen < longint'(lifetime) || seen > longint'(lifetime) + 100) begin
    test_error($sformatf("%s timed out after %0d cycles, the lifetime is %0d", t.describe(), seen,
                         lifetime));
  end
  if (t.resp != RespOkay) test_error($sformatf("%s ended %s", t.describe(), resp_name(t.resp)));
endtask

task automatic test_regs_lifetime();
  logic [31:0] seen;
  logic error;
  watchdog_limit = fabric_cycle + 20_000;
  random_knobs();
  for (int t = 0; t < NumTiles; t++) begin
    slave_min_latency[t] = 0;
    slave_max_latency[t] = 4;
  end

  apb_read(RegLifetime, seen);
  if (seen != LifetimeReset) test_error($sformatf("LIFETIME reads %h at reset, expected %h", seen, LifetimeReset));
  check_ni_settings(int'(LifetimeReset[10:0]), int'(LifetimeReset[26:16]), "reset");

  // The former per-tile timeouts
  u_apb.write(ni_reg(0, 0), 32'd400, error);
  if (error) test_error("NI_CTRL write of tile 0 answered PSLVERR");
  u_apb.write(ni_reg(3, 0), 32'd2000, error);
  if (error) test_error("NI_CTRL write of tile 3 answered PSLVERR");
  for (int t = 0; t < 4; t += 3) begin
    apb_read(ni_reg(t, 0), seen);
    if (seen != '0) test_error($sformatf("NI_CTRL of tile %0d reads %h after a timeout was written", t, seen));
  end
  wait_fabric(4);
  check_ni_settings(int'(LifetimeReset[10:0]), int'(LifetimeReset[26:16]), "per-tile timeouts written");

  // One lifetime for every NI
  set_lifetime(400, 100);
  wait_fabric(4);
  check_ni_settings(400, 100, "LIFETIME written");
  lifetime_timeout_case(0, 3, 400);
  lifetime_timeout_case(3, 0, 400);

  // Refused writes
  u_apb.write(RegLifetime, (32'd400 << 16) | 32'd400, error);
  if (!error) test_error("LIFETIME with the allowance equal to the lifetime was taken");
  u_apb.write(RegLifetime, 32'h0000_0000, error);
  if (!error) test_error("LIFETIME of zero was taken");
  apb_read(RegLifetime, seen);
  if (seen != ((32'd100 << 16) | 32'd400)) test_error($sformatf("LIFETIME reads %h after refused writes", seen));
  wait_fabric(4);
  check_ni_settings(400, 100, "after refused writes");

  apb_write_check(RegLifetime, LifetimeReset);
  drain(10_000);
endtask
