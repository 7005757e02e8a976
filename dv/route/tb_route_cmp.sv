// Route unit against the routing model, hop by hop, over every single and double fault map.
module tb_route_cmp;
  import tmw_pkg::*;
  import tmw_ref_route_pkg::*;

  localparam int MaxPrinted = 20;
  localparam int WatchdogTime = 20_000_000;  // one time unit per route evaluation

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

  // CONVERSION
  function automatic port_e to_port(ref_port_e port);
    case (port)
      RefN: return PortN;
      RefE: return PortE;
      RefS: return PortS;
      RefW: return PortW;
      default: return PortL;
    endcase
  endfunction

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

  // Follows the model's path and stops at the first hop where the route unit differs
  task automatic compare_path(ref_fault_map_t map, ref_dr_table_t dr_table, int source,
                              int destination, ref_alg_e algorithm);
    ref_path_t path = walk(dr_table, source, destination, algorithm);
    route_state_t carried = RouteStateInit;
    paths++;
    for (int hop = 0; hop <= int'(path.hops); hop++) begin
      int at = int'(path.router[hop]);
      bit expect_unreachable;
      ref_port_e expect_port;
      bit match;

      if (hop < int'(path.hops)) begin
        expect_unreachable = 1'b0;
        expect_port = ref_port_e'(path.port[hop]);
      end else begin
        expect_unreachable = (path.outcome != OutDelivered);
        expect_port = RefL;
      end

      router.x = CoordW'(x_of(at));
      router.y = CoordW'(y_of(at));
      for (int dir = 0; dir < NumDirs; dir++) dr[dir] = dr_table[at][dir];
      in_port = to_port(ref_port_e'(path.in_port[hop]));
      dst.x = CoordW'(x_of(destination));
      dst.y = CoordW'(y_of(destination));
      alg = (algorithm == RefXy) ? AlgXy : AlgYx;
      state_in = carried;
      #1;
      evaluations++;

      match = (unreachable === expect_unreachable) && (out_port === to_port(expect_port));
      if (!match) begin
        errors++;
        if (errors <= MaxPrinted) begin
          $display("MISMATCH map %s | src %s dst %s alg %s | %s", map_name(map), tile_name(source),
                   tile_name(destination), alg_name(algorithm),
                   $sformatf("hop %0d router %s in %s | expected %s seen %s", hop, tile_name(at),
                             port_name(ref_port_e'(path.in_port[hop])),
                             expect_unreachable ? "unreachable" : port_name(expect_port),
                             seen_name(out_port, unreachable)));
        end
        break;
      end
      carried = state_out;
    end
  endtask

  task automatic compare_map(ref_fault_map_t map);
    ref_dr_table_t dr_table = compute_dr(map);
    for (int source = 0; source < NumRouters; source++) begin
      if (map.dead_router[source]) continue;
      for (int destination = 0; destination < NumRouters; destination++) begin
        if (map.dead_router[destination]) continue;
        compare_path(map, dr_table, source, destination, RefXy);
        compare_path(map, dr_table, source, destination, RefYx);
      end
    end
  endtask

  // MAIN
  initial begin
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

    $display("%0d maps, %0d paths, %0d route evaluations, %0d mismatching paths", sites_a.size(),
             paths, evaluations, errors);
    if (errors != 0) $error("route unit differs from the routing model on %0d paths", errors);
    else $display("PASS tb_route_cmp");
    $finish;
  end

endmodule
