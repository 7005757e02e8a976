// Scenarios of the mesh testbench, chosen with +test=<name>.

  // FAULTS
  // Sites follow the routing model: routers 0..15, then horizontal and vertical links.
  function automatic void link_ends(int site, output int a, output int b, output int dir);
    int link;
    if (site < NumRouters + NumHLinks) begin
      link = site - NumRouters;
      a = (link / (tmw_pkg::MeshX - 1)) * tmw_pkg::MeshX + link % (tmw_pkg::MeshX - 1);
      b = a + 1;
      dir = 1;
    end else begin
      link = site - NumRouters - NumHLinks;
      a = link;
      b = link + tmw_pkg::MeshX;
      dir = 0;
    end
  endfunction

  // Set the kill bits of a fault site in every router it concerns, all in one cycle
  function automatic void apply_kill(int site, bit value);
    int a, b, dir, n;
    if (site < NumRouters) begin
      ctrl[site].kill_router = value;
      for (int d = 0; d < NumDirs; d++) begin
        n = next_tile(site, d);
        if (n >= 0) ctrl[n].neighbor_killed[back_dir(d)] = value;
      end
    end else begin
      link_ends(site, a, b, dir);
      ctrl[a].kill_port[dir] = value;
      ctrl[b].kill_port[back_dir(dir)] = value;
    end
  endfunction

  // Does the old path of a packet use a router or link that the new map has lost
  function automatic bit path_hit(packet p, ref_dr_table_t old_dr, ref_fault_map_t new_map);
    ref_path_t path = walk(old_dr, p.src, p.dst, ref_alg_e'(p.alg));
    if (new_map.dead_router[p.src] || new_map.dead_router[p.dst]) return 1'b1;
    for (int i = 0; i < int'(path.hops); i++) begin
      if (!hop_alive(new_map, int'(path.router[i]), ref_port_e'(path.port[i]))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Kill the given sites in one cycle under whatever traffic runs, follow every register to
  // its new value and check the announcement against four cycles a hop
  // DR-8: the forward bundle from (1,1) to (2,1) stops at the word it carries now
  localparam int FrozenSite = NumRouters + 1 * (tmw_pkg::MeshX - 1) + 1;
  link_fwd_t frozen_word;
  bit        freeze_next = 1'b0;

  task automatic freeze_link();
    frozen_word = dut.fwd_east[1][1];
    force dut.fwd_east[1][1] = frozen_word;
  endtask

  task automatic announce(input int sites[$], output real worst_per_hop);
    ref_fault_map_t new_map = map_now;
    ref_dr_table_t  old_dr = dr_model;
    ref_dr_table_t  new_dr;
    int             first[NumTiles][NumDirs];
    int             kill_cycle;
    int             detect_worst = 0;
    int             changed = 0;
    int             hops, near;
    foreach (sites[i]) new_map = add_fault(new_map, sites[i]);
    new_dr = compute_dr(new_map);

    // Packets not yet done whose path the faults cut
    foreach (pkts[id]) begin
      if (!pkts[id].done && path_hit(pkts[id], old_dr, new_map)) pkts[id].may_be_cut = 1'b1;
      if (!pkts[id].done) pkts[id].strict = 1'b0;
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int d = 0; d < NumDirs; d++) first[t][d] = -1;
      if (new_dr[t] != old_dr[t]) changed++;
    end

    if (freeze_next) begin
      freeze_link();
      freeze_next = 1'b0;
    end else begin
      foreach (sites[i]) apply_kill(sites[i], 1'b1);
    end
    kill_cycle = cycle;  // the kill is taken at the end of this cycle
    map_now = new_map;
    dr_model = new_dr;
    $display("cycle %0d: killed %s, %0d routers change registers", kill_cycle, map_name(new_map), changed);

    // Follow every register that changes to its new value
    for (int k = 0; k < 80; k++) begin
      wait_cycles(1);
      for (int t = 0; t < NumTiles; t++) begin
        if (new_map.dead_router[t]) continue;
        for (int d = 0; d < NumDirs; d++) begin
          if (new_dr[t][d] == old_dr[t][d]) begin
            if (dr[t][d] != old_dr[t][d]) fail($sformatf("%s changed its %s register", tile_name(t), dir_name(d)));
            continue;
          end
          if (first[t][d] < 0 && dr[t][d] == new_dr[t][d]) first[t][d] = cycle;
          if (first[t][d] >= 0 && dr[t][d] != new_dr[t][d]) fail($sformatf("%s left its new %s register", tile_name(t), dir_name(d)));
        end
      end
    end

    // A register that falls to h is fed from the router h hops away, whose own register that
    // way fell to 0 when it saw the fault
    worst_per_hop = 0.0;
    for (int t = 0; t < NumTiles; t++) begin
      if (new_map.dead_router[t]) continue;
      for (int d = 0; d < NumDirs; d++) begin
        if (new_dr[t][d] == old_dr[t][d]) continue;
        if (first[t][d] < 0) begin
          fail($sformatf("%s never reached its new %s register", tile_name(t), dir_name(d)));
          continue;
        end
        hops = int'(new_dr[t][d]);
        if (hops == 0) begin
          if (first[t][d] - kill_cycle > detect_worst) detect_worst = first[t][d] - kill_cycle;
          continue;
        end
        near = t;
        for (int k = 0; k < hops; k++) near = next_tile(near, d);
        if (first[near][d] < 0) continue;
        if (real'(first[t][d] - first[near][d]) / real'(hops) > worst_per_hop) begin
          worst_per_hop = real'(first[t][d] - first[near][d]) / real'(hops);
        end
        if (first[t][d] - first[near][d] > HopCycles * hops) begin
          fail($sformatf("%s register %s, %0d hops from the fault, updated %0d cycles after %s (bound %0d)", tile_name(t),
                         dir_name(d), hops, first[t][d] - first[near][d], tile_name(near), HopCycles * hops));
        end
      end
    end
    $display("announcement: routers beside the fault updated at most %0d cycles after the fault, worst %.2f cycles a hop further out (requirement %0d)",
             detect_worst, worst_per_hop, HopCycles);
    check_dr_all("after the announcement");
  endtask

  // TRAFFIC
  task automatic uniform(int per_tile, int nflits = 0);
    for (int n = 0; n < per_tile; n++) begin
      for (int s = 0; s < NumTiles; s++) begin
        int d;
        if (map_now.dead_router[s]) continue;
        do d = $urandom_range(NumTiles - 1); while (d == s);
        send(s, d, 1'($urandom_range(1)), nflits);
      end
    end
  endtask

  // Every packet made from now on must follow the model exactly
  function automatic void strict_from_now();
    foreach (pkts[id]) pkts[id].strict = 1'b0;
    strict_mode = 1'b1;
  endfunction

  bit strict_mode = 1'b1;

  task automatic all_pairs(int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int s = 0; s < NumTiles; s++) begin
        for (int d = 0; d < NumTiles; d++) begin
          for (int a = 0; a < 2; a++) begin
            int id;
            make_packet(s, d, 1'(a), 0, id);
            if (id == 0) continue;
            pkts[id].strict = strict_mode;
            send_q[s][pkts[id].vc].push_back(id);
          end
        end
      end
    end
  endtask

  // Delivered pairs against the model, printed for the record
  function automatic void print_reach();
    int live = 0, both = 0;
    for (int s = 0; s < NumTiles; s++) begin
      for (int d = 0; d < NumTiles; d++) begin
        if (s == d || map_now.dead_router[s] || map_now.dead_router[d]) continue;
        live++;
        if (reachable(map_now, s, d, RefXy) || reachable(map_now, s, d, RefYx)) both++;
      end
    end
    $display("model: %0d of %0d live pairs reachable by either algorithm under %s", both, live, map_name(map_now));
  endfunction

  // SCENARIOS
  task automatic test_all2all();
    all_pairs(2);
    drain(40000);
  endtask

  // Four flows around the square (1,1) (2,1) (2,2) (1,2), each turning the way DR-1 names, with
  // more sources behind them, all at once on both message classes
  task automatic test_dr1();
    int flows[8][3] = '{'{5, 10, 0}, '{6, 9, 1}, '{10, 5, 0}, '{9, 6, 1},
                        '{4, 14, 0}, '{2, 8, 1}, '{11, 1, 0}, '{13, 7, 1}};
    int start;
    sink_delay_max = 2;
    for (int n = 0; n < 80; n++) begin
      foreach (flows[f]) send(flows[f][0], flows[f][1], 1'(flows[f][2]), MaxFlits);
    end
    start = cycle;
    drain(60000);
    $display("DR-1 square: %0d packets of %0d flits finished in %0d cycles", 80 * 8, MaxFlits, cycle - start);
  endtask

  // A link dies under full load
  task automatic test_kill_link();
    int  sites[$];
    real worst;
    int  site = NumRouters + $urandom_range(NumLinks - 1);
    uniform(80);
    wait_cycles(300);
    sites.push_back(site);
    announce(sites, worst);
    drain(40000);
    strict_from_now();
    print_reach();
    all_pairs(1);
    drain(40000);
  endtask

  // Two links of one row die in the same cycle
  task automatic test_two_faults();
    int  sites[$];
    real worst;
    int  row = $urandom_range(tmw_pkg::MeshY - 1);
    int  a = $urandom_range(1);
    sites.push_back(NumRouters + row * (tmw_pkg::MeshX - 1) + a);
    sites.push_back(NumRouters + row * (tmw_pkg::MeshX - 1) + 2);
    uniform(60);
    wait_cycles(200);
    announce(sites, worst);
    drain(40000);
    strict_from_now();
    print_reach();
    all_pairs(1);
    drain(40000);
  endtask

  // Restore with one fault still killed and one cleared
  task automatic test_restore();
    int  sites[$];
    real worst;
    int  kept = NumRouters + $urandom_range(NumLinks - 1);
    int  cleared;
    do cleared = NumRouters + $urandom_range(NumLinks - 1); while (cleared == kept);
    sites.push_back(kept);
    sites.push_back(cleared);
    uniform(40);
    wait_cycles(150);
    announce(sites, worst);
    drain(40000);

    apply_kill(cleared, 1'b0);
    wait_cycles(2);
    for (int t = 0; t < NumTiles; t++) ctrl[t].restore = 1'b1;
    wait_cycles(1);
    for (int t = 0; t < NumTiles; t++) ctrl[t].restore = 1'b0;
    map_now = map_of(kept, -1);
    dr_model = compute_dr(map_now);
    wait_cycles(4 * HopCycles * 3 + 10);
    check_dr_all("after the restore");
    for (int t = 1; t < NumTiles; t++) if (status[t].epoch != status[0].epoch) fail("epochs differ after the restore");
    if (status[0].epoch != 1'b1) fail("epoch did not flip at the restore");

    strict_from_now();
    print_reach();
    all_pairs(1);
    drain(40000);
  endtask

  // RESTORE UNDER LOAD
  // Every source is backlogged with 64-byte packets. A link is killed, its
  // kill is lowered 5 to 30 cycles later and the restore follows two cycles
  // after that, as the next APB transfer would give it. Both ends must take
  // the same decision at that pulse. Ends still dead are restored again once
  // the status shows both of them empty, which is when the register block
  // gives its pulse. Six links a run, the first (1,2)-(2,2).
  localparam int RestoreRounds = 6;
  localparam int RestoreWaitLimit = 4000;
  localparam int QuietCycles = 8 * int'(TmwCfgDefault.limits.hb_timeout);

  // Returns once the fault managers have acted on the pulse
  task automatic pulse_restore();
    for (int t = 0; t < NumTiles; t++) ctrl[t].restore = 1'b1;
    wait_cycles(1);
    for (int t = 0; t < NumTiles; t++) ctrl[t].restore = 1'b0;
    wait_cycles(1);
  endtask

  // A packet in flight when the link dies may be cut or drained, also when it
  // waited at its source with a first hop chosen under an older map. So may a
  // packet made before the registers have settled after the kill, or after a
  // restore that leaves the link dead, because a router that has not yet
  // seen the change still routes into the link. Every other packet must
  // arrive once and intact.
  localparam int SettleCycles = HopCycles * (tmw_pkg::MeshX - 1) + HopCycles;

  task automatic unsettled();
    int first = next_id;
    foreach (pkts[id]) if (!pkts[id].done) pkts[id].may_be_cut = 1'b1;
    fork
      begin
        wait_cycles(SettleCycles);
        for (int id = first; id < next_id; id++) if (pkts.exists(id)) pkts[id].may_be_cut = 1'b1;
      end
    join_none
  endtask

  task automatic kill_under_load(int site);
    unsettled();
    apply_kill(site, 1'b1);
    map_now = add_fault(map_now, site);
    dr_model = compute_dr(map_now);
  endtask

  task automatic test_restore_load();
    int sites[$];
    int a, b, dir, back;
    int died_before, waited, clear_delay;
    bit immediate;

    strict_mode = 1'b0;
    sites.push_back(NumRouters + 2 * (tmw_pkg::MeshX - 1) + 1);
    while (sites.size() < RestoreRounds) begin
      int site = NumRouters + $urandom_range(NumLinks - 1);
      bit again = 1'b0;
      foreach (sites[i]) if (sites[i] == site) again = 1'b1;
      if (!again) sites.push_back(site);
    end

    throughput_gen = 1'b1;
    fork
      offer(1.0);
    join_none
    wait_cycles(500);

    foreach (sites[k]) begin
      link_ends(sites[k], a, b, dir);
      back = back_dir(dir);
      died_before = ev_died_total;
      clear_delay = 5 + $urandom_range(25);

      kill_under_load(sites[k]);
      wait_cycles(clear_delay);
      apply_kill(sites[k], 1'b0);
      wait_cycles(2);
      immediate = !(status[a].vcs_empty[dir] && status[b].vcs_empty[back]);
      pulse_restore();
      if (status[a].dead[dir] || status[b].dead[back]) unsettled();
      if (status[a].dead[dir] != status[b].dead[back]) begin
        fail($sformatf("%s: after the restore %s %s is %s and %s %s is %s", site_name(sites[k]), tile_name(a),
                       dir_name(dir), status[a].dead[dir] ? "dead" : "alive", tile_name(b), dir_name(back),
                       status[b].dead[back] ? "dead" : "alive"));
      end

      waited = 0;
      while (status[a].dead[dir] && status[b].dead[back] && waited < RestoreWaitLimit) begin
        if (status[a].vcs_empty[dir] && status[b].vcs_empty[back]) begin
          wait_cycles(2);
          pulse_restore();
          if (status[a].dead[dir] || status[b].dead[back]) unsettled();
          if (status[a].dead[dir] != status[b].dead[back]) fail($sformatf("%s: the ends split at the second restore",
                                                                          site_name(sites[k])));
        end else begin
          wait_cycles(1);
          waited++;
        end
      end
      map_now = '0;
      dr_model = compute_dr(map_now);
      $display("cycle %0d: %s killed under load, cleared after %0d cycles, %s, both ends empty %0d cycles after the restore",
               cycle, site_name(sites[k]), clear_delay, immediate ? "VCs not yet empty at the restore" :
               "VCs empty at the restore", waited);

      // Registers settle after the restore, then no port may die again
      wait_cycles(4 * HopCycles);
      if (status[a].dead[dir] || status[b].dead[back]) begin
        fail($sformatf("%s still dead: %s reason %0d, %s reason %0d", site_name(sites[k]), tile_name(a),
                       status[a].reason[dir], tile_name(b), status[b].reason[back]));
      end
      wait_cycles(QuietCycles);
      for (int t = 0; t < NumTiles; t++) begin
        for (int d = 0; d < NumDirs; d++) begin
          if (status[t].dead[d] || status[t].reason[d] != DeadNone) begin
            fail($sformatf("%s port %s dead with reason %0d after the restore", tile_name(t), dir_name(d),
                           status[t].reason[d]));
          end
        end
      end
      check_dr_all($sformatf("after restoring %s", site_name(sites[k])));
      if (ev_died_total - died_before != 2) begin
        fail($sformatf("%s: %0d port deaths, the kill makes 2", site_name(sites[k]), ev_died_total - died_before));
      end
    end

    throughput_gen = 1'b0;
    wait_cycles(2);
    drain(40000);
    $display("restore under load: %0d links, %0d port deaths", sites.size(), ev_died_total);
  endtask

  // After one or two faults, links or routers, traffic follows the model for the new map
  task automatic test_reroute();
    int  sites[$];
    real worst;
    int  count = 1 + $urandom_range(1);
    for (int n = 0; n < count; n++) begin
      int site;
      bit again;
      do begin
        site = $urandom_range(NumFaults - 1);
        again = 1'b0;
        foreach (sites[i]) if (sites[i] == site) again = 1'b1;
      end while (again);
      sites.push_back(site);
    end
    uniform(40);
    wait_cycles(200);
    announce(sites, worst);
    drain(40000);
    strict_from_now();
    print_reach();
    all_pairs(1);
    drain(40000);
  endtask

  // A link frozen at a valid word under load: both ends must declare it dead at once
  task automatic test_freeze();
    int  sites[$];
    real worst;
    uniform(80);
    wait_cycles(300);
    sites.push_back(FrozenSite);
    freeze_next = 1'b1;
    announce(sites, worst);
    if (!status[6].dead[3] || status[6].reason[3] != DeadFatal) fail("(2,1) did not declare its frozen west port dead as fatal");
    if (!status[5].dead[1]) fail("(1,1) did not declare its east port dead");
    drain(40000);
    strict_from_now();
    all_pairs(1);
    drain(40000);
    release dut.fwd_east[1][1];
  endtask

  // SHORT PACKETS
  // One- and two-flit packets mixed with long ones on all four local VCs, every
  // source backlogged, with phases of a slow sink so that the buffers fill
  function automatic int short_mix_length();
    int pick = $urandom_range(99);
    if (pick < 35) return 1;
    if (pick < 65) return 2;
    if (pick < 75) return $urandom_range(3, MaxFlits - 1);
    return MaxFlits;
  endfunction

  task automatic test_short();
    int start;
    class1_xy = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      sink_delay_max = (phase % 2 == 1) ? 4 : 0;
      for (int n = 0; n < 100; n++) begin
        for (int s = 0; s < NumTiles; s++) begin
          int d;
          do d = $urandom_range(NumTiles - 1); while (d == s);
          send(s, d, 1'($urandom_range(1)), short_mix_length());
        end
      end
      start = cycle;
      while (queued() > 0 && cycle - start < 20000) wait_cycles(10);
      $display("phase %0d, sink delay up to %0d: %0d packets injected by cycle %0d", phase, sink_delay_max,
               next_id - 1, cycle);
    end
    drain(40000);
    class1_xy = 1'b0;
    sink_delay_max = 0;
  endtask

  // THROUGHPUT
  // Uniform random 64-byte packets (a head and four data flits). Sources keep
  // their queues at least some packets deep when backlogged, or make a packet
  // with the probability that gives the offered load. With +transactions each
  // load unit is a read or write of 64 bytes between two tiles, carried as at
  // the top level: a request of one flit (read) or five (write) on XY, the
  // algorithm of every destination without faults, and an answer of five or
  // one made by the target once the request has arrived. An initiator keeps
  // at most the configured outstanding reads and writes open, and only its
  // own requests count towards the depth of its queue.
  localparam int SourceDepth = 4;

  bit transactions = 1'b0;

  task automatic make_load(int s);
    int d;
    do d = $urandom_range(NumTiles - 1); while (d == s);
    if (!transactions) begin
      send(s, d, 1'($urandom_range(1)), MaxFlits);
    end else begin
      int id;
      bit write = 1'($urandom_range(1));
      int limit = write ? int'(TmwCfgDefault.limits.wr_outstanding) : int'(TmwCfgDefault.limits.rd_outstanding);
      if (outstanding[s][write] >= limit) return;
      make_packet(s, d, 1'b0, write ? MaxFlits : 1, id, 1'b0);
      if (id == 0) return;
      pkts[id].answer_flits = write ? 1 : MaxFlits;
      pkts[id].write = write;
      outstanding[s][write]++;
      send_q[s][pkts[id].vc].push_back(id);
    end
  endtask

  function automatic int queued_at(int s);
    int n = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (!transactions || int'(v) < int'(VcRsp0)) n += send_q[s][v].size();
    end
    return n;
  endfunction

  bit throughput_gen = 1'b0;

  task automatic offer(real offered);
    // A transaction carries six flits
    int threshold = int'(offered / (transactions ? 6.0 : real'(MaxFlits)) * 100000.0);
    while (throughput_gen) begin
      for (int s = 0; s < NumTiles; s++) begin
        bit make;
        make = (offered >= 1.0) ? queued_at(s) < SourceDepth : $urandom_range(99999) < threshold;
        if (make) make_load(s);
      end
      wait_cycles(1);
    end
  endtask

  task automatic measure(input real offered, input int warmup, input int window, output real accepted,
                         output int backlog);
    int start_flits;
    int start_completed;
    throughput_gen = 1'b1;
    fork
      offer(offered);
    join_none
    wait_cycles(warmup);
    start_flits = ejected_flits;
    start_completed = completed;
    probe_clear();
    probe_on = 1'b1;
    wait_cycles(window);
    probe_on = 1'b0;
    accepted = real'(ejected_flits - start_flits) / real'(NumTiles) / real'(window);
    probe_print(window);
    if (transactions) begin
      $display("completed transactions: %0d, %.3f flits per node per cycle at six flits each",
               completed - start_completed, real'(completed - start_completed) * 6.0 / real'(NumTiles) / real'(window));
    end
    backlog = queued();
    throughput_gen = 1'b0;
    wait_cycles(2);
    drain(40000);
  endtask

  localparam real ThroughputTarget = 0.5;

  task automatic test_throughput();
    real accepted;
    int  backlog;
    transactions = $test$plusargs("transactions");
    tile_port = transactions;
    class1_xy = $test$plusargs("class1_xy");
    $display("traffic: %s%s", transactions ? "64-byte reads and writes (1 + 5 flits), answers made on arrival" : "64-byte packets (5 flits)",
             class1_xy ? ", XY packets also on the class 1 VCs" : "");
    measure(ThroughputTarget, 1000, 4000, accepted, backlog);
    $display("offered %.3f flits per node per cycle: accepted %.3f, %0d packets still queued at the sources",
             ThroughputTarget, accepted, backlog);
    measure(1.0, 1000, 4000, accepted, backlog);
    $display("every source backlogged: accepted %.3f flits per node per cycle (requirement at least %.3f)",
             accepted, ThroughputTarget);
    if (accepted < ThroughputTarget) begin
      fail($sformatf("saturation throughput %.3f below %.3f flits per node per cycle", accepted, ThroughputTarget));
    end
  endtask

  task automatic run_test(string name);
    case (name)
      "all2all":     test_all2all();
      "dr1":         test_dr1();
      "kill_link":   test_kill_link();
      "two_faults":  test_two_faults();
      "restore":     test_restore();
      "restore_load": test_restore_load();
      "reroute":     test_reroute();
      "freeze":      test_freeze();
      "short":       test_short();
      "throughput":  test_throughput();
      default:       fail($sformatf("unknown test %s", name));
    endcase
  endtask
