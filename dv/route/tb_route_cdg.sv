// Channel dependency and path checks of the routing model and its early switch, every fault map.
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
  // Every check here reads the fault map directly, not the domain registers the model routes by.
  // switch_hop is the hop at which the walk was asked to take class 1 early, or -1.
  function automatic void check_path(ref_fault_map_t map, ref_path_t path, int src, int dst,
                                     ref_alg_e alg, int switch_hop = -1);
    string tag = $sformatf("%s %s %s->%s%s", map_name(map), alg_name(alg), tile_name(src),
                           tile_name(dst),
                           (switch_hop < 0) ? "" : $sformatf(" early at hop %0d", switch_hop));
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
      if (hop == switch_hop) cls_expected = 1'b1;
      if (path.cls[hop] != cls_expected) begin
        fail($sformatf("%s: hop %0d class %0d, turn rule gives %0d", tag, hop, path.cls[hop],
                       cls_expected));
      end
      if (path.cls[hop] && port == RefE) begin
        fail($sformatf("%s: class 1 moves east at %s", tag, tile_name(at)));
      end
    end
  endfunction

  // A walk that switched early follows the ports of the walk without the switch and ends
  // the same way, so the class taken never decides whether a pair is delivered
  function automatic void check_same_route(ref_fault_map_t map, ref_path_t base,
                                           ref_path_t early, int src, int dst, ref_alg_e alg,
                                           int switch_hop);
    string tag = $sformatf("%s %s %s->%s early at hop %0d", map_name(map), alg_name(alg),
                           tile_name(src), tile_name(dst), switch_hop);
    if (early.east_stop) begin
      fail($sformatf("%s: class 1 asks for an east move at %s (%s [%s])", tag,
                     tile_name(int'(early.router[early.hops])), path_text(early),
                     class_text(early)));
    end
    if (early.outcome != base.outcome || early.hops != base.hops ||
        early.port != base.port) begin
      fail($sformatf("%s: %s %s, without the switch %s %s", tag, path_text(early),
                     early.outcome.name(), path_text(base), base.outcome.name()));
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
    int early_paths;     // walks with an early switch, one per allowed hop
    int by_either_early; // delivered by either algorithm whatever class the allocator takes
    int by_either_naive; // the same under the naive rule
  } tally_t;

  tally_t tally[3];  // fault-free, single, double

  function automatic void run_map(ref_fault_map_t map, int kind);
    ref_dr_table_t dr_table = compute_dr(map);
    ref_path_t path;
    int left;
    int map_pairs = 0;
    int map_either = 0;
    bit delivered[2];
    bit delivered_early[2];
    bit delivered_naive[2];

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

          // Every class choice of the early switch joins the same graph
          delivered_early[alg] = delivered[alg];
          for (int hop = 0; hop < int'(path.hops); hop++) begin
            ref_path_t early;
            if (!path.early[hop] || path.cls[hop]) continue;
            early = walk(dr_table, src, dst, ref_alg_e'(alg), hop);
            tally[kind].early_paths++;
            check_path(map, early, src, dst, ref_alg_e'(alg), hop);
            check_same_route(map, path, early, src, dst, ref_alg_e'(alg), hop);
            if (early.outcome != OutDelivered) delivered_early[alg] = 1'b0;
            for (int msg = 0; msg < NumMsgClasses; msg++) add_path(early, msg, 1'b0);
          end
          delivered_naive[alg] = delivered_any_class(dr_table, src, dst, ref_alg_e'(alg),
                                                     EarlyNaive);
        end
        map_pairs++;
        tally[kind].pairs++;
        if (delivered[0]) tally[kind].by_xy++;
        if (delivered[1]) tally[kind].by_yx++;
        if (delivered[0] || delivered[1]) begin
          tally[kind].by_either++;
          map_either++;
        end
        if (delivered_early[0] || delivered_early[1]) tally[kind].by_either_early++;
        if (delivered_naive[0] || delivered_naive[1]) tally[kind].by_either_naive++;
        if (delivered_early[0] != delivered_any_class(dr_table, src, dst, RefXy, EarlyRule) ||
            delivered_early[1] != delivered_any_class(dr_table, src, dst, RefYx, EarlyRule)) begin
          fail($sformatf("%s %s->%s: the model's delivered_any_class disagrees with the walks",
                         map_name(map), tile_name(src), tile_name(dst)));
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

  // FAULTS THE SWITCH CANNOT SEE
  // The map changes after hop change_hop of a walk, so routers from that hop on route by the
  // registers of the second map. The switch at a hop is judged by the registers of the router
  // it reaches, the same registers that router routes by. A packet in a router that has just
  // died goes no further. Returns whether the walk ended because class 1 asked for an east move.
  function automatic bit east_after_change(ref_dr_table_t dr_first, ref_dr_table_t dr_then,
                                           ref_fault_map_t map_then, int change_hop, int src,
                                           int dst, ref_alg_e alg, int switch_hop,
                                           ref_early_e rule, output bit [MaxHops-1:0] allowed);
    ref_state_t state = RefStateInit;
    ref_port_e in_port = RefL;
    ref_step_t step;
    bit cls = 1'b0;
    int at = src;
    allowed = '0;
    for (int hop = 0; hop < MaxHops; hop++) begin
      ref_dr_t dr_here = (hop < change_hop) ? dr_first[at] : dr_then[at];
      ref_dr_t dr_next;
      int next;
      if (hop >= change_hop && map_then.dead_router[at]) return 1'b0;
      step = route_step(x_of(at), y_of(at), dr_here, in_port, x_of(dst), y_of(dst), alg, state);
      if (step.unreachable || step.port == RefL) return 1'b0;
      if (cls && step.port == RefE) return 1'b1;
      next = neighbour(at, step.port);
      if (next < 0) begin
        fail($sformatf("model leaves the mesh at %s", tile_name(at)));
        return 1'b0;
      end
      dr_next = (hop + 1 < change_hop) ? dr_first[next] : dr_then[next];
      cls = class_after(cls, in_port, step.port);
      allowed[hop] = early_allowed(x_of(next), y_of(next), dr_next, step.port, x_of(dst),
                                   y_of(dst), alg, rule);
      if (hop == switch_hop && allowed[hop]) cls = 1'b1;
      at = next;
      in_port = opposite(step.port);
      state = step.state;
    end
    fail($sformatf("walk from %s to %s does not end", tile_name(src), tile_name(dst)));
    return 1'b0;
  endfunction

  int change_walks[3];  // by rule: never, rule, naive
  int change_east[3];

  function automatic void check_change(ref_fault_map_t map_first, ref_fault_map_t map_then);
    ref_dr_table_t dr_first = compute_dr(map_first);
    ref_dr_table_t dr_then = compute_dr(map_then);
    ref_path_t path;
    bit [MaxHops-1:0] allowed;
    bit [MaxHops-1:0] unused;
    for (int src = 0; src < NumRouters; src++) begin
      if (map_first.dead_router[src] || map_then.dead_router[src]) continue;
      for (int dst = 0; dst < NumRouters; dst++) begin
        if (dst == src || map_first.dead_router[dst] || map_then.dead_router[dst]) continue;
        for (int alg = 0; alg < 2; alg++) begin
          path = walk(dr_first, src, dst, ref_alg_e'(alg));
          for (int change_hop = 1; change_hop <= int'(path.hops); change_hop++) begin
            for (int rule = int'(EarlyRule); rule <= int'(EarlyNaive); rule++) begin
              void'(east_after_change(dr_first, dr_then, map_then, change_hop, src, dst,
                                      ref_alg_e'(alg), -1, ref_early_e'(rule), allowed));
              for (int hop = 0; hop < MaxHops; hop++) begin
                bit east;
                if (!allowed[hop]) continue;
                east = east_after_change(dr_first, dr_then, map_then, change_hop, src, dst,
                                         ref_alg_e'(alg), hop, ref_early_e'(rule), unused);
                change_walks[rule]++;
                if (!east) continue;
                change_east[rule]++;
                if (rule == int'(EarlyRule)) begin
                  fail($sformatf("%s, from hop %0d %s: %s %s->%s early at hop %0d %s",
                                 map_name(map_first), change_hop, map_name(map_then),
                                 alg_name(ref_alg_e'(alg)), tile_name(src), tile_name(dst), hop,
                                 "asks class 1 for an east move"));
                end
              end
            end
          end
        end
      end
    end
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
    string early;  // y or n for each hop that may take class 1 early
    ref_outcome_e outcome;
  } example_t;

  function automatic string early_text(ref_path_t path);
    string text = "";
    for (int hop = 0; hop < int'(path.hops); hop++) begin
      text = {text, (hop == 0) ? "" : " ", path.early[hop] ? "y" : "n"};
    end
    return text;
  endfunction

  function automatic void check_example(example_t example);
    ref_fault_map_t map = map_of(example.site_a, example.site_b);
    ref_path_t path = walk(compute_dr(map), example.src, example.dst, example.alg);
    string tag = $sformatf("example %s %s->%s %s", alg_name(example.alg), tile_name(example.src),
                           tile_name(example.dst), example.faults);
    if (map_name(map) != example.faults) fail($sformatf("%s: map reads as %s", tag, map_name(map)));
    check_path(map, path, example.src, example.dst, example.alg);
    if (path_text(path) != example.path || class_text(path) != example.classes ||
        early_text(path) != example.early || path.outcome != example.outcome) begin
      fail($sformatf("%s: model gives %s [%s] early [%s] %s", tag, path_text(path),
                     class_text(path), early_text(path), path.outcome.name()));
    end
  endfunction

  function automatic void check_examples();
    example_t examples[$];
    examples.push_back('{RefXy, 0, 14, -1, -1, "no fault", "(0,0) (1,0) (2,0) (2,1) (2,2) (2,3)",
                         "0 0 0 0 0", "n n y y y", OutDelivered});
    examples.push_back('{RefYx, 2, 8, -1, -1, "no fault", "(2,0) (2,1) (2,2) (1,2) (0,2)",
                         "0 0 1 1", "y y y y", OutDelivered});
    examples.push_back('{RefXy, 0, 14, 10, -1, "router (2,2)",
                         "(0,0) (1,0) (2,0) (3,0) (3,1) (3,2) (3,3) (2,3)", "0 0 0 0 0 0 1",
                         "n n n n n y y", OutDelivered});
    examples.push_back('{RefXy, 0, 14, 34, -1, "link (2,1)-(2,2)",
                         "(0,0) (1,0) (2,0) (3,0) (3,1) (3,2) (2,2) (2,3)", "0 0 0 0 0 1 1",
                         "n n n n n y y", OutDelivered});
    examples.push_back('{RefXy, 3, 13, 33, -1, "link (1,1)-(1,2)",
                         "(3,0) (2,0) (1,0) (0,0) (0,1) (0,2) (1,2) (1,3)", "0 0 0 0 0 0 0",
                         "n n n n n n y", OutDelivered});
    examples.push_back('{RefXy, 1, 13, 33, -1, "link (1,1)-(1,2)",
                         "(1,0) (2,0) (2,1) (2,2) (1,2) (1,3)", "0 0 0 1 1",
                         "n n n y y", OutDelivered});
    examples.push_back('{RefXy, 1, 13, 17, 33, "link (1,0)-(2,0) + link (1,1)-(1,2)",
                         "(1,0) (0,0) (0,1) (0,2) (1,2) (1,3)", "0 0 0 0 0",
                         "n n n n y", OutDelivered});
    examples.push_back('{RefXy, 4, 7, 6, -1, "router (2,1)", "(0,1)", "", "", OutUnreachable});
    examples.push_back('{RefYx, 4, 7, 6, -1, "router (2,1)",
                         "(0,1) (0,2) (1,2) (2,2) (3,2) (3,1)", "0 0 0 0 0",
                         "n n n n y", OutDelivered});
    examples.push_back('{RefYx, 3, 8, 22, -1, "link (0,2)-(1,2)",
                         "(3,0) (3,1) (3,2) (3,3) (2,3) (1,3) (0,3) (0,2)", "0 0 0 1 1 1 1",
                         "y y y y y y y", OutDelivered});
    examples.push_back('{RefXy, 0, 15, 35, -1, "link (3,1)-(3,2)", "(0,0) (1,0) (2,0) (3,0)",
                         "0 0 0", "n n n", OutUnreachable});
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

    // A fault appears, or is cleared, under the walks of the fault-free and single fault maps
    change_walks = '{0, 0, 0};
    change_east = '{0, 0, 0};
    for (int site_a = -1; site_a < NumFaults; site_a++) begin
      @(posedge clk);
      for (int site_b = 0; site_b < NumFaults; site_b++) begin
        if (site_b == site_a) continue;
        check_change(map_of(site_a, -1), map_of(site_a, site_b));
        check_change(map_of(site_a, site_b), map_of(site_a, -1));
      end
    end
    $display("map changes in flight: %0d early walks, %0d east requests in class 1 under the rule",
             change_walks[EarlyRule], change_east[EarlyRule]);
    $display("map changes in flight: %0d early walks, %0d east requests in class 1 under the %s",
             change_walks[EarlyNaive], change_east[EarlyNaive], "naive rule");
    // The naive rule must meet the verdict here, or the check above is blind
    if (change_east[EarlyNaive] == 0) fail("the naive rule never asks class 1 for an east move");

    for (int kind = 0; kind < 3; kind++) begin
      $display("%s maps %4d  live pairs %6d  XY %.4f  YX %.4f  either %.4f  worst map either %.3f",
               (kind == 0) ? "none  " : (kind == 1) ? "single" : "double", tally[kind].maps,
               tally[kind].pairs, real'(tally[kind].by_xy) / tally[kind].pairs,
               real'(tally[kind].by_yx) / tally[kind].pairs,
               real'(tally[kind].by_either) / tally[kind].pairs,
               real'(tally[kind].worst_either) / 1000.0);
    end
    for (int kind = 0; kind < 3; kind++) begin
      $display("%s early switch: %0d walks, either %0d of %0d without it, %0d with it, %0d %s",
               (kind == 0) ? "none  " : (kind == 1) ? "single" : "double",
               tally[kind].early_paths, tally[kind].by_either, tally[kind].pairs,
               tally[kind].by_either_early, tally[kind].by_either_naive,
               "under the naive rule");
      if (tally[kind].by_either_early != tally[kind].by_either) begin
        fail($sformatf("early switch delivers %0d live pairs, %0d without it",
                       tally[kind].by_either_early, tally[kind].by_either));
      end
    end
    if (tally[0].early_paths == 0 || tally[1].early_paths == 0 || tally[2].early_paths == 0) begin
      fail("no walk took the early switch");
    end
    if (tally[1].maps != NumFaults || tally[2].maps != NumFaults * (NumFaults - 1) / 2) begin
      fail("map count is wrong");
    end

    if (errors != 0) $error("%0d violations", errors);
    else $display("PASS tb_route_cdg");
    $finish;
  end

endmodule
