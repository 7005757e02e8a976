// Routing and protocol model over the maps of the fault sweep: live pairs each map delivers.
module tb_route_sweep;
  import tmw_ref_route_pkg::*;
  import tmw_ref_noc_pkg::*;

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("tb_route_sweep: %s", msg);
  endfunction

  typedef struct {
    int maps;
    int live;
    int by_xy;
    int by_yx;
    int by_either;
    int by_early;  // by either algorithm whatever class the early switch takes
    int by_protocol;
  } tally_t;

  tally_t tally[2];  // single, double

  // A pair counts for an algorithm when a packet from the source reaches the destination on
  // it, as in the channel dependency test. The protocol figure is the one the top-level sweep
  // checks: a non-critical write and its read-back that the end-to-end protocol must deliver
  // under the map, with the responses on their own algorithms.
  task automatic run_map(int n);
    ref_sweep_t entry = sweep_entry(n);
    ref_fault_map_t map = sweep_map(n);
    ref_fabric fabric = new();
    int kind = (n < SweepSingles) ? 0 : 1;
    int live = 0;
    int by_alg[2] = '{0, 0};
    int by_either = 0;
    int by_early = 0;
    int by_protocol = 0;
    ref_dr_table_t dr_table = compute_dr(map);
    fabric.set_map(map);
    for (int src = 0; src < NumRouters; src++) begin
      for (int dst = 0; dst < NumRouters; dst++) begin
        bit delivered[2];
        bit delivered_early[2];
        bit write_ok;
        bit read_ok;
        if (src == dst || map.dead_router[src] || map.dead_router[dst]) continue;
        live++;
        for (int alg = 0; alg < 2; alg++) begin
          delivered[alg] = fabric.reach(src, dst, ref_alg_e'(alg));
          if (delivered[alg]) by_alg[alg]++;
        end
        if (delivered[0] || delivered[1]) by_either++;
        for (int alg = 0; alg < 2; alg++) begin
          delivered_early[alg] = delivered_any_class(dr_table, src, dst, ref_alg_e'(alg),
                                                     EarlyRule);
          if (delivered_early[alg] != delivered[alg]) begin
            fail($sformatf("map %0d (%s): %s %s to %s %s with the early switch, %s without", n,
                           map_name(map), alg_name(ref_alg_e'(alg)), tile_name(src),
                           tile_name(dst), delivered_early[alg] ? "delivered" : "lost",
                           delivered[alg] ? "delivered" : "lost"));
          end
        end
        if (delivered_early[0] || delivered_early[1]) by_early++;
        write_ok = fabric.piece_outcome(src, dst, 1'b1, 1'b0) == 2'b01;
        read_ok = fabric.piece_outcome(src, dst, 1'b0, 1'b0) == 2'b01;
        if (write_ok && read_ok) by_protocol++;
        if (write_ok && !delivered[0] && !delivered[1]) begin
          fail($sformatf("map %0d (%s): pair %s to %s delivered with no request path", n,
                         map_name(map), tile_name(src), tile_name(dst)));
        end
      end
    end
    $display("map %0d: %s%s | %0d live, XY %0d, YX %0d, either %0d, early %0d, protocol %0d", n,
             map_name(map), (kind == 1) ? (entry.apart ? " (apart)" : " (same cycle)") : "",
             live, by_alg[0], by_alg[1], by_either, by_early, by_protocol);
    if (kind == 0 && by_protocol != live) begin
      fail($sformatf("single fault map %0d (%s): %0d of %0d live pairs delivered", n,
                     map_name(map), by_protocol, live));
    end
    tally[kind].maps++;
    tally[kind].live += live;
    tally[kind].by_xy += by_alg[0];
    tally[kind].by_yx += by_alg[1];
    tally[kind].by_either += by_either;
    tally[kind].by_early += by_early;
    tally[kind].by_protocol += by_protocol;
  endtask

  // DR-16
  // Link (1,1)-(1,2) dead, Extended-XY from (3,0) to (1,3). The naive rule lets the first hop
  // west take class 1, and the detour west of column 1 then turns back east at (0,2), so the
  // pair is lost. The rule delivers it in every class choice. With a second fault that also
  // cuts the pair on Extended-YX, the naive rule loses it on both algorithms.
  task automatic check_review_case();
    int src = tile_of(3, 0);
    int dst = tile_of(1, 3);
    int link = NumRouters + NumHLinks + tile_of(1, 1);
    ref_fault_map_t map = map_of(link, -1);
    ref_dr_table_t dr_table = compute_dr(map);
    ref_path_t naive = walk(dr_table, src, dst, RefXy, 0, EarlyNaive);
    int yx_cut = 0;
    int both_lost = 0;
    int rule_lost = 0;
    if (map_name(map) != "link (1,1)-(1,2)") fail($sformatf("DR-16 map reads %s", map_name(map)));
    if (!delivered_any_class(dr_table, src, dst, RefXy, EarlyRule)) begin
      fail("DR-16: the early switch rule loses the pair");
    end
    if (delivered_any_class(dr_table, src, dst, RefXy, EarlyNaive)) begin
      fail("DR-16: the naive rule delivers the pair");
    end
    if (!naive.east_stop || int'(naive.router[naive.hops]) != tile_of(0, 2)) begin
      fail($sformatf("DR-16: the naive walk with class 1 from the first hop gives %s [%s] %s",
                     path_text(naive), class_text(naive), naive.outcome.name()));
    end
    $display("DR-16 %s: XY %s->%s, rule delivers, naive rule with class 1 from hop 0: %s [%s] %s",
             map_name(map), tile_name(src), tile_name(dst), path_text(naive), class_text(naive),
             naive.east_stop ? "east move refused" : naive.outcome.name());

    for (int site = 0; site < NumFaults; site++) begin
      ref_fault_map_t map_two = map_of(link, site);
      ref_dr_table_t dr_two = compute_dr(map_two);
      if (site == link || map_two.dead_router[src] || map_two.dead_router[dst]) continue;
      if (reachable(map_two, src, dst, RefYx) || !reachable(map_two, src, dst, RefXy)) continue;
      yx_cut++;
      if (!delivered_any_class(dr_two, src, dst, RefXy, EarlyNaive)) both_lost++;
      if (!delivered_any_class(dr_two, src, dst, RefXy, EarlyRule)) rule_lost++;
    end
    $display("DR-16 with a second fault that cuts Extended-YX: %0d maps, %0d %s, %0d %s", yx_cut,
             both_lost, "lose the pair under the naive rule", rule_lost, "under the rule");
    if (both_lost == 0) fail("DR-16: no second fault shows the naive rule losing the pair");
    if (rule_lost != 0) fail("DR-16: the rule loses the pair under a second fault");
  endtask

  function automatic string fraction(int part, int whole);
    return $sformatf("%0d (%.4f)", part, (whole > 0) ? real'(part) / real'(whole) : 0.0);
  endfunction

  // MAIN
  initial begin
    int first = 0;
    int count = SweepMaps;
    bit seen[ref_fault_map_t];
    string names[2] = '{"single", "double"};
    void'($value$plusargs("first=%d", first));
    void'($value$plusargs("maps=%d", count));
    $display("tb_route_sweep: seed %h, maps %0d to %0d", SweepSeed, first, first + count - 1);

    // Every entry is a different map of the right number of faults
    for (int n = 0; n < SweepMaps; n++) begin
      ref_fault_map_t map;
      int faults;
      map = sweep_map(n);
      faults = $countones(map);
      if (seen.exists(map)) fail($sformatf("map %0d (%s) is drawn twice", n, map_name(map)));
      seen[map] = 1'b1;
      if (faults != ((n < SweepSingles) ? 1 : 2)) begin
        fail($sformatf("map %0d (%s) has %0d faults", n, map_name(map), faults));
      end
    end

    check_review_case();
    for (int n = first; n < first + count && n < SweepMaps; n++) run_map(n);
    foreach (tally[kind]) begin
      if (tally[kind].maps == 0) continue;
      $display("%s: %0d maps, %0d live pairs, XY %s, YX %s, either %s, protocol %s", names[kind],
               tally[kind].maps, tally[kind].live,
               fraction(tally[kind].by_xy, tally[kind].live),
               fraction(tally[kind].by_yx, tally[kind].live),
               fraction(tally[kind].by_either, tally[kind].live),
               fraction(tally[kind].by_protocol, tally[kind].live));
      $display("%s: either algorithm without the early switch %s, with it %s", names[kind],
               fraction(tally[kind].by_either, tally[kind].live),
               fraction(tally[kind].by_early, tally[kind].live));
      if (tally[kind].by_early != tally[kind].by_either) begin
        fail($sformatf("%s maps: %0d live pairs delivered with the early switch, %0d without",
                       names[kind], tally[kind].by_early, tally[kind].by_either));
      end
    end
    if (errors == 0) $display("PASS tb_route_sweep");
    else $error("tb_route_sweep: %0d errors", errors);
    $finish;
  end

endmodule
