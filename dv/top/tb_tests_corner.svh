// REGISTERS
localparam logic [31:0] IrqUe = 32'h0000_0001;
localparam logic [31:0] IrqSlvErr = 32'h0000_0008;
localparam logic [31:0] IrqCauses = 32'h0000_007f;  // every cause of irq_fault_o
localparam logic [31:0] IrqEvery = 32'h0000_01ff;
localparam int EventSlvErr = 2;
localparam int CornerBusyLimit = 3000;  // fabric cycles from START to BUSY clear

// Every counter that is not zero, for the log
task automatic corner_show_counters(string when);
  string units[3] = '{"ROUTER", "INI", "TGT"};
  string text = "";
  for (int unit = 0; unit < 3; unit++) begin
    for (int k = 0; k < (unit == 0 ? 7 : 12); k++) begin
      logic [31:0] value;
      apb_read(16'h3100 + 16'(64 * unit) + 16'(4 * k), value);
      if (value != 0) text = {text, $sformatf(" CNT_%s[%0d]=%0d", units[unit], k, value)};
    end
  end
  $display("%s: counters at cycle %0d:%s", when, fabric_cycle, text == "" ? " all zero" : text);
endtask

// TRAFFIC
// The corner cases keep every transaction they hand over, so that the ones handed over after
// a reset or a restore can be judged apart.
axi_txn corner_txns[$];

task automatic corner_master(int tile, traffic_t c);
  int unsigned sent = 0;
  while (sent < c.count && !traffic_stop && !master_stop[tile]) begin
    axi_txn t;
    int tries = 0;
    while (open_count(tile) >= c.max_open && !traffic_stop) wait_ep(tile, 1);
    if (traffic_stop) break;
    do begin
      t = random_txn(tile, c);
      tries++;
    end while (conflicts(t) && tries < 16);
    if (conflicts(t)) begin
      wait_ep(tile, 1);
      continue;
    end
    issue(t);
    corner_txns.push_back(t);
    sent++;
    wait_ep(tile, 1);
  end
endtask

task automatic corner_traffic(traffic_t c, bit [NumTiles-1:0] masters);
  for (int tile = 0; tile < NumTiles; tile++) begin
    automatic int m = tile;
    if (masters[m]) fork
      corner_master(m, c);
    join_none
  end
  wait fork;
endtask

// Traffic that raises no error event on a fabric without faults. It has no critical
// transaction, because the initiator NIs drop some answer copies of critical transactions as
// stale, a DROP error, also without faults.
function automatic traffic_t corner_clean_traffic();
  traffic_t c = traffic_default();
  c.count = 1 << 30;
  c.max_open = 8;
  c.error_pct = 0;
  c.unmapped_pct = 0;
  c.critical_pct = 0;
  return c;
endfunction

// One piece written and read back by each source from its destination, every one OKAY
task automatic corner_pieces(int sources[$], int targets[$], addr_t offset, string what);
  axi_txn writes[$];
  axi_txn reads[$];
  foreach (sources[i]) begin
    int unsigned bus = ini_bytes(sources[i]);
    axi_txn t = release_write(sources[i], private_base(sources[i], targets[i]) + offset
                              + addr_t'(PieceBytes * i), PieceBytes / bus - 1, log2_bytes(bus),
                              BurstIncr, 7);
    issue(t);
    writes.push_back(t);
  end
  release_wait_all(writes, 4000, what);
  foreach (writes[i]) begin
    axi_txn t = make_txn(writes[i].tile, 1'b0, writes[i].addr, writes[i].len, writes[i].size,
                         BurstIncr, 7);
    issue(t);
    reads.push_back(t);
  end
  release_wait_all(reads, 4000, what);
  release_expect_okay(writes, what);
  release_expect_okay(reads, what);
endtask

// SITES AND PORTS
typedef struct {
  int router;
  int port;  // N, E, S, W
} corner_port_t;

function automatic int corner_link_site(int tile, int dir);
  int x = x_of(tile);
  int y = y_of(tile);
  case (dir)
    0: return (y < tmw_pkg::MeshY - 1) ? NumRouters + NumHLinks + y * tmw_pkg::MeshX + x : -1;
    1: return (x < tmw_pkg::MeshX - 1) ? NumRouters + y * (tmw_pkg::MeshX - 1) + x : -1;
    2: return (y > 0) ? NumRouters + NumHLinks + (y - 1) * tmw_pkg::MeshX + x : -1;
    default: return (x > 0) ? NumRouters + y * (tmw_pkg::MeshX - 1) + x - 1 : -1;
  endcase
endfunction

// Link ports that die with a site: both ends of a link, or every port of a router and the
// facing port of each neighbour
function automatic void corner_site_ports(int site, ref corner_port_t ports[$]);
  if (site >= NumRouters) begin
    for (int which = 0; which < 2; which++) begin
      ports.push_back('{router: site_end(site, which), port: release_end_port(site, which)});
    end
    return;
  end
  for (int dir = 0; dir < 4; dir++) begin
    int other = neighbour(site, ref_port_e'(dir));
    if (other < 0) continue;
    ports.push_back('{router: site, port: dir});
    ports.push_back('{router: other, port: (dir + 2) % 4});
  end
endfunction

// Tile pairs one hop apart across the site, both ways; through a router also from one
// neighbour to the one opposite
function automatic void corner_site_pairs(int site, ref int sources[$], ref int targets[$]);
  if (site >= NumRouters) begin
    sources.push_back(site_end(site, 0));
    targets.push_back(site_end(site, 1));
    sources.push_back(site_end(site, 1));
    targets.push_back(site_end(site, 0));
    return;
  end
  for (int dir = 0; dir < 4; dir++) begin
    int other = neighbour(site, ref_port_e'(dir));
    int across = neighbour(site, ref_port_e'((dir + 2) % 4));
    if (other < 0) continue;
    sources.push_back(site);
    targets.push_back(other);
    sources.push_back(other);
    targets.push_back(site);
    if (across >= 0) begin
      sources.push_back(other);
      targets.push_back(across);
    end
  end
endfunction

// Dead bit and reason that the fault map gives one link port
function automatic int corner_reason(ref_fault_map_t map, int router, int port);
  int other = neighbour(router, ref_port_e'(port));
  if (other < 0) return 0;
  if (map.dead_router[router]) return 4;
  if (map.dead_router[other]) return 5;
  return link_dead(map, router, ref_port_e'(port)) ? 4 : 0;
endfunction

// Status and reasons of every router against a map of software kills
task automatic corner_check_status(string when, ref_fault_map_t map);
  for (int r = 0; r < NumTiles; r++) begin
    logic [31:0] status;
    logic [31:0] reason;
    apb_read(router_reg(r, 0), status);
    apb_read(router_reg(r, 1), reason);
    if (status[4] != map.dead_router[r]) begin
      test_error($sformatf("%s: router %0d status %h, ROUTER_DEAD %0d expected", when, r, status,
                           map.dead_router[r]));
    end
    for (int port = 0; port < 4; port++) begin
      int want = corner_reason(map, r, port);
      if (status[port] != (want != 0) || int'(reason[4*port+:3]) != want) begin
        test_error($sformatf("%s: router %0d port %0d dead %0d reason %0d, expected dead %0d reason %0d (status %h)",
                             when, r, port, status[port], reason[4*port+:3], want != 0, want,
                             status));
      end
    end
  end
endtask

// Restore pulses at the routers, for the log
longint corner_pulses[$];

always @(posedge clk) begin
  if (u_dut.u_mesh.ctrl_i[0].restore) corner_pulses.push_back(fabric_cycle);
end

// Polls BUSY from the START write on
task automatic corner_wait_busy(string when, longint start, output longint fell, output bit stuck);
  logic [31:0] restore;
  int reads = 0;
  do begin
    apb_read(RegRestore, restore);
    reads++;
    if (reads == 1 && !restore[1]) begin
      test_error($sformatf("%s: RESTORE reads %h in the first transfer after START, BUSY clear",
                           when, restore));
    end
  end while (restore[1] && fabric_cycle < start + CornerBusyLimit);
  fell = fabric_cycle;
  stuck = restore[1];
  if (stuck) begin
    test_error($sformatf("%s: RESTORE.BUSY still set %0d cycles after START", when,
                         CornerBusyLimit));
  end else begin
    $display("%s: RESTORE.BUSY clear %0d cycles after START (cycle %0d, %0d reads)", when,
             fell - start, fell, reads);
    foreach (corner_pulses[i]) begin
      if (corner_pulses[i] >= start) begin
        $display("%s: restore pulse at the routers in cycle %0d", when, corner_pulses[i]);
      end
    end
  end
endtask

// Request heads from source to destination on the links of the sites since a cycle
task automatic corner_check_crossed(int sites[$], longint since, string what);
  foreach (sites[k]) begin
    int sources[$];
    int targets[$];
    corner_site_pairs(sites[k], sources, targets);
    foreach (sources[i]) begin
      int link = sites[k];
      int heads;
      if (sites[k] < NumRouters) begin
        if (targets[i] != sites[k] && sources[i] != sites[k]) continue;
        for (int dir = 0; dir < 4; dir++) begin
          int other = sources[i] == sites[k] ? targets[i] : sources[i];
          if (neighbour(sites[k], ref_port_e'(dir)) == other) begin
            link = corner_link_site(sites[k], dir);
          end
        end
      end
      heads = site_heads(link, sources[i], targets[i], OpWrite, -1, since)
          + site_heads(link, sources[i], targets[i], OpRead, -1, since);
      if (heads < 2) begin
        test_error($sformatf("%s: %0d request heads from tile %0d to tile %0d on %s since cycle %0d, expected a write and a read",
                             what, heads, sources[i], targets[i], site_name(link), since));
      end
    end
  end
endtask

task automatic corner_watch_sites(int sites[$]);
  foreach (sites[k]) begin
    if (sites[k] >= NumRouters) begin
      watch_site(sites[k]);
      continue;
    end
    for (int dir = 0; dir < 4; dir++) begin
      int link = corner_link_site(sites[k], dir);
      if (link >= 0) watch_site(link);
    end
  end
endtask

// Pieces across the sites, then their heads on the revived links
task automatic corner_cross_sites(int sites[$], addr_t offset, string what);
  int sources[$];
  int targets[$];
  longint since = fabric_cycle;
  foreach (sites[k]) corner_site_pairs(sites[k], sources, targets);
  corner_pieces(sources, targets, offset, what);
  corner_check_crossed(sites, since, what);
endtask

// RESTORES UNDER FULL LOAD
// Every master sends 64-byte pieces to uniform targets and stays backlogged. The router shape
// kills an inner router, two_links kills two links, and beside_kill kills one link, leaves it
// killed and then kills a second one. The kills to revive are lowered 5 to 30 cycles after the
// last kill write and START follows in the next transfer. Once BUSY falls, the dead bits and
// reasons of every router must match the kills still up, the domain registers must match the
// routing model, CNT_ROUTER_PORT_DIED must have risen by the ports of the killed sites alone,
// IRQ_STATUS.DEAD must be set and stay clear once cleared, and pieces across every revived link
// must end OKAY with their heads on that link. In beside_kill the link left killed is then
// lowered and restored in the same way.
task automatic corner_restore(string shape);
  traffic_t c = traffic_default();
  int revive[$];
  int held = -1;
  int deaths = 0;
  int delay = 5 + $urandom_range(25);
  ref_fault_map_t killed = '0;
  ref_fault_map_t still = '0;
  corner_port_t ports[$];
  logic [31:0] died_base;
  logic [31:0] value;
  logic error;
  longint start;
  longint fell;
  bit stuck;
  string what;
  c.count = 1 << 30;
  c.max_open = 40;
  c.full_pieces = 1'b1;
  c.critical_pct = 0;
  c.window = 1 << 16;
  watchdog_limit = fabric_cycle + 60_000;
  sb.settle_cycles = 300;

  // Sites
  case (shape)
    "router": begin
      int inner[4] = '{5, 6, 9, 10};
      int router = inner[$urandom_range(3)];
      void'($value$plusargs("router=%d", router));
      revive.push_back(router);
    end
    "two_links", "beside_kill": begin
      int first = NumRouters + $urandom_range(NumLinks - 1);
      int second;
      do second = NumRouters + $urandom_range(NumLinks - 1);
      while (second == first);
      revive.push_back(first);
      if (shape == "two_links") revive.push_back(second);
      else held = second;
    end
    default: begin
      test_error($sformatf("unknown restore shape %s", shape));
      return;
    end
  endcase
  foreach (revive[i]) corner_site_ports(revive[i], ports);
  if (held >= 0) corner_site_ports(held, ports);
  deaths = ports.size();

  traffic_stop = 1'b0;
  fork
    corner_traffic(c, '1);
  join_none
  wait_fabric(800 + $urandom_range(200));

  apb_read(RegIrqStatus, value);
  if (value != 0) begin
    test_error($sformatf("IRQ_STATUS %h under traffic before any fault, expected 0", value));
  end
  apb_read(RegCntPortDied, died_base);

  // Kills
  if (held >= 0) begin
    kill_by_register(held, 1'b1);
    still = add_fault(still, held);
    sb.fault_change(still);
    $display("corner: %s killed at cycle %0d and left killed", site_name(held), fabric_cycle);
    wait_fabric(150 + $urandom_range(150));
  end
  killed = still;
  foreach (revive[i]) begin
    kill_by_register(revive[i], 1'b1);
    killed = add_fault(killed, revive[i]);
  end
  sb.fault_change(killed);
  $display("corner: %s killed at cycle %0d, lowered %0d cycles later",
           map_name(ref_fault_map_t'(killed & ~still)), fabric_cycle, delay);
  wait_fabric(delay);

  // Lower and restore
  sb.restore_allow = 1'b1;
  foreach (revive[i]) kill_by_register(revive[i], 1'b0);
  sb.fault_change(still);
  apb_write(RegRestore, 32'h1);
  start = fabric_cycle;
  what = $sformatf("restore of %s", map_name(ref_fault_map_t'(killed & ~still)));
  corner_wait_busy(what, start, fell, stuck);
  sb.restore_allow = 1'b0;
  if (stuck) begin
    traffic_stop = 1'b1;
    wait fork;
    drain(20_000);
    return;
  end

  // Once BUSY fell
  corner_check_status($sformatf("%s, once BUSY fell", what), still);
  check_domains($sformatf("%s, once BUSY fell", what), compute_dr(still));
  apb_read(RegCntPortDied, value);
  if (value != died_base + 32'(deaths)) begin
    test_error($sformatf("%s: CNT_ROUTER_PORT_DIED rose by %0d, expected %0d for the kills", what,
                         value - died_base, deaths));
  end
  apb_read(RegIrqStatus, value);
  if ((value & IrqDead) == 0) begin
    test_error($sformatf("%s: IRQ_STATUS %h without DEAD after the kills", what, value));
  end
  if (!irq_fault) test_error($sformatf("%s: irq_fault_o low with IRQ_STATUS %h", what, value));
  u_apb.write(RegIrqStatus, IrqDead, error);
  corner_watch_sites(revive);
  corner_cross_sites(revive, 'h9_0000, $sformatf("%s, pieces across under load", what));
  while (fabric_cycle < fell + 200) @(posedge clk);
  apb_read(RegIrqStatus, value);
  if ((value & IrqDead) != 0) begin
    test_error($sformatf("%s: IRQ_STATUS.DEAD set again after the restore (%h)", what, value));
  end
  corner_check_status($sformatf("%s, 200 cycles after BUSY fell", what), still);

  // The link left killed, restored in turn
  if (held >= 0) begin
    int later[$];
    later.push_back(held);
    wait_fabric(200 + $urandom_range(200));
    sb.restore_allow = 1'b1;
    kill_by_register(held, 1'b0);
    still = '0;
    sb.fault_change(still);
    apb_write(RegRestore, 32'h1);
    start = fabric_cycle;
    what = $sformatf("restore of %s", site_name(held));
    corner_wait_busy(what, start, fell, stuck);
    sb.restore_allow = 1'b0;
    if (!stuck) begin
      corner_check_status($sformatf("%s, once BUSY fell", what), still);
      check_domains($sformatf("%s, once BUSY fell", what), compute_dr(still));
      corner_watch_sites(later);
      corner_cross_sites(later, 'hA_0000, $sformatf("%s, pieces across under load", what));
      revive.push_back(held);
    end
  end

  wait_fabric(300);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);

  // Idle fabric
  corner_cross_sites(revive, 'hB_0000, "after the traffic, pieces across the revived sites");
  apb_read(RegCntPortDied, value);
  if (value != died_base + 32'(deaths)) begin
    test_error($sformatf("at the end: CNT_ROUTER_PORT_DIED rose by %0d, expected %0d for the kills",
                         value - died_base, deaths));
  end
  corner_check_status("at the end", still);
  check_domains("at the end", compute_dr(still));

  // Nothing may raise a cause on an idle fabric without faults. The wait covers a lifetime,
  // so that no copy of the traffic is still alive.
  wait_fabric(Cfg.limits.ni_timeout + 200);
  u_apb.write(RegIrqStatus, IrqEvery, error);
  wait_fabric(50);
  apb_read(RegIrqStatus, value);
  if (value != 0 || irq_fault) begin
    test_error($sformatf("at the end: IRQ_STATUS %h, irq_fault_o %0d on an idle fabric after a clear",
                         value, irq_fault));
  end
endtask

// RESETS IN MID-TRAFFIC
// Five masters of all three initiator widths send random bursts to the target alone while the
// others send to every target, at most four open each and none to an error region or an
// unmapped address. The target's slave answers 8 to 40 endpoint cycles late, so requests of
// both channels are open at it when a reset comes. Two resets follow, each once a write and a
// read are open at the slave: fabric resets of 2 to 20 fabric cycles, or endpoint resets of
// the target's tile of 2 to 30 endpoint cycles. A transaction that lived across a reset (of its
// own tiles, for the endpoint reset) ends as the scoreboard allows, every other one must end
// OKAY, and after the traffic every hot master writes and reads back one piece of the target.
// The load is kept light because a busier 64-bit target held copies for a whole lifetime
// without any reset, and those timeouts would hide the error counts that the case checks.
typedef struct {
  longint first;
  longint last;
} corner_window_t;

// Requests of one channel that the slave has taken and not answered, counted from a cycle on
function automatic int corner_open_at_slave(int target, bit write, longint since, int strays);
  int open = strays;  // taken as responses, answering nothing
  foreach (release_requests[i]) begin
    if (release_requests[i].tile == target && release_requests[i].write == write
        && release_requests[i].cycle >= since) open++;
  end
  foreach (release_responses[i]) begin
    if (release_responses[i].tile == target && release_responses[i].write == write
        && release_responses[i].last && release_responses[i].cycle >= since) open--;
  end
  return open;
endfunction

// Requests of one channel that the slave has taken and not yet executed
function automatic int corner_slave_waiting(int target, bit write);
  case (target)
    0: return write ? g_tile[0].g_tgt.u_slave.aw_q.size() : g_tile[0].g_tgt.u_slave.ar_q.size();
    4: return write ? g_tile[4].g_tgt.u_slave.aw_q.size() : g_tile[4].g_tgt.u_slave.ar_q.size();
    5: return write ? g_tile[5].g_tgt.u_slave.aw_q.size() : g_tile[5].g_tgt.u_slave.ar_q.size();
    default: return 0;
  endcase
endfunction

task automatic corner_wait_open(int target, longint since, string what);
  longint deadline = fabric_cycle + 3000;
  while (fabric_cycle < deadline && (corner_open_at_slave(target, 1'b1, since, 0) < 1
                                     || corner_open_at_slave(target, 1'b0, since, 0) < 1
                                     || open_to(target, 1'b1, 1'b0) < 2
                                     || open_to(target, 1'b0, 1'b0) < 2)) begin
    @(posedge clk);
  end
  $display("%s at cycle %0d: %0d writes and %0d reads open at the slave of tile %0d, %0d and %0d in flight to it",
           what, fabric_cycle, corner_open_at_slave(target, 1'b1, since, 0),
           corner_open_at_slave(target, 1'b0, since, 0), target, open_to(target, 1'b1, 1'b0),
           open_to(target, 1'b0, 1'b0));
  if (corner_open_at_slave(target, 1'b1, since, 0) < 1
      || corner_open_at_slave(target, 1'b0, since, 0) < 1) begin
    test_error($sformatf("%s: no write and read open at the slave of tile %0d within 3000 cycles",
                         what, target));
  end
endtask

function automatic bit corner_lived_across(axi_txn t, corner_window_t windows[$], int victim);
  foreach (windows[i]) begin
    if (victim >= 0 && t.tile != victim && target_of(t.addr) != victim) continue;
    if (t.start_cycle <= windows[i].last && (!t.done || t.done_cycle >= windows[i].first)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic corner_reset(int target, bit endpoint);
  traffic_t all = corner_clean_traffic();
  traffic_t hot = corner_clean_traffic();
  bit [NumTiles-1:0] hot_mask = '0;
  int hot_tiles[$];
  int targets[$];
  corner_window_t windows[$];
  longint since;
  int judged = 0;
  int failed = 0;
  string kind = endpoint ? "endpoint reset" : "fabric reset";
  int resets = 2;
  logic [31:0] slverr_base;
  logic [31:0] value;
  logic [31:0] count;
  hot.targets = 16'(1) << target;
  hot.max_open = 4;
  all.max_open = 4;

  // Hot masters: one 64-bit, two 128-bit and one 256-bit initiator and one more, never the
  // target's own tile
  begin
    int ranges[4][2] = '{'{0, 3}, '{4, 11}, '{4, 11}, '{12, 15}};
    for (int k = 0; k < 5; k++) begin
      int tile;
      int lo = ranges[k % 4][0];
      int hi = ranges[k % 4][1];
      if (k == 4) begin
        lo = 0;
        hi = NumTiles - 1;
      end
      do tile = lo + $urandom_range(hi - lo);
      while (tile == target || hot_mask[tile]);
      hot_mask[tile] = 1'b1;
      hot_tiles.push_back(tile);
    end
  end
  watchdog_limit = fabric_cycle + 60_000;
  random_knobs();
  slave_ready_pct[target] = 100;
  slave_valid_pct[target] = 100;
  slave_min_latency[target] = 8;
  slave_max_latency[target] = 40;
  if (endpoint) check_ready_in_reset = 1'b1;
  $display("corner: %s of tile %0d, hot masters %p", kind, target, hot_tiles);

  traffic_stop = 1'b0;
  fork
    corner_traffic(hot, hot_mask);
    corner_traffic(all, ~hot_mask);
  join_none
  since = fabric_cycle;
  wait_fabric(500 + $urandom_range(300));

  void'($value$plusargs("resets=%d", resets));
  for (int pulse = 0; pulse < resets; pulse++) begin
    corner_window_t window;
    corner_wait_open(target, since, $sformatf("%s %0d", kind, pulse));
    if (endpoint) begin
      apb_read(RegCntTgt + 16'(4 * EventSlvErr), slverr_base);
      apb_read(RegCntIni + 16'(4 * EventSlvErr), value);
      slverr_base += value;
    end
    window.first = fabric_cycle;
    if (endpoint) begin
      int cycles = 2 + $urandom_range(28);
      $display("corner: endpoint reset of tile %0d for %0d endpoint cycles at cycle %0d", target,
               cycles, fabric_cycle);
      ep_reset_pulse(target, cycles);
    end else begin
      int cycles = 2 + $urandom_range(18);
      $display("corner: fabric reset for %0d cycles at cycle %0d", cycles, fabric_cycle);
      fabric_reset_pulse(cycles);
    end
    window.last = fabric_cycle;
    windows.push_back(window);
    since = fabric_cycle;
    wait_fabric(300);
    check_no_dead_ports();
    check_domains($sformatf("300 cycles after %s %0d", kind, pulse), compute_dr('0));

    // Every SLVERR that the fabric gives is an event of an NI
    if (endpoint) begin
      int ended = 0;
      wait_fabric(Cfg.limits.ni_timeout);
      foreach (corner_txns[i]) begin
        axi_txn t = corner_txns[i];
        if (t.done && !t.abandoned && t.resp == RespSlvErr && target_of(t.addr) == target
            && t.done_cycle >= window.first) ended++;
      end
      apb_read(RegCntTgt + 16'(4 * EventSlvErr), value);
      apb_read(RegCntIni + 16'(4 * EventSlvErr), count);
      value += count;
      $display("corner: %0d transactions to tile %0d ended SLVERR after endpoint reset %0d, CNT_TGT_SLVERR and CNT_INI_SLVERR rose by %0d",
               ended, target, pulse, value - slverr_base);
      if (value - slverr_base < 32'(ended)) begin
        test_error($sformatf("%0d transactions to tile %0d ended SLVERR after its endpoint reset and CNT_TGT_SLVERR and CNT_INI_SLVERR rose by %0d",
                             ended, target, value - slverr_base));
      end
      apb_read(RegIrqStatus, value);
      if (ended > 0 && (value & IrqSlvErr) == 0) begin
        test_error($sformatf("IRQ_STATUS %h without SLVERR after the endpoint reset", value));
      end
      if ((value & (IrqUe | IrqDead)) != 0) begin
        test_error($sformatf("IRQ_STATUS %h with a link fault after an endpoint reset", value));
      end
    end
    wait_fabric(400 + $urandom_range(400));
  end

  wait_fabric(1000);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  check_ready_in_reset = 1'b0;

  // New pieces to the target
  foreach (hot_tiles[i]) targets.push_back(target);
  if (endpoint) begin
    hot_tiles.push_back(target);
    targets.push_back((target + 1) % NumTiles);
  end
  corner_pieces(hot_tiles, targets, 'hC_0000, $sformatf("after the %ss", kind));

  // Transactions that no reset touched
  foreach (corner_txns[i]) begin
    axi_txn t = corner_txns[i];
    if (corner_lived_across(t, windows, endpoint ? target : -1)) continue;
    judged++;
    if (!t.done || t.abandoned || t.resp != RespOkay) begin
      failed++;
      if (failed <= 10) begin
        test_error($sformatf("%s handed over at cycle %0d, outside every %s, ended %s at %0d",
                             t.describe(), t.start_cycle, kind,
                             !t.done ? "never" : t.abandoned ? "abandoned" : resp_name(t.resp),
                             t.done_cycle));
      end
    end
  end
  $display("corner: %0d of %0d transactions lived outside every %s, %0d of them not OKAY", judged,
           corner_txns.size(), kind, failed);

  // The error manager starts again with a fabric reset, and clean traffic raises no error
  corner_show_counters($sformatf("after the %ss", kind));
  if (!endpoint) begin
    apb_read(RegUncorrTotal, value);
    if (value != 0) begin
      test_error($sformatf("UNCORR_TOTAL %0d after the last fabric reset, expected 0", value));
    end
    apb_read(RegIrqStatus, value);
    if (value != 0) begin
      test_error($sformatf("IRQ_STATUS %h after the last fabric reset, expected 0", value));
    end
  end
endtask

// RESPONSES THAT MATCH NO REQUEST UNDER TRAFFIC
// Five masters send random bursts to the target while the others send elsewhere. One silent
// master sends the target only requests of the other channel, on IDs 0 to 3, and never one
// of the channel under test. Three times, once two requests of the channel are open at the
// slave, the slave sends a B, or an R beat with RLAST, with ID {silent tile, n}. The slave
// holds its executions from just before until it has taken that response, so the requests it
// holds are still open. Each response must be counted once in CNT_TGT_UNEXPECTED_RSP and
// UNCORR_TOTAL and set IRQ_STATUS.SLAVE alone, and the first one must be the first-error
// record. Every transaction must end OKAY.
task automatic corner_stray(int target, bit read_beat);
  traffic_t all = corner_clean_traffic();
  traffic_t hot = corner_clean_traffic();
  traffic_t quiet = corner_clean_traffic();
  bit [NumTiles-1:0] hot_mask = '0;
  int silent;
  int strays = 0;
  axi_txn open_txns[$];
  logic [31:0] first_count;
  logic [31:0] count_base;
  logic [31:0] total_base;
  logic [31:0] value;
  logic error;
  longint since;
  string channel = read_beat ? "R beat" : "B";
  do silent = $urandom_range(NumTiles - 1);
  while (silent == target);
  for (int k = 0; k < 5; k++) begin
    int tile;
    do tile = $urandom_range(NumTiles - 1);
    while (tile == silent || hot_mask[tile]);
    hot_mask[tile] = 1'b1;
  end
  all.targets = ~(16'(1) << target);
  hot.targets = 16'(1) << target;
  quiet.targets = 16'(1) << target;
  quiet.write_pct = read_beat ? 100 : 0;
  quiet.max_open = 4;
  watchdog_limit = fabric_cycle + 40_000;
  random_knobs();
  slave_min_latency[target] = 5;
  slave_max_latency[target] = 30;
  slave_valid_pct[target] = 60;
  $display("corner: unexpected %s at tile %0d with IDs of silent tile %0d, hot masters %b", channel,
           target, silent, hot_mask);

  traffic_stop = 1'b0;
  since = fabric_cycle;
  fork
    corner_traffic(hot, hot_mask);
    corner_traffic(all, ~hot_mask & ~(16'(1) << silent));
    corner_traffic(quiet, 16'(1) << silent);
  join_none
  wait_fabric(400 + $urandom_range(200));
  clear_first_error();
  apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), first_count);

  for (int n = 0; n < 3; n++) begin
    int unsigned id = (silent << tmw_pkg::IdW) | n;
    longint sent;
    longint taken;
    longint deadline = fabric_cycle + 3000;
    int open;
    string what = $sformatf("unexpected %s %0d with ID %h at tile %0d", channel, n, id, target);
    // The slave holds its executions until two requests of the channel wait at it, so that
    // they are still open when it takes the unexpected response. The requests taken and not
    // yet executed are counted, whenever they were taken, because the 8 ID lanes of a
    // converter may let no new one through to a slave that executes nothing.
    slave_hold[target] = 1'b1;
    while (corner_slave_waiting(target, !read_beat) < 2 && fabric_cycle < deadline) begin
      @(posedge clk);
    end
    u_apb.write(RegIrqStatus, IrqEvery, error);
    apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), count_base);
    apb_read(RegUncorrTotal, total_base);

    sent = fabric_cycle;
    release_send_stray(target, read_beat, id);
    while (release_responses_taken(target, !read_beat, id, sent) == 0
           && fabric_cycle < sent + 3000) @(posedge clk);
    if (release_responses_taken(target, !read_beat, id, sent) == 0) begin
      test_error($sformatf("%s: not taken within 3000 cycles", what));
      slave_hold[target] = 1'b0;
      break;
    end
    strays++;
    open = corner_open_at_slave(target, !read_beat, since, strays);
    foreach (sb.outstanding[i]) begin
      if (sb.outstanding[i].target == target && sb.outstanding[i].t.issued
          && !sb.outstanding[i].t.done) open_txns.push_back(sb.outstanding[i].t);
    end
    slave_hold[target] = 1'b0;
    $display("%s: sent at cycle %0d, taken at %0d with %0d requests of its channel open at the slave and %0d transactions to it open",
             what, sent, fabric_cycle, open, open_to(target, 1'b1, 1'b0) + open_to(target, 1'b0, 1'b0));
    if (open < 1) test_error($sformatf("%s: no request of its channel open at the slave when it was taken", what));

    // Under traffic the response waits behind others in the crossing, so the count is polled
    taken = fabric_cycle;
    do apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), value);
    while (value == count_base && fabric_cycle < taken + 1000);
    $display("%s: CNT_TGT_UNEXPECTED_RSP %0d at cycle %0d", what, value, fabric_cycle);
    wait_fabric(10);
    apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), value);
    if (value != count_base + 1) begin
      test_error($sformatf("%s: CNT_TGT_UNEXPECTED_RSP went from %0d to %0d, expected one more",
                           what, count_base, value));
    end
    apb_read(RegUncorrTotal, value);
    if (value != total_base + 1) begin
      test_error($sformatf("%s: UNCORR_TOTAL went from %0d to %0d, expected one more", what,
                           total_base, value));
    end
    corner_show_counters(what);
    apb_read(RegIrqStatus, value);
    if ((value & IrqCauses) != IrqSlave) begin
      test_error($sformatf("%s: IRQ_STATUS %h, expected SLAVE alone", what, value));
    end
    if (!irq_fault) test_error($sformatf("%s: irq_fault_o low", what));
    if (n == 0) begin
      apb_read(RegErrFirst, value);
      if (!value[0] || value[9:8] != 2'd2 || int'(value[15:12]) != target
          || value[27:24] != 4'd10) begin
        test_error($sformatf("%s: ERR_FIRST %h, expected a record of the target NI of tile %0d with code 10",
                             what, value, target));
      end
      apb_read(RegErrFirstSeq, value);
      if (value[12:0] != 13'(id)) begin
        test_error($sformatf("%s: ERR_FIRST_SEQ %h, expected the ID %h", what, value, id));
      end
    end
    wait_fabric(200 + $urandom_range(200));
  end

  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  wait_fabric(20);
  apb_read(RegCntTgt + 16'(4 * EventUnexpectedRsp), value);
  if (value != first_count + 32'(strays)) begin
    test_error($sformatf("CNT_TGT_UNEXPECTED_RSP rose by %0d over %0d unexpected responses",
                         value - first_count, strays));
  end
  begin
    int failed = 0;
    foreach (corner_txns[i]) begin
      axi_txn t = corner_txns[i];
      if (t.done && !t.abandoned && t.resp == RespOkay) continue;
      failed++;
      if (failed <= 10) begin
        test_error($sformatf("%s ended %s, expected OKAY", t.describe(),
                             !t.done ? "never" : t.abandoned ? "abandoned" : resp_name(t.resp)));
      end
    end
    $display("corner: %0d transactions, %0d open to tile %0d when an unexpected response was taken, %0d not OKAY",
             corner_txns.size(), open_txns.size(), target, failed);
  end
endtask

task automatic test_corner();
  string name = "restore_router";
  string channel = "b";
  int target = 5;
  void'($value$plusargs("case=%s", name));
  void'($value$plusargs("channel=%s", channel));
  void'($value$plusargs("target=%d", target));
  case (name)
    "restore_router": corner_restore("router");
    "restore_two_links": corner_restore("two_links");
    "restore_beside_kill": corner_restore("beside_kill");
    "reset_fabric", "reset_ep", "stray": begin
      if (!(target inside {0, 4, 5})) begin
        test_error($sformatf("no slave hook for target %0d", target));
        return;
      end
      release_watch = 1'b1;
      if (name == "stray") corner_stray(target, channel == "r");
      else corner_reset(target, name == "reset_ep");
    end
    default: test_error($sformatf("unknown corner case %s", name));
  endcase
endtask
