// Route unit against the routing model, hop by hop, over every single and double fault map.
module tb_route_cmp;
  import tmw_pkg::*;
  import tmw_ref_route_pkg::*;
  import tb_route_conv_pkg::*;

  localparam int MaxPrinted = 20;
  localparam int AnyInputs = 200_000;
  localparam int WatchdogTime = 100_000_000;  // one time unit per route evaluation

  // DUT
  coord_t       router;
  dr_set_t      dr;
  port_e        in_port;
  coord_t       dst;
  alg_e         alg;
  route_state_t state_in;
  port_e        out_port;
  route_state_t state_out;
  logic         unreachable;

  tmw_route_unit #(
    .Cfg(TmwCfgDefault)
  ) dut (
    .router_i     (router),
    .dr_i         (dr),
    .in_port_i    (in_port),
    .dst_i        (dst),
    .alg_i        (alg),
    .state_i      (state_in),
    .out_port_o   (out_port),
    .state_o      (state_out),
    .unreachable_o(unreachable)
  );

  // WATCHDOG
  initial begin
    #(WatchdogTime);
    $fatal(1, "watchdog: no end after %0d evaluations", WatchdogTime);
  end

  function automatic string seen_name(port_e port, logic is_unreachable);
    string name;
    case (port)
      PortN: name = "N";
      PortE: name = "E";
      PortS: name = "S";
      PortW: name = "W";
      PortL: name = "L";
      default: name = $sformatf("port code %0d", port);
    endcase
    if (is_unreachable === 1'b1) return {"unreachable (port ", name, ")"};
    if (is_unreachable !== 1'b0) return {name, " with unreachable unknown"};
    return name;
  endfunction

  // SWEEP
  int errors = 0;
  int evaluations = 0;
  int paths = 0;
  int sites_a[$];
  int sites_b[$];

  // Steps the model and the route unit side by side from the source. The routers use the
  // registers of the first map for hops before change_hop and those of the second map from
  // then on, as when a fault is announced or restored in flight. The route unit gets the
  // state it produced itself at the hop before, and the walk stops at the first difference.
  task automatic compare_route(ref_fault_map_t map_first, ref_dr_table_t dr_first,
                               ref_fault_map_t map_then, ref_dr_table_t dr_then, int change_hop,
                               int source, int destination, ref_alg_e algorithm);
    ref_state_t model_state = RefStateInit;
    ref_port_e model_in = RefL;
    route_state_t carried = RouteStateInit;
    int at = source;
    string map_text;
    paths++;
    for (int hop = 0; hop <= MaxHops; hop++) begin
      ref_dr_t dr_now = (hop < change_hop) ? dr_first[at] : dr_then[at];
      ref_step_t expected;
      bit match;

      // A packet sitting in a router that has just died goes no further
      if (hop >= change_hop && map_then.dead_router[at]) break;

      expected = route_step(x_of(at), y_of(at), dr_now, model_in, x_of(destination),
                            y_of(destination), algorithm, model_state);
      router.x = CoordW'(x_of(at));
      router.y = CoordW'(y_of(at));
      for (int dir = 0; dir < NumDirs; dir++) dr[dir] = dr_now[dir];
      in_port = to_port(model_in);
      dst.x = CoordW'(x_of(destination));
      dst.y = CoordW'(y_of(destination));
      alg = (algorithm == RefXy) ? AlgXy : AlgYx;
      state_in = carried;
      #1;
      evaluations++;

      match = (unreachable === expected.unreachable) && (out_port === to_port(expected.port));
      if (!match) begin
        errors++;
        if (errors <= MaxPrinted) begin
          map_text = (change_hop == 0) ? map_name(map_then) :
              $sformatf("%s, from hop %0d %s", map_name(map_first), change_hop, map_name(map_then));
          $display("MISMATCH map %s | src %s dst %s alg %s | %s", map_text, tile_name(source),
                   tile_name(destination), alg_name(algorithm),
                   $sformatf("hop %0d router %s in %s | expected %s seen %s", hop, tile_name(at),
                             port_name(model_in),
                             expected.unreachable ? "unreachable" : port_name(expected.port),
                             seen_name(out_port, unreachable)));
        end
        break;
      end
      if (expected.unreachable || expected.port == RefL) break;

      if (neighbour(at, expected.port) < 0) begin
        $error("model leaves the mesh at %s", tile_name(at));
        break;
      end
      at = neighbour(at, expected.port);
      model_in = tmw_ref_route_pkg::opposite(expected.port);
      model_state = expected.state;
      carried = state_out;
    end
  endtask

  // Every source, destination and algorithm of one fixed map
  task automatic compare_map(ref_fault_map_t map);
    ref_dr_table_t dr_table = compute_dr(map);
    for (int source = 0; source < NumRouters; source++) begin
      if (map.dead_router[source]) continue;
      for (int destination = 0; destination < NumRouters; destination++) begin
        if (map.dead_router[destination]) continue;
        for (int algorithm = 0; algorithm < 2; algorithm++) begin
          compare_route(map, dr_table, map, dr_table, 0, source, destination,
                        ref_alg_e'(algorithm));
        end
      end
    end
  endtask

  // The map changes after every hop of each path in turn
  task automatic compare_change(ref_fault_map_t map_first, ref_fault_map_t map_then);
    ref_dr_table_t dr_first = compute_dr(map_first);
    ref_dr_table_t dr_then = compute_dr(map_then);
    ref_path_t path;
    for (int source = 0; source < NumRouters; source++) begin
      if (map_first.dead_router[source] || map_then.dead_router[source]) continue;
      for (int destination = 0; destination < NumRouters; destination++) begin
        if (map_first.dead_router[destination] || map_then.dead_router[destination]) continue;
        for (int algorithm = 0; algorithm < 2; algorithm++) begin
          path = walk(dr_first, source, destination, ref_alg_e'(algorithm));
          for (int change_hop = 1; change_hop <= int'(path.hops); change_hop++) begin
            compare_route(map_first, dr_first, map_then, dr_then, change_hop, source, destination,
                          ref_alg_e'(algorithm));
          end
        end
      end
    end
  endtask

  // Any input at all, route state included, must stay within the rules that hold for every input
  task automatic check_any_input(int count);
    int violations = 0;
    for (int n = 0; n < count; n++) begin
      router = coord_t'($urandom);
      dst = coord_t'($urandom);
      in_port = port_e'($urandom_range(int'(PortN), int'(PortL)));
      alg = alg_e'($urandom_range(0, 1));
      state_in = route_state_t'($urandom);
      dr[PortN] = DrW'($urandom_range(0, tmw_pkg::MeshY - 1 - int'(router.y)));
      dr[PortE] = DrW'($urandom_range(0, tmw_pkg::MeshX - 1 - int'(router.x)));
      dr[PortS] = DrW'($urandom_range(0, int'(router.y)));
      dr[PortW] = DrW'($urandom_range(0, int'(router.x)));
      #1;
      evaluations++;
      if ($isunknown({unreachable, out_port}) || out_port > PortL ||
          (unreachable && out_port != PortL) ||
          (!unreachable && out_port == PortL && router != dst) ||
          (out_port != PortL && (out_port == in_port || dr[out_port] == '0))) begin
        violations++;
        if (violations <= MaxPrinted) begin
          $display("MISMATCH any input | router (%0d,%0d) dr N%0d E%0d S%0d W%0d in %s",
                   router.x, router.y, dr[PortN], dr[PortE], dr[PortS], dr[PortW],
                   $sformatf("%s dst (%0d,%0d) alg %s state %h | seen %s", in_port.name(), dst.x,
                             dst.y, alg.name(), state_in, seen_name(out_port, unreachable)));
        end
      end
    end
    errors += violations;
  endtask

  // MAIN
  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if ($test$plusargs("change")) begin
      // A fault appears, or is cleared, under packets of the fault-free and single fault maps
      for (int site_a = -1; site_a < NumFaults; site_a++) begin
        for (int site_b = 0; site_b < NumFaults; site_b++) begin
          if (site_b == site_a) continue;
          sites_a.push_back(site_a);
          sites_b.push_back(site_b);
          compare_change(map_of(site_a, -1), map_of(site_a, site_b));
          compare_change(map_of(site_a, site_b), map_of(site_a, -1));
        end
      end
      $display("%0d map changes each way, %0d paths, %0d route evaluations, %0d mismatching paths",
               sites_a.size(), paths, evaluations, errors);
    end else begin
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
      foreach (sites_a[k]) compare_map(map_of(sites_a[k], sites_b[k]));
      $display("%0d maps, %0d paths, %0d route evaluations, %0d mismatching paths",
               sites_a.size(), paths, evaluations, errors);
      check_any_input(AnyInputs);
      $display("%0d random inputs, %0d mismatches in all", AnyInputs, errors);
    end

    if (errors != 0) $error("route unit differs from the routing model on %0d paths", errors);
    else $display("PASS tb_route_cmp");
    $finish;
  end

endmodule
