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
  task automatic announce(input int sites[$], output real worst_per_hop);
    ref_fault_map_t new_map = map_now;
    ref_dr_table_t  old_dr = dr_model;
    ref_dr_table_t  new_dr;
    int             first[NumTiles];
    int             hops[NumTiles];
    int             kill_cycle;
    int             start = -1;
    int             changed = 0;
    foreach (sites[i]) new_map = add_fault(new_map, sites[i]);
    new_dr = compute_dr(new_map);

    // Packets not yet done whose path the faults cut
    foreach (pkts[id]) begin
      if (!pkts[id].done && path_hit(pkts[id], old_dr, new_map)) pkts[id].may_be_cut = 1'b1;
      if (!pkts[id].done) pkts[id].strict = 1'b0;
    end

    for (int t = 0; t < NumTiles; t++) begin
      // The farthest change of a router sets its bound
      first[t] = -1;
      hops[t] = 0;
      for (int d = 0; d < NumDirs; d++) begin
        if (new_dr[t][d] != old_dr[t][d] && int'(new_dr[t][d]) > hops[t]) hops[t] = int'(new_dr[t][d]);
      end
      if (new_dr[t] != old_dr[t]) changed++;
    end

    foreach (sites[i]) apply_kill(sites[i], 1'b1);
    kill_cycle = cycle;  // the kill is taken at the end of this cycle
    map_now = new_map;
    dr_model = new_dr;
    $display("cycle %0d: killed %s, %0d routers change registers", kill_cycle, map_name(new_map), changed);

    for (int k = 0; k < 80; k++) begin
      wait_cycles(1);
      for (int t = 0; t < NumTiles; t++) begin
        if (new_dr[t] == old_dr[t]) begin
          if (dr[t] != dr_set_t'(old_dr[t]) && !new_map.dead_router[t]) fail($sformatf("%s changed its registers", tile_name(t)));
          continue;
        end
        if (first[t] < 0 && dr[t] == dr_set_t'(new_dr[t])) first[t] = cycle;
        if (first[t] >= 0 && dr[t] != dr_set_t'(new_dr[t])) fail($sformatf("%s left its new registers", tile_name(t)));
      end
    end

    // Hop 0 is the router next to the fault, which learns of it from its own kill bit
    for (int t = 0; t < NumTiles; t++) begin
      if (new_dr[t] == old_dr[t] || new_map.dead_router[t]) continue;
      if (first[t] < 0) begin
        fail($sformatf("%s never reached its new registers", tile_name(t)));
        continue;
      end
      if (hops[t] == 0 && (start < 0 || first[t] < start)) start = first[t];
    end
    worst_per_hop = 0.0;
    for (int t = 0; t < NumTiles; t++) begin
      if (new_dr[t] == old_dr[t] || new_map.dead_router[t] || first[t] < 0 || hops[t] == 0) continue;
      if (real'(first[t] - start) / real'(hops[t]) > worst_per_hop) worst_per_hop = real'(first[t] - start) / real'(hops[t]);
      if (first[t] - start > HopCycles * hops[t]) begin
        fail($sformatf("%s, %0d hops from the fault, updated %0d cycles after the routers beside it (bound %0d)",
                       tile_name(t), hops[t], first[t] - start, HopCycles * hops[t]));
      end
    end
    $display("announcement: routers beside the fault updated %0d cycles after the kill, worst %.2f cycles a hop further out (requirement %0d)",
             start - kill_cycle, worst_per_hop, HopCycles);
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

  task automatic run_test(string name);
    case (name)
      "all2all":     test_all2all();
      "dr1":         test_dr1();
      "kill_link":   test_kill_link();
      "two_faults":  test_two_faults();
      "restore":     test_restore();
      "reroute":     test_reroute();
      default:       fail($sformatf("unknown test %s", name));
    endcase
  endtask
