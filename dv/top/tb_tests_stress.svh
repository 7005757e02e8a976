// STRESS UNDER COMBINED EVENTS
// Heavy random traffic from every tile while faults, restores and resets of several kinds hit
// the fabric in one run. Every transaction is checked by the scoreboard against the reference
// model: exactly one response, one allowed by the model for the fault state, correct read data,
// no write executed twice and the memory image of every slave at the end.

// Traffic of the stress tests, stopped by traffic_stop
function automatic traffic_t stress_traffic();
  traffic_t c = traffic_default();
  c.count = 1 << 30;
  c.max_open = 8;
  c.critical_pct = 25;
  c.max_len = 31;
  c.strobe_mix = 1'b1;
  return c;
endfunction

// SITES
function automatic int site_end(int site, int which);
  int link;
  if (site < NumRouters) return site;
  if (site < NumRouters + NumHLinks) begin
    link = site - NumRouters;
    return tile_of(link % (tmw_pkg::MeshX - 1) + which, link / (tmw_pkg::MeshX - 1));
  end
  link = site - NumRouters - NumHLinks;
  return link + which * tmw_pkg::MeshX;
endfunction

// A router site touches a link site when it is one of the link's two ends
function automatic bit sites_touch(int link_site, int router_site);
  return site_end(link_site, 0) == router_site || site_end(link_site, 1) == router_site;
endfunction

// Software kill bits, kept here so that one write changes one site
logic [31:0] stress_kill_h = '0;
logic [31:0] stress_kill_v = '0;
logic [31:0] stress_kill_router = '0;

task automatic kill_by_register(int site, bit on);
  if (site < NumRouters) begin
    stress_kill_router[site] = on;
    apb_write(RegRouterKill, stress_kill_router);
  end else if (site < NumRouters + NumHLinks) begin
    stress_kill_h[site-NumRouters] = on;
    apb_write(RegLinkKillH, stress_kill_h);
  end else begin
    stress_kill_v[site-NumRouters-NumHLinks] = on;
    apb_write(RegLinkKillV, stress_kill_v);
  end
endtask

// FAULT CHANGES
// The scoreboard judges each transaction over every fault state it lived under, so a piece
// cut in one state whose resend fails in a later one may end in SLVERR.
task automatic stress_fault_change(ref_fault_map_t map);
  sb.fault_change(map);
endtask

// Forces one more site dead in the link bundles and tells the scoreboard
task automatic force_site(int site, ref ref_fault_map_t map);
  map = add_fault(map, site);
  force_fault_map(map);
  stress_fault_change(map);
endtask

// The dead-port bits that the two ends of a site must show (N, E, S, W)
task automatic check_site_dead(string when, int site, bit dead);
  logic [31:0] status;
  int link;
  if (site < NumRouters) begin
    apb_read(router_reg(site, 0), status);
    if (status[4] != dead) begin
      test_error($sformatf("%s: router %0d status %h, ROUTER_DEAD %0d expected", when, site,
                           status, dead));
    end
    return;
  end
  for (int which = 0; which < 2; which++) begin
    int router = site_end(site, which);
    int port = (site < NumRouters + NumHLinks) ? (which == 0 ? 1 : 3) : (which == 0 ? 0 : 2);
    apb_read(router_reg(router, 0), status);
    if (status[port] != dead) begin
      test_error($sformatf("%s: router %0d status %h, port %0d of %s %s", when, router, status,
                           port, site_name(site), dead ? "alive" : "dead"));
    end
  end
endtask

