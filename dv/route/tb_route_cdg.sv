// Channel dependency and path checks of the routing model over every single and double fault map.
module tb_route_cdg;
  import tmw_ref_route_pkg::*;

  localparam int NumMsgClasses = 2;
  localparam int NumChannels = NumMsgClasses * 2 * NumRouters * 4;
  localparam int MaxOut = 8;  // four output ports times two classes
  localparam int MaxPrinted = 20;
  localparam int WatchdogCycles = 4000;

  // CLOCK AND WATCHDOG
  logic clk;
  int cycles;
  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxPrinted) $error("%s", text);
  endfunction

  // CHANNEL DEPENDENCY GRAPH
  int out_list[NumChannels][MaxOut];
  int out_count[NumChannels];
  int indegree[NumChannels];
  bit used[NumChannels];
  int order[NumChannels];

  function automatic int channel_of(int msg, bit cls, int tile, int port);
    return ((msg * 2 + int'(cls)) * NumRouters + tile) * 4 + port;
  endfunction

  function automatic string channel_name(int channel);
    int port = channel % 4;
    int tile = (channel / 4) % NumRouters;
    int cls = (channel / (4 * NumRouters)) % 2;
    int msg = channel / (8 * NumRouters);
    return $sformatf("%s %s class %0d %s", tile_name(tile), port_name(ref_port_e'(port)), cls,
                     (msg == 0) ? "request" : "response");
  endfunction

  function automatic void graph_clear();
    for (int node = 0; node < NumChannels; node++) begin
      out_count[node] = 0;
      indegree[node] = 0;
      used[node] = 1'b0;
    end
  endfunction

  function automatic void add_edge(int from, int to);
    for (int k = 0; k < out_count[from]; k++) begin
      if (out_list[from][k] == to) return;
    end
    if (out_count[from] == MaxOut) begin
      fail($sformatf("channel %s has more than %0d successors", channel_name(from), MaxOut));
      return;
    end
    out_list[from][out_count[from]] = to;
    out_count[from]++;
    indegree[to]++;
    used[from] = 1'b1;
    used[to] = 1'b1;
  endfunction

  // Adds the dependencies of one path, with every class forced to 0 when flat is set
  function automatic void add_path(ref_path_t path, int msg, bit flat);
    int from;
    int to;
    for (int hop = 1; hop < int'(path.hops); hop++) begin
      from = channel_of(msg, path.cls[hop-1] && !flat, int'(path.router[hop-1]),
                        int'(path.port[hop-1]));
      to = channel_of(msg, path.cls[hop] && !flat, int'(path.router[hop]), int'(path.port[hop]));
      add_edge(from, to);
    end
  endfunction

  // Kahn's algorithm; returns the number of channels left on or behind a cycle
  function automatic int graph_cycle_nodes();
    int head = 0;
    int tail = 0;
    int nodes = 0;
    int degree[NumChannels];
    for (int node = 0; node < NumChannels; node++) begin
      degree[node] = indegree[node];
      if (!used[node]) continue;
      nodes++;
      if (degree[node] == 0) begin
        order[tail] = node;
        tail++;
      end
    end
    while (head < tail) begin
      int node = order[head];
      head++;
      for (int k = 0; k < out_count[node]; k++) begin
        int next = out_list[node][k];
        degree[next]--;
        if (degree[next] == 0) begin
          order[tail] = next;
          tail++;
        end
      end
    end
    return nodes - tail;
  endfunction

  // PATH CHECKS
  // Every check here reads the fault map directly, not the domain registers the model routes by
  function automatic void check_path(ref_fault_map_t map, ref_path_t path, int src, int dst,
                                     ref_alg_e alg);
    string tag = $sformatf("%s %s %s->%s", map_name(map), alg_name(alg), tile_name(src),
                           tile_name(dst));
    bit cls_expected = 1'b0;
    bit [NumRouters-1:0] visited = '0;
    int at;

    if (path.outcome != OutDelivered && path.outcome != OutUnreachable) begin
      fail($sformatf("%s: walk ended with outcome %s", tag, path.outcome.name()));
      return;
    end
    if (int'(path.router[0]) != src) fail($sformatf("%s: path does not start at the source", tag));
    if (path.outcome == OutDelivered && int'(path.router[path.hops]) != dst) begin
      fail($sformatf("%s: delivered at %s", tag, tile_name(int'(path.router[path.hops]))));
    end

    visited[src] = 1'b1;
    for (int hop = 0; hop < int'(path.hops); hop++) begin
      ref_port_e port = ref_port_e'(path.port[hop]);
      at = int'(path.router[hop]);
      if (!hop_alive(map, at, port)) begin
        fail($sformatf("%s: hop %0d from %s %s uses a dead link or router", tag, hop,
                       tile_name(at), port_name(port)));
      end
      if (neighbour(at, port) != int'(path.router[hop+1])) begin
        fail($sformatf("%s: hop %0d does not reach the next router", tag, hop));
      end
      if (visited[path.router[hop+1]]) begin
        fail($sformatf("%s: router %s visited twice", tag, tile_name(int'(path.router[hop+1]))));
      end
      visited[path.router[hop+1]] = 1'b1;

      if (hop > 0) begin
        ref_port_e previous = ref_port_e'(path.port[hop-1]);
        if (port == opposite(previous)) begin
          fail($sformatf("%s: U-turn at %s", tag, tile_name(at)));
        end
        if (path.cls[hop-1] && !path.cls[hop]) begin
          fail($sformatf("%s: class 1 to class 0 at %s", tag, tile_name(at)));
        end
        if ((previous == RefN || previous == RefS) && port == RefW) cls_expected = 1'b1;
      end
      if (path.cls[hop] != cls_expected) begin
        fail($sformatf("%s: hop %0d class %0d, turn rule gives %0d", tag, hop, path.cls[hop],
                       cls_expected));
      end
      if (path.cls[hop] && port == RefE) begin
        fail($sformatf("%s: class 1 moves east at %s", tag, tile_name(at)));
      end
    end
  endfunction

  // Plain dimension-order path, written apart from the model, for the fault-free map
  function automatic void check_minimal(ref_path_t path, int src, int dst, ref_alg_e alg);
    int x = x_of(src);
    int y = y_of(src);
    int hop = 0;
    string tag = $sformatf("no fault %s %s->%s", alg_name(alg), tile_name(src), tile_name(dst));
    if (path.outcome != OutDelivered) begin
      fail($sformatf("%s: not delivered", tag));
      return;
    end
    for (int leg = 0; leg < 2; leg++) begin
      bit along_x = (leg == 0) == (alg == RefXy);
      while (along_x ? (x != x_of(dst)) : (y != y_of(dst))) begin
        ref_port_e port;
        if (along_x) port = (x_of(dst) > x) ? RefE : RefW;
        else port = (y_of(dst) > y) ? RefN : RefS;
        if (hop >= int'(path.hops) || ref_port_e'(path.port[hop]) != port) begin
          fail($sformatf("%s: hop %0d is not the dimension-order hop %s", tag, hop,
                         port_name(port)));
          return;
        end
        x += step_x(port);
        y += step_y(port);
        hop++;
      end
    end
    if (hop != int'(path.hops)) begin
      fail($sformatf("%s: %0d hops, minimal is %0d", tag, path.hops, hop));
    end
  endfunction

  function automatic void check_fault_free_dr();
    ref_dr_table_t dr_table = compute_dr('0);
    for (int tile = 0; tile < NumRouters; tile++) begin
      int x = x_of(tile);
      int y = y_of(tile);
      if (int'(dr_table[tile][RefN]) != MeshY - 1 - y || int'(dr_table[tile][RefE]) != MeshX - 1 - x
          || int'(dr_table[tile][RefS]) != y || int'(dr_table[tile][RefW]) != x) begin
        fail($sformatf("reset domain registers of %s are not the edge distances", tile_name(tile)));
      end
    end
  endfunction

  // MAP SWEEP
  typedef struct {
    int maps;
    int pairs;
    int by_xy;
    int by_yx;
    int by_either;
    int worst_either;
  } tally_t;

  tally_t tally[3];  // fault-free, single, double

  function automatic void run_map(ref_fault_map_t map, int kind);
    ref_dr_table_t dr_table = compute_dr(map);
    ref_path_t path;
    int left;
    int map_pairs = 0;
    int map_either = 0;
    bit delivered[2];

    graph_clear();
    for (int src = 0; src < NumRouters; src++) begin
      if (map.dead_router[src]) continue;
      for (int dst = 0; dst < NumRouters; dst++) begin
        if (map.dead_router[dst] || dst == src) continue;
        for (int alg = 0; alg < 2; alg++) begin
          path = walk(dr_table, src, dst, ref_alg_e'(alg));
          check_path(map, path, src, dst, ref_alg_e'(alg));
          if (kind == 0) check_minimal(path, src, dst, ref_alg_e'(alg));
          delivered[alg] = (path.outcome == OutDelivered);
          for (int msg = 0; msg < NumMsgClasses; msg++) add_path(path, msg, 1'b0);
        end
        map_pairs++;
        tally[kind].pairs++;
        if (delivered[0]) tally[kind].by_xy++;
        if (delivered[1]) tally[kind].by_yx++;
        if (delivered[0] || delivered[1]) begin
          tally[kind].by_either++;
          map_either++;
        end
      end
    end
    tally[kind].maps++;
    if (map_pairs > 0 && (tally[kind].maps == 1 ||
                          map_either * 1000 / map_pairs < tally[kind].worst_either)) begin
      tally[kind].worst_either = map_either * 1000 / map_pairs;
    end

    left = graph_cycle_nodes();
    if (left != 0) begin
      fail($sformatf("%s: channel dependency graph has a cycle (%0d channels on or behind it)",
                     map_name(map), left));
    end
    if (kind == 0 && map_either != map_pairs) fail("fault-free map does not deliver every pair");
  endfunction

  // DR-1 SQUARE
  // Four packets around one 2x2 square, one per side, each turning into the next side
  function automatic void check_square(int x0, int y0, bit clockwise);
    ref_dr_table_t dr_table = compute_dr('0);
    int a = tile_of(x0, y0);
    int b = tile_of(x0 + 1, y0);
    int c = tile_of(x0 + 1, y0 + 1);
    int d = tile_of(x0, y0 + 1);
    int src[4];
    int dst[4];
    ref_alg_e alg[4];
    ref_port_e first[4];
    ref_port_e second[4];
    ref_path_t path[4];
    string tag = $sformatf("square at %s %s", tile_name(a),
                           clockwise ? "clockwise" : "counter-clockwise");

    if (!clockwise) begin
      // XY east then north, YX north then west, XY west then south, YX south then east
      src = '{a, b, c, d};
      dst = '{c, d, a, b};
      alg = '{RefXy, RefYx, RefXy, RefYx};
      first = '{RefE, RefN, RefW, RefS};
      second = '{RefN, RefW, RefS, RefE};
    end else begin
      src = '{d, c, b, a};
      dst = '{b, a, d, c};
      alg = '{RefXy, RefYx, RefXy, RefYx};
      first = '{RefE, RefS, RefW, RefN};
      second = '{RefS, RefW, RefN, RefE};
    end

    for (int k = 0; k < 4; k++) begin
      path[k] = walk(dr_table, src[k], dst[k], alg[k]);
      if (path[k].outcome != OutDelivered || path[k].hops != 2 ||
          ref_port_e'(path[k].port[0]) != first[k] ||
          ref_port_e'(path[k].port[1]) != second[k]) begin
        fail($sformatf("%s: packet %0d does not take %s then %s", tag, k, port_name(first[k]),
                       port_name(second[k])));
      end
    end

    graph_clear();
    for (int k = 0; k < 4; k++) add_path(path[k], 0, 1'b0);
    if (graph_cycle_nodes() != 0) fail($sformatf("%s: the four packets close a cycle", tag));

    // With one class the same four paths must close a cycle, or the detector is blind
    graph_clear();
    for (int k = 0; k < 4; k++) add_path(path[k], 0, 1'b1);
    if (graph_cycle_nodes() == 0) begin
      fail($sformatf("%s: cycle detector misses the one-class cycle", tag));
    end
  endfunction

  // WORKED EXAMPLES
  typedef struct {
    ref_alg_e alg;
    int src;
    int dst;
    int site_a;
    int site_b;
    string faults;
    string path;
    string classes;
    ref_outcome_e outcome;
  } example_t;

  function automatic void check_example(example_t example);
    ref_fault_map_t map = map_of(example.site_a, example.site_b);
    ref_path_t path = walk(compute_dr(map), example.src, example.dst, example.alg);
    string tag = $sformatf("example %s %s->%s %s", alg_name(example.alg), tile_name(example.src),
                           tile_name(example.dst), example.faults);
    if (map_name(map) != example.faults) fail($sformatf("%s: map reads as %s", tag, map_name(map)));
    check_path(map, path, example.src, example.dst, example.alg);
    if (path_text(path) != example.path || class_text(path) != example.classes ||
        path.outcome != example.outcome) begin
      fail($sformatf("%s: model gives %s [%s] %s", tag, path_text(path), class_text(path),
                     path.outcome.name()));
    end
  endfunction

  function automatic void check_examples();
    example_t examples[$];
    examples.push_back('{RefXy, 0, 14, -1, -1, "no fault", "(0,0) (1,0) (2,0) (2,1) (2,2) (2,3)",
                         "0 0 0 0 0", OutDelivered});
    examples.push_back('{RefYx, 2, 8, -1, -1, "no fault", "(2,0) (2,1) (2,2) (1,2) (0,2)",
                         "0 0 1 1", OutDelivered});
    examples.push_back('{RefXy, 0, 14, 10, -1, "router (2,2)",
                         "(0,0) (1,0) (2,0) (3,0) (3,1) (3,2) (3,3) (2,3)", "0 0 0 0 0 0 1",
                         OutDelivered});
    examples.push_back('{RefXy, 0, 14, 34, -1, "link (2,1)-(2,2)",
                         "(0,0) (1,0) (2,0) (3,0) (3,1) (3,2) (2,2) (2,3)", "0 0 0 0 0 1 1",
                         OutDelivered});
    examples.push_back('{RefXy, 3, 13, 33, -1, "link (1,1)-(1,2)",
                         "(3,0) (2,0) (1,0) (0,0) (0,1) (0,2) (1,2) (1,3)", "0 0 0 0 0 0 0",
                         OutDelivered});
    examples.push_back('{RefXy, 1, 13, 33, -1, "link (1,1)-(1,2)",
                         "(1,0) (2,0) (2,1) (2,2) (1,2) (1,3)", "0 0 0 1 1", OutDelivered});
    examples.push_back('{RefXy, 1, 13, 17, 33, "link (1,0)-(2,0) + link (1,1)-(1,2)",
                         "(1,0) (0,0) (0,1) (0,2) (1,2) (1,3)", "0 0 0 0 0", OutDelivered});
    examples.push_back('{RefXy, 4, 7, 6, -1, "router (2,1)", "(0,1)", "", OutUnreachable});
    examples.push_back('{RefYx, 4, 7, 6, -1, "router (2,1)",
                         "(0,1) (0,2) (1,2) (2,2) (3,2) (3,1)", "0 0 0 0 0", OutDelivered});
    examples.push_back('{RefYx, 3, 8, 22, -1, "link (0,2)-(1,2)",
                         "(3,0) (3,1) (3,2) (3,3) (2,3) (1,3) (0,3) (0,2)", "0 0 0 1 1 1 1",
                         OutDelivered});
    examples.push_back('{RefXy, 0, 15, 35, -1, "link (3,1)-(3,2)", "(0,0) (1,0) (2,0) (3,0)",
                         "0 0 0", OutUnreachable});
    foreach (examples[k]) check_example(examples[k]);
  endfunction

  // MAIN
  int sites_a[$];
  int sites_b[$];

  initial begin
    tally[0] = '{default: 0};
    tally[1] = '{default: 0};
    tally[2] = '{default: 0};

    check_fault_free_dr();
    check_examples();
    for (int square = 0; square < 2 * (MeshX - 1) * (MeshY - 1); square++) begin
      check_square(square % (MeshX - 1), (square / (MeshX - 1)) % (MeshY - 1),
                   square >= (MeshX - 1) * (MeshY - 1));
    end

    // Fault-free map, then every single fault, then every pair of faults
    sites_a.push_back(-1);
    sites_b.push_back(-1);
    for (int site_a = 0; site_a < NumFaults; site_a++) begin
      sites_a.push_back(site_a);
      sites_b.push_back(-1);
    end
    for (int site_a = 0; site_a < NumFaults; site_a++) begin
      for (int site_b = site_a + 1; site_b < NumFaults; site_b++) begin
        sites_a.push_back(site_a);
        sites_b.push_back(site_b);
      end
    end
    foreach (sites_a[k]) begin
      @(posedge clk);
      run_map(map_of(sites_a[k], sites_b[k]), (sites_a[k] < 0) ? 0 : (sites_b[k] < 0) ? 1 : 2);
    end

    for (int kind = 0; kind < 3; kind++) begin
      $display("%s maps %4d  live pairs %6d  XY %.4f  YX %.4f  either %.4f  worst map either %.3f",
               (kind == 0) ? "none  " : (kind == 1) ? "single" : "double", tally[kind].maps,
               tally[kind].pairs, real'(tally[kind].by_xy) / tally[kind].pairs,
               real'(tally[kind].by_yx) / tally[kind].pairs,
               real'(tally[kind].by_either) / tally[kind].pairs,
               real'(tally[kind].worst_either) / 1000.0);
    end
    if (tally[1].maps != NumFaults || tally[2].maps != NumFaults * (NumFaults - 1) / 2) begin
      fail("map count is wrong");
    end

    if (errors != 0) $error("%0d violations", errors);
    else $display("PASS tb_route_cdg");
    $finish;
  end

endmodule