// Lowered kills are cleared by restores until no router shows a dead port, at most three
task automatic restore_until_alive(string when, ref_fault_map_t map);
  int attempts = 0;
  bit alive;
  logic [31:0] status;
  do begin
    stress_fault_change(map);
    apb_write(RegRestore, 32'h1);
    attempts++;
    wait_fabric(60);
    alive = 1'b1;
    for (int r = 0; r < NumTiles; r++) begin
      apb_read(router_reg(r, 0), status);
      if (status[4:0] != '0 && !map.dead_router[r]) alive = 1'b0;
    end
  end while (!alive && attempts < 3);
  $display("%s: alive again after %0d restores at cycle %0d", when, attempts, fabric_cycle);
  if (!alive) test_error($sformatf("%s: dead ports remain after %0d restores", when, attempts));
endtask

function automatic int open_to(int target, bit write, bit critical_only);
  int count = 0;
  foreach (sb.outstanding[i]) begin
    axi_txn t = sb.outstanding[i].t;
    if (sb.outstanding[i].target != target || !t.issued || t.done) continue;
    if (t.write != write || critical_only && !t.user) continue;
    count++;
  end
  return count;
endfunction

function automatic int open_issued();
  int count = 0;
  foreach (sb.outstanding[i]) if (sb.outstanding[i].t.issued) count++;
  return count;
endfunction

// A write and its read-back of one piece from every live master to three targets drawn from
// the seed, each of which must end OKAY where the model delivers the pair
task automatic stress_pairs(ref_fault_map_t map);
  axi_txn writes[$];
  axi_txn reads[$];
  int checked = 0;
  for (int src = 0; src < NumTiles; src++) begin
    for (int k = 0; k < 3; k++) begin
      int unsigned bus = ini_bytes(src);
      int dst = (src + 1 + $urandom_range(NumTiles - 2)) % NumTiles;
      axi_txn w;
      if (!live_pair(map, src, dst)) continue;
      w = make_txn(src, 1'b1, private_base(src, dst) + addr_t'('h2800 + 64 * k),
                   PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 6);
      issue(w);
      writes.push_back(w);
    end
  end
  foreach (writes[i]) wait_txn(writes[i]);
  wait_fabric(2);
  foreach (writes[i]) begin
    axi_txn r = make_txn(writes[i].tile, 1'b0, writes[i].addr, writes[i].len, writes[i].size,
                         BurstIncr, 6);
    issue(r);
    reads.push_back(r);
  end
  foreach (reads[i]) wait_txn(reads[i]);
  foreach (writes[i]) begin
    int dst = target_of(writes[i].addr);
    axi_txn pair[2] = '{writes[i], reads[i]};
    foreach (pair[k]) begin
      if (sb.fabric.piece_outcome(pair[k].tile, dst, pair[k].write, 1'b0) != 2'b01) continue;
      checked++;
      if (pair[k].resp != RespOkay) begin
        test_error($sformatf("%s after the traffic: %s, the model delivers it", pair[k].describe(),
                             resp_name(pair[k].resp)));
      end
    end
  end
  $display("stress: %0d of %0d final accesses delivered by the model, checked OKAY", checked,
           2 * writes.size());
endtask

// KILL, RESTORE, KILL ELSEWHERE
// A link drawn from the seed is killed by software while a packet crosses it, its kill is
// lowered and restored under traffic, and then a second site away from it is killed while a
// packet crosses one of its links: a router, or with +second=link another link. The dead ports
// and domain registers must follow the model at each step, packets must cross the restored
// link again, and after the drain the final accesses of every master must be delivered where
// the model gives a path. With +rounds=N the second site is restored too and the sequence
// runs again on new sites, N times in all.
function automatic int draw_second(string second, int link_site);
  int site;
  if (second == "link") begin
    do site = NumRouters + $urandom_range(NumLinks - 1);
    while (site == link_site);
  end else begin
    do site = $urandom_range(NumRouters - 1);
    while (sites_touch(link_site, site));
  end
  return site;
endfunction

task automatic stress_kill_restore();
  traffic_t c = stress_traffic();
  int link_site = NumRouters + $urandom_range(NumLinks - 1);
  int second_site;
  int rounds = 1;
  string second = "router";
  ref_fault_map_t map = '0;
  bit busy;
  void'($value$plusargs("second=%s", second));
  void'($value$plusargs("rounds=%d", rounds));
  second_site = draw_second(second, link_site);
  watchdog_limit = fabric_cycle + 40_000 * longint'(rounds);
  sb.settle_cycles = 300;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(150 + $urandom_range(100));

  for (int round = 0; round < rounds; round++) begin
    if (round > 0) begin
      link_site = NumRouters + $urandom_range(NumLinks - 1);
      second_site = draw_second(second, link_site);
    end

    // Link kill under a packet
    wait_site_busy(link_site, -1, 400, busy);
    if (!busy) test_error($sformatf("no packet crossed %s within 400 cycles", site_name(link_site)));
    $display("stress: %s killed at cycle %0d with %0d transactions open", site_name(link_site),
             fabric_cycle, open_issued());
    kill_by_register(link_site, 1'b1);
    map = map_of(link_site, -1);
    stress_fault_change(map);
    wait_fabric(120);
    check_site_dead("after the link kill", link_site, 1'b1);
    check_domains("after the link kill", compute_dr(map));
    wait_fabric(100 + $urandom_range(100));

    // Restore of the same link
    kill_by_register(link_site, 1'b0);
    map = '0;
    restore_until_alive("stress: link", map);
    check_site_dead("after the restore", link_site, 1'b0);
    check_domains("after the restore", compute_dr(map));
    wait_site_busy(link_site, -1, 600, busy);
    if (!busy) test_error($sformatf("no packet crossed %s within 600 cycles of its restore",
                                    site_name(link_site)));
    wait_fabric(50 + $urandom_range(100));

    // Second kill elsewhere under a packet
    wait_site_busy(second_site, -1, 400, busy);
    if (!busy) test_error($sformatf("no packet crossed %s within 400 cycles", site_name(second_site)));
    $display("stress: %s killed at cycle %0d with %0d transactions open", site_name(second_site),
             fabric_cycle, open_issued());
    kill_by_register(second_site, 1'b1);
    map = map_of(second_site, -1);
    stress_fault_change(map);
    wait_fabric(120);
    check_site_dead("after the second kill", second_site, 1'b1);
    check_domains("after the second kill", compute_dr(map), second_site < NumRouters ? second_site : -1);
    wait_fabric(200);
    if (round == rounds - 1) break;

    // Restore of the second site. Transactions that start before every port shows alive may
    // end either way, as in top_restore_router.
    kill_by_register(second_site, 1'b0);
    map = '0;
    sb.restore_allow = 1'b1;
    restore_until_alive("stress: second site", map);
    sb.restore_allow = 1'b0;
    check_domains("after the second restore", compute_dr(map));
    wait_fabric(100 + $urandom_range(100));
  end
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  stress_pairs(map);
  drain(5000);
endtask

// ENDPOINT RESET UNDER CRITICAL WRITES
// Six masters send critical traffic, mostly writes, to tile 6 while the other tiles run random
// traffic. A link on the Extended-XY path of tiles 0 and 1 toward tile 6 dies (+link=none keeps
// it alive), and while the resends are under way the endpoint domain of tile 6 is reset with
// critical writes of several masters in flight. Afterwards every critical master writes and
// reads back one piece, which must end OKAY wherever the model gives a path.
//
// Tile 6 cannot keep up with this load, and the requests queued for it block the request VCs
// of rows 1 and 2 and of column 0, so a copy to another target can wait there for most of a
// lifetime. The scoreboard therefore lets one attempt of each piece fail once the transaction
// has been open for the lifetime less the answer allowance. With the link alive, no
// transaction may gain SLVERR that way.

// Reference verdicts of the hold judgement for a read from tile 10 to tile 0. Its Extended-XY
// path (west along row 2, then down column 0) avoids link (1,0)-(2,0), and its Extended-YX path
// (down column 2, then west along row 0) crosses it.
task automatic check_hold_case(string what, int link_site, bit dead, bit held,
                               logic [3:0] expected);
  ref_fabric state = new();
  ref_fabric states[$];
  axi_txn t = new();
  logic [3:0] seen;
  t.tile = 10;
  t.write = 1'b0;
  t.addr = target_base(0) + addr_t'('h100);
  t.size = 3;
  t.burst = BurstIncr;
  if (dead) state.set_map(map_of(link_site, -1));
  states.push_back(state);
  seen = expected_resp_seq(states, t, 1'b0, 1'b0, held);
  if (seen != expected) begin
    test_error($sformatf("hold judgement, %s: %s allowed, %s expected", what, allowed_text(seen),
                         allowed_text(expected)));
  end
endtask

task automatic check_hold_rule(int link_site);
  check_hold_case("fault-free, open briefly", link_site, 1'b0, 1'b0, AllowOkay);
  check_hold_case("fault-free, held", link_site, 1'b0, 1'b1, AllowOkay);
  check_hold_case("Extended-YX cut, open briefly", link_site, 1'b1, 1'b0, AllowOkay);
  check_hold_case("Extended-YX cut, held", link_site, 1'b1, 1'b1, AllowOkay | AllowSlvErr);
endtask

task automatic stress_ep_reset_critical();
  traffic_t c = stress_traffic();
  traffic_t hot = stress_traffic();
  int target = 6;
  int masters[6] = '{0, 1, 3, 9, 12, 15};
  bit [NumTiles-1:0] critical_mask = '0;
  int link_site = NumRouters + 1;  // (1,0)-(2,0)
  string link = "";
  bit keep_link;
  ref_fault_map_t map = '0;
  axi_txn after[$];
  bit busy;
  int in_flight;
  int sources;
  void'($value$plusargs("link=%s", link));
  keep_link = link == "none";
  foreach (masters[i]) critical_mask[masters[i]] = 1'b1;
  hot.targets = 16'(1) << target;
  hot.critical_pct = 100;
  hot.write_pct = 80;
  hot.error_pct = 0;
  hot.unmapped_pct = 0;
  hot.shared_pct = 0;
  watchdog_limit = fabric_cycle + 40_000;
  sb.settle_cycles = 300;
  sb.hold_after = longint'(Cfg.limits.ni_timeout) - longint'(Cfg.limits.answer_allowance);
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, ~critical_mask);
    random_all(hot, critical_mask);
  join_none
  wait_fabric(300 + $urandom_range(200));

  wait_site_busy(link_site, -1, 400, busy);
  if (keep_link) begin
    $display("stress: %s stays alive", site_name(link_site));
  end else begin
    $display("stress: %s dies at cycle %0d", site_name(link_site), fabric_cycle);
    force_site(link_site, map);
  end
  wait_fabric(20 + $urandom_range(60));

  // Critical writes of several masters must be on their way to the target
  in_flight = open_to(target, 1'b1, 1'b1);
  sources = 0;
  foreach (masters[i]) begin
    foreach (sb.outstanding[k]) begin
      axi_txn t = sb.outstanding[k].t;
      if (t.tile == masters[i] && t.write && t.user && t.issued && !t.done
          && sb.outstanding[k].target == target) begin
        sources++;
        break;
      end
    end
  end
  $display("stress: endpoint reset of tile %0d at cycle %0d, %0d critical writes from %0d masters in flight",
           target, fabric_cycle, in_flight, sources);
  if (sources < 2) test_error($sformatf("critical writes of only %0d masters in flight at the reset",
                                        sources));
  check_ready_in_reset = 1'b1;
  ep_reset_pulse(target, 20 + $urandom_range(20));
  check_ready_in_reset = 1'b0;
  wait_fabric(600);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);

  // One critical piece from every critical master, then its read-back
  foreach (masters[i]) begin
    int unsigned bus = ini_bytes(masters[i]);
    axi_txn t = make_txn(masters[i], 1'b1, private_base(masters[i], target) + addr_t'('h3000),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, 5);
    t.user = 1'b1;
    after.push_back(t);
  end
  foreach (after[i]) issue(after[i]);
  foreach (after[i]) wait_txn(after[i]);
  foreach (masters[i]) begin
    axi_txn t = make_txn(masters[i], 1'b0, after[i].addr, after[i].len, after[i].size, BurstIncr, 5);
    t.user = 1'b1;
    after.push_back(t);
  end
  for (int i = $size(masters); i < after.size(); i++) issue(after[i]);
  foreach (after[i]) begin
    wait_txn(after[i]);
    if (sb.fabric.piece_outcome(after[i].tile, target, after[i].write, 1'b1) == 2'b01
        && after[i].resp != RespOkay) begin
      test_error($sformatf("%s after the endpoint reset of its target: %s", after[i].describe(),
                           resp_name(after[i].resp)));
    end
  end
  drain(5000);
  check_hold_rule(link_site);
  $display("stress: %0d transactions open past %0d cycles, %0d given SLVERR by the hold judgement, %0d responses judged by it",
           sb.held_open, sb.hold_after, sb.held_widened, sb.held_judged);
  if (keep_link) begin
    if (sb.held_open == 0) test_error("no transaction stayed open long enough to be judged as held");
    if (sb.held_widened != 0) begin
      test_error($sformatf("with every link alive the hold judgement allowed SLVERR for %0d transactions",
                           sb.held_widened));
    end
  end
endtask

// EXCLUSIVE PAIRS RACING WITH FAULTS
// Every master runs two exclusive threads (IDs 4 and 5) on its own locations in every target,
// beside random traffic on IDs 0 to 3. A thread reads exclusively, sometimes lets another ID
// of its master write the location first, writes exclusively and reads the location back. A
// link dies under a packet and another link (+second=router: a router) is killed by software
// later, both with pairs open. A spoiled
// reservation must never end EXOKAY, and the scoreboard holds every other outcome to its
// exclusive monitor model and the fault map.
int excl_done = 0;
int excl_okay = 0;
int excl_spoiled = 0;
int excl_skipped = 0;

function automatic addr_t excl_addr(int tile, int target, int id);
  return private_base(tile, target) + addr_t'('h8000) + addr_t'((id - 4) * 'h400)
      + addr_t'(64 * $urandom_range(15));
endfunction

// The scoreboard updates its exclusive monitor model when it takes a response, at the next
// fabric edge. The next access of a pair waits for that, so that the model is up to date
// when the access is handed over.
task automatic wait_step(axi_txn t);
  wait_txn(t);
  wait_fabric(2);
endtask

task automatic excl_thread(int tile, int id);
  int unsigned size = 3;
  while (!traffic_stop) begin
    int target = $urandom_range(NumTiles - 1);
    int unsigned len = $urandom_range(1);
    addr_t addr = aligned(excl_addr(tile, target, id), size + len);
    bit critical = roll(30);
    bit spoil = roll(25);
    axi_txn read;
    axi_txn write;
    axi_txn check;
    int tries = 0;
    logic [1:0] outcome = sb.fabric.piece_outcome(tile, target, 1'b0, critical);

    // Software leaves targets that the fault state does not reach, so a thread does not spend
    // two timeouts on every step of a pair that cannot succeed
    if (!outcome[0]) begin
      wait_fabric(20);
      continue;
    end

    // Exclusive read, tried again until the reservation is taken
    do begin
      read = make_txn(tile, 1'b0, addr, len, size, BurstIncr, id);
      read.lock = 1'b1;
      read.user = critical;
      issue(read);
      wait_step(read);
      tries++;
    end while (read.resp != RespExOkay && tries < 2);
    if (read.resp != RespExOkay) begin
      excl_skipped++;
      continue;
    end

    // Another ID of the master writes the location
    if (spoil) begin
      axi_txn other = make_txn(tile, 1'b1, addr, 0, size, BurstIncr, id + 2);
      issue(other);
      wait_step(other);
      if (other.resp != RespOkay) begin
        excl_skipped++;
        continue;
      end
    end

    write = make_txn(tile, 1'b1, addr, len, size, BurstIncr, id);
    write.lock = 1'b1;
    write.user = critical;
    issue(write);
    wait_step(write);
    excl_done++;
    if (write.resp == RespExOkay) excl_okay++;
    if (spoil) begin
      excl_spoiled++;
      if (write.resp == RespExOkay) begin
        test_error($sformatf("%s ended EXOKAY after another ID wrote its location",
                             write.describe()));
      end
    end

    check = make_txn(tile, 1'b0, addr, len, size, BurstIncr, id);
    issue(check);
    wait_step(check);
  end
endtask

task automatic stress_excl_fault();
  traffic_t c = stress_traffic();
  int link_site = NumRouters + $urandom_range(NumLinks - 1);
  int second_site;
  string second = "link";
  ref_fault_map_t map = '0;
  bit busy;
  int pairs_open;
  void'($value$plusargs("second=%s", second));
  second_site = draw_second(second, link_site);
  c.max_open = 6;
  watchdog_limit = fabric_cycle + 40_000;
  sb.settle_cycles = 300;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  for (int tile = 0; tile < NumTiles; tile++) begin
    for (int id = 4; id < 6; id++) begin
      automatic int m = tile;
      automatic int i = id;
      fork
        excl_thread(m, i);
      join_none
    end
  end
  wait_fabric(300 + $urandom_range(200));

  wait_site_busy(link_site, -1, 400, busy);
  pairs_open = 0;
  foreach (sb.outstanding[i]) if (sb.outstanding[i].t.lock) pairs_open++;
  $display("stress: %s dies at cycle %0d with %0d exclusive accesses open", site_name(link_site),
           fabric_cycle, pairs_open);
  if (pairs_open == 0) test_error("no exclusive access open when the link died");
  force_site(link_site, map);
  wait_fabric(400 + $urandom_range(200));

  pairs_open = 0;
  foreach (sb.outstanding[i]) if (sb.outstanding[i].t.lock) pairs_open++;
  $display("stress: %s killed at cycle %0d with %0d exclusive accesses open",
           site_name(second_site), fabric_cycle, pairs_open);
  kill_by_register(second_site, 1'b1);
  map = add_fault(map, second_site);
  stress_fault_change(map);
  wait_fabric(600);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  $display("stress: %0d exclusive writes, %0d EXOKAY, %0d after a spoiling write, %0d pairs given up",
           excl_done, excl_okay, excl_spoiled, excl_skipped);
  if (excl_okay == 0 || excl_spoiled == 0) test_error("no exclusive write succeeded or none was spoiled");
endtask

// ONE HOT TARGET
// Every master sends all its traffic to tile 5 (+target), whose slave is slow to accept and
// slow to answer, while the masters also hold back their B and R ready. The link east of the
// target (west on the east edge) dies under a packet with the backlog built up, and the
// traffic goes on for 1200 cycles (+cycles).
// A slave as slow as this one queues requests for more than a timeout once the backlog has
// built up. A timed-out piece is resent on the other algorithm, which may fail at once under the
// fault map, and a piece ends in SLVERR after its second timeout in any case. A transaction
// open for one timeout may therefore end in SLVERR when some attempt fails for its pair, and
// one open for two timeouts always may.
axi_txn hot_overdue[$];
bit hot_watch = 1'b0;

task automatic watch_overdue();
  longint timeout = longint'(Cfg.limits.ni_timeout);
  while (hot_watch) begin
    @(posedge clk);
    foreach (sb.outstanding[i]) begin
      sb_entry e = sb.outstanding[i];
      longint age = fabric_cycle - e.t.request_cycle;
      if (!e.t.issued || e.t.done || e.allowed[RespSlvErr] || e.target < 0) continue;
      if (age < timeout) continue;
      if (age < 2 * timeout && sb.fabric.attempt_ok(e.t.tile, e.target, RefXy)
          && sb.fabric.attempt_ok(e.t.tile, e.target, RefYx)) continue;
      e.allowed |= AllowSlvErr;
      hot_overdue.push_back(e.t);
    end
  end
endtask

task automatic stress_hot_target();
  traffic_t c = stress_traffic();
  int target = 5;
  int link_site;
  int cycles = 1200;
  ref_fault_map_t map = '0;
  bit busy;
  int queued;
  void'($value$plusargs("target=%d", target));
  void'($value$plusargs("cycles=%d", cycles));
  link_site = NumRouters + y_of(target) * (tmw_pkg::MeshX - 1) + x_of(target)
      - (x_of(target) == tmw_pkg::MeshX - 1 ? 1 : 0);
  c.targets = 16'(1) << target;
  c.max_open = 4;
  watchdog_limit = fabric_cycle + 40_000 + longint'(cycles);
  sb.settle_cycles = 300;
  random_knobs();
  slave_ready_pct[target] = 35;
  slave_valid_pct[target] = 50;
  slave_min_latency[target] = 20;
  slave_max_latency[target] = 60;
  traffic_stop = 1'b0;
  hot_watch = 1'b1;
  fork
    random_all(c, '1);
    watch_overdue();
  join_none
  wait_fabric(500 + $urandom_range(200));

  wait_site_busy(link_site, -1, 400, busy);
  if (!busy) test_error($sformatf("no packet crossed %s within 400 cycles", site_name(link_site)));
  queued = open_issued();
  $display("stress: %s dies at cycle %0d with %0d transactions open at tile %0d",
           site_name(link_site), fabric_cycle, queued, target);
  force_site(link_site, map);
  wait_fabric(cycles);
  traffic_stop = 1'b1;
  drain(20_000);
  hot_watch = 1'b0;
  wait fork;
  begin
    int failed = 0;
    foreach (hot_overdue[i]) begin
      axi_txn t = hot_overdue[i];
      int dst = target_of(t.addr);
      if (t.resp != RespSlvErr || slave_error(t.addr)) continue;
      failed++;
      $display("stress: %s ended in a fabric SLVERR %0d cycles after its request; under the fault map Extended-XY %s and Extended-YX %s its pair",
               t.describe(), t.done_cycle - t.request_cycle,
               sb.fabric.attempt_ok(t.tile, dst, RefXy) ? "serves" : "fails",
               sb.fabric.attempt_ok(t.tile, dst, RefYx) ? "serves" : "fails");
    end
    $display("stress: tile %0d executed %0d requests, %0d transactions overdue, %0d of them ended in a fabric SLVERR",
             target, sb.executions_seen, hot_overdue.size(), failed);
  end
endtask

// FABRIC RESET WITH A DEAD LINK
// A link drawn from the seed is forced dead under traffic and stays dead. Two fabric resets
// (+resets) follow, each with reads presented in its last cycle. After each reset the routers
// must find the dead link again and reach the model's domain registers, the reads must end as
// the model allows, and after the drain the final accesses of every master must be delivered
// where the model gives a path.
task automatic stress_reset_dead_link();
  traffic_t c = stress_traffic();
  int link_site = NumRouters + $urandom_range(NumLinks - 1);
  ref_fault_map_t map = '0;
  axi_txn first[4];
  bit busy;
  int resets = 2;
  void'($value$plusargs("resets=%d", resets));
  c.error_pct = 0;
  watchdog_limit = fabric_cycle + 20_000 + 10_000 * longint'(resets);
  sb.settle_cycles = 300;
  random_knobs();
  traffic_stop = 1'b0;
  fork
    random_all(c, '1);
  join_none
  wait_fabric(200 + $urandom_range(200));

  wait_site_busy(link_site, -1, 400, busy);
  $display("stress: %s dies at cycle %0d", site_name(link_site), fabric_cycle);
  force_site(link_site, map);
  wait_fabric(200);
  check_site_dead("after the link died", link_site, 1'b1);

  for (int pulse = 0; pulse < resets; pulse++) begin
    wait_fabric(300 + $urandom_range(300));
    $display("stress: fabric reset %0d at cycle %0d with %0d transactions open", pulse,
             fabric_cycle, open_issued());
    fabric_reset_pulse_first(10 + $urandom_range(20), pulse % 4, first);
    wait_fabric(200);
    check_site_dead($sformatf("after fabric reset %0d", pulse), link_site, 1'b1);
    check_domains($sformatf("after fabric reset %0d", pulse), compute_dr(map));
    foreach (first[i]) begin
      int target = target_of(first[i].addr);
      wait_txn(first[i]);
      if (sb.fabric.piece_outcome(first[i].tile, target, 1'b0, 1'b0) == 2'b01
          && first[i].resp != RespOkay) begin
        test_error($sformatf("%s presented as the reset ended: %s", first[i].describe(),
                             resp_name(first[i].resp)));
      end
    end
  end
  wait_fabric(300);
  traffic_stop = 1'b1;
  wait fork;
  drain(20_000);
  stress_pairs(map);
  drain(5000);
endtask

// READS LEFT IN THE MESH BY A KILLED ROUTER
// Tile 2 reads eight pieces from tile 12, whose slave takes no address, so the requests wait at
// the target port and in the mesh. Router 2 is then killed by software. Every read must end in
// exactly one SLVERR, because its router is dead. Then the slave takes addresses again, and
// the scoreboard sees whatever the target port still presents.
task automatic stress_late_read();
  int source = 2;
  int target = 12;
  int unsigned bus = ini_bytes(source);
  axi_txn reads[$];
  watchdog_limit = fabric_cycle + 20_000;
  slave_ready_pct[target] = 0;
  for (int i = 0; i < 8; i++) begin
    axi_txn t = make_txn(source, 1'b0, private_base(source, target) + addr_t'(64 * i),
                         PieceBytes / bus - 1, log2_bytes(bus), BurstIncr, i % 4);
    issue(t);
    reads.push_back(t);
  end
  wait_fabric(300);
  $display("stress: router %0d killed at cycle %0d with %0d reads open", source, fabric_cycle,
           open_to(target, 1'b0, 1'b0));
  kill_by_register(source, 1'b1);
  stress_fault_change(map_of(source, -1));
  foreach (reads[i]) begin
    wait_txn(reads[i]);
    if (reads[i].resp != RespSlvErr) begin
      test_error($sformatf("%s ended %s after its router was killed", reads[i].describe(),
                           resp_name(reads[i].resp)));
    end
  end
  $display("stress: every read answered by cycle %0d, slave of tile %0d ready again", fabric_cycle,
           target);
  slave_ready_pct[target] = 100;
  wait_fabric(600);
  $display("stress: %0d reads of tile %0d taken at tile %0d in all", slave_ar_taken[target][source],
           source, target);
  drain(5000);
endtask

task automatic test_stress();
  string name;
  void'($value$plusargs("case=%s", name));
  case (name)
    "kill_restore": stress_kill_restore();
    "ep_reset_critical": stress_ep_reset_critical();
    "excl_fault": stress_excl_fault();
    "hot_target": stress_hot_target();
    "reset_dead_link": stress_reset_dead_link();
    "late_read": stress_late_read();
    "ep_reset_same_id": probe_ep_reset_same_id();
    default: test_error({"unknown stress case ", name});
  endcase
endtask
