// Mesh tests: all-to-all delivery, DR-1 saturation, fault announcement, restore and rerouting.
module tb_mesh;
  timeunit 1ns; timeprecision 1ps;

  import tmw_pkg::*;
  import tmw_ref_route_pkg::*;
  import tb_link_pkg::*;

  localparam int MaxFlits = 1 + MaxDataFlits;
  localparam int WatchdogCycles = 200000;
  localparam int HopCycles = 4;
  localparam int Local = 4;

  // CLOCK, RESET, DUT
  logic  clk = 1'b0;
  logic  rst_n = 1'b1;  // falls at time 0, so the asynchronous reset acts before the first edge
  int    cycle = 0;
  int    errors = 0;
  int    seed = 1;
  string test_name = "all2all";

  always #5 clk = ~clk;

  flit_bus_t      [NumTiles-1:0]             local_in;
  logic           [NumTiles-1:0][NumVcs-1:0] local_in_credit;
  flit_bus_t      [NumTiles-1:0]             local_out;
  logic           [NumTiles-1:0][NumVcs-1:0] local_out_credit;
  dr_set_t        [NumTiles-1:0]             dr;
  logic           [NumTiles-1:0]             local_dead;
  router_ctrl_t   [NumTiles-1:0]             ctrl;
  router_status_t [NumTiles-1:0]             status;
  router_events_t [NumTiles-1:0]             events;

  tmw_mesh #(
    .Cfg(TmwCfgDefault)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .local_in_i        (local_in),
    .local_in_credit_o (local_in_credit),
    .local_out_o       (local_out),
    .local_out_credit_i(local_out_credit),
    .dr_o              (dr),
    .local_dead_o      (local_dead),
    .ctrl_i            (ctrl),
    .status_o          (status),
    .events_o          (events)
  );

  // WAIT PROBE
  // While probe_on is set, every cycle of every valid VC front of every router
  // is put in one class: it won the switch, it waits for a credit, a head waits
  // for its output VC, or it requested and lost the switch. Link fronts and
  // local fronts are kept apart.
  bit     probe_on = 1'b0;
  longint probe_won[2], probe_credit[2], probe_vc_busy[2], probe_lost[2], probe_link_busy[NumDirs];
  longint probe_output_used, probe_output_missed;  // an output left idle while some front requested it

  for (genvar t = 0; t < NumTiles; t++) begin : g_probe
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        always @(posedge clk) begin
          if (probe_on && rst_n) begin
            automatic int local_side = (p == Local) ? 1 : 0;
            if (dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.front[p][v].valid) begin
              if (dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.vc_grant[p][v]) probe_won[local_side]++;
              else if (!dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.vc_ready[p][v]) probe_vc_busy[local_side]++;
              else if (!dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.u_sw_alloc.credit_ok[p][v]) probe_credit[local_side]++;
              else probe_lost[local_side]++;
            end
          end
        end
      end
      always @(posedge clk) begin
        if (probe_on && rst_n) begin
          automatic bit wanted = 1'b0;
          for (int q = 0; q < NumPorts; q++) begin
            for (int w = 0; w < NumVcs; w++) begin
              if (dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.u_sw_alloc.request[q][w]
                  && dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.u_sw_alloc.dest_port[q][w][p]) wanted = 1'b1;
            end
          end
          if (dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.out_grant[p]) probe_output_used++;
          else if (wanted) probe_output_missed++;
        end
      end
      if (p < NumDirs) begin : g_link
        always @(posedge clk) begin
          if (probe_on && rst_n && dut.g_row[t/tmw_pkg::MeshX].g_col[t%tmw_pkg::MeshX].u_router.xbar_sel_valid[p]) probe_link_busy[p]++;
        end
      end
    end
  end

  function automatic void probe_clear();
    for (int k = 0; k < 2; k++) begin
      probe_won[k] = 0;
      probe_credit[k] = 0;
      probe_vc_busy[k] = 0;
      probe_lost[k] = 0;
    end
    for (int d = 0; d < NumDirs; d++) probe_link_busy[d] = 0;
    probe_output_used = 0;
    probe_output_missed = 0;
  endfunction

  function automatic void probe_print(int window);
    string side[2] = '{"link", "local"};
    for (int k = 0; k < 2; k++) begin
      longint total = probe_won[k] + probe_credit[k] + probe_vc_busy[k] + probe_lost[k];
      if (total == 0) continue;
      $display("%s input fronts: %.3f won, %.3f wait for a credit, %.3f heads wait for the output VC, %.3f lost the switch",
               side[k], real'(probe_won[k]) / total, real'(probe_credit[k]) / total, real'(probe_vc_busy[k]) / total,
               real'(probe_lost[k]) / total);
    end
    $display("switch: %0d output grants, %0d idle output cycles that a front with credit and VC requested",
             probe_output_used, probe_output_missed);
    $display("link outputs busy: N %.3f E %.3f S %.3f W %.3f of the cycles of links that exist",
             real'(probe_link_busy[0]) / (window * (tmw_pkg::MeshY - 1) * tmw_pkg::MeshX), real'(probe_link_busy[1]) / (window * (tmw_pkg::MeshX - 1) * tmw_pkg::MeshY),
             real'(probe_link_busy[2]) / (window * (tmw_pkg::MeshY - 1) * tmw_pkg::MeshX), real'(probe_link_busy[3]) / (window * (tmw_pkg::MeshX - 1) * tmw_pkg::MeshY));
  endfunction

  // ROUTE STATE ENCODER
  coord_t       ru_router;
  dr_set_t      ru_dr;
  port_e        ru_in_port;
  coord_t       ru_dst;
  alg_e         ru_alg;
  route_state_t ru_state;
  port_e        ru_out_port;
  route_state_t ru_state_out;
  logic         ru_unreachable;

  tmw_route_unit #(
    .Cfg(TmwCfgDefault)
  ) u_route_copy (
    .router_i     (ru_router),
    .dr_i         (ru_dr),
    .in_port_i    (ru_in_port),
    .dst_i        (ru_dst),
    .alg_i        (ru_alg),
    .state_i      (ru_state),
    .out_port_o   (ru_out_port),
    .state_o      (ru_state_out),
    .unreachable_o(ru_unreachable)
  );

  // PACKETS
  class packet;
    int        id;
    int        src;
    int        dst;
    bit        alg;
    int        vc;
    int        expect_vc;  // message class and the routing class of the last link
    bit        may_switch;  // an early hop lets it arrive in class 1 instead
    flit_bus_t flits[$];
    int        expect_tile;  // where the model ejects it
    bit        expect_unreachable;
    bit        strict;  // made after the map settled: must follow the model exactly
    bit        may_be_cut;  // its path crosses a fault made while it was in flight
    int        inject_cycle;
    int        sent;
    int        received;
    int        out_tile;
    bit        done;
    bit        poisoned_end;
    int        answer_flits;  // a request: the length of the answer its target makes
    bit        write;
    bit        answer;  // an answer: its tail completes a transaction
  endclass

  packet pkts[int];
  int    next_id = 1;
  int    switched_early = 0;  // strict packets that arrived in class 1 after an early hop

  // Network interfaces
  int send_q[NumTiles][NumVcs][$];
  int send_credit[NumTiles][NumVcs];
  int active_vc[NumTiles];
  int inject_rate = 100;
  int open_id[NumTiles][NumVcs];
  int sink_occ[NumTiles][NumVcs];
  int sink_due[NumTiles][NumVcs][$];
  int sink_delay_max = 0;
  bit class1_xy = 1'b0;  // XY packets may start on the class 1 VCs
  int ejected_flits = 0;
  int dead_since[NumTiles];

  // Transactions: the local port of a tile as the tile drives it, with the
  // requests of its initiator on the request VCs and the answers of its
  // target on the response VCs
  bit tile_port = 1'b0;
  int side_vc[NumTiles][2];  // VC of the packet each side sends, -1 between packets
  bit prefer_answer[NumTiles];
  int answer_q[$];  // requests whose tail reached the target
  int outstanding[NumTiles][2];  // open transactions of each initiator, [tile][write]
  int completed = 0;

  // Fault map and expected registers
  ref_fault_map_t map_now;
  ref_dr_table_t  dr_model;
  int             ev_drained_total;
  int             ev_died_total;
  int             ev_unreachable_total;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string pkt_name(packet p);
    return $sformatf("packet %0d %s %s->%s", p.id, p.alg ? "YX" : "XY", tile_name(p.src), tile_name(p.dst));
  endfunction

  function automatic coord_t coord_of(int tile);
    coord_t c;
    c.x = CoordW'(tile_x(tile));
    c.y = CoordW'(tile_y(tile));
    return c;
  endfunction

  // WATCHDOG
  initial begin
    wait (rst_n);
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test %s did not end after %0d cycles", test_name, WatchdogCycles);
  end

  // EARLY HOPS
  // A hop into router n may move a class-0 packet to class 1 when it does not
  // move east and every move left after it is west, north or south, whatever
  // the registers of routers beyond n hold
  function automatic bit early_hop(int n, ref_port_e port, int dst, bit alg);
    int nx = tile_x(n);
    int ny = tile_y(n);
    int dx = tile_x(dst);
    int dy = tile_y(dst);
    if (port == RefE) return 1'b0;
    if (alg) return nx >= dx;
    if (nx == dx) begin
      if (ny == dy) return 1'b1;
      if (dy > ny) return int'(dr_model[n][0]) >= dy - ny;
      return int'(dr_model[n][2]) >= ny - dy;
    end
    return ny == dy && nx > dx && int'(dr_model[n][3]) >= nx - dx;
  endfunction

  // PACKET MAKER
  // The network interface routes the first hop with its own router's registers and takes the
  // route state from the route unit, as the source router's neighbour would.
  task automatic make_packet(input int src, input int dst, input bit alg, input int nflits, output int id,
                             input int msg_class = -1);
    ref_step_t    step;
    ref_path_t    path;
    packet        p;
    bit           msg;
    route_state_t state;
    id = 0;
    if (src == dst || map_now.dead_router[src] || map_now.dead_router[dst]) return;
    step = route_step(tile_x(src), tile_y(src), dr_model[src], RefL, tile_x(dst), tile_y(dst), ref_alg_e'(alg),
                      RefStateInit);
    if (step.unreachable) return;
    ru_router = coord_of(src);
    ru_dr = dr_set_t'(dr_model[src]);
    ru_in_port = PortL;
    ru_dst = coord_of(dst);
    ru_alg = alg_e'(alg);
    ru_state = RouteStateInit;
    #1ps;
    state = ru_state_out;
    if (ru_unreachable || int'(ru_out_port) != int'(step.port)) begin
      fail($sformatf("route unit copy and model differ at the source %s for %s", tile_name(src), tile_name(dst)));
    end
    path = walk(dr_model, src, dst, ref_alg_e'(alg));

    p = new();
    p.id = next_id++;
    p.src = src;
    p.dst = dst;
    p.alg = alg;
    msg = (msg_class < 0) ? 1'($urandom_range(1)) : 1'(msg_class);
    p.vc = msg ? int'(VcRsp0) : int'(VcReq0);
    // Class 1 forbids a turn from a column into the west, which XY never makes in a mesh
    // without faults, so such packets can start there and keep the classes free of cycles
    if (class1_xy && alg == 1'b0 && $urandom_range(1)) p.vc = p.vc | 1;
    p.expect_unreachable = (path.outcome == OutUnreachable);
    p.expect_tile = int'(path.router[path.hops]);
    p.expect_vc = p.vc | ((path.hops > 0 && path.cls[path.hops-1]) ? 1 : 0);
    p.may_switch = 1'b0;
    for (int i = 0; i < int'(path.hops); i++) begin
      if ((p.vc & 1) == 0 && !path.cls[i] && early_hop(int'(path.router[i+1]), ref_port_e'(path.port[i]), dst, alg)) begin
        p.may_switch = 1'b1;
      end
    end
    if (path.outcome != OutDelivered && path.outcome != OutUnreachable) fail("routing model gave no outcome");
    p.out_tile = -1;
    if (nflits == 0) nflits = $urandom_range(1, MaxFlits);
    for (int f = 0; f < nflits; f++) begin
      flit_bus_t bus;
      head_t head;
      bus = '0;
      bus.ctrl.valid = 1'b1;
      bus.ctrl.vc = VcW'(p.vc);
      bus.ctrl.alg = alg_e'(alg);
      if (nflits == 1) bus.ctrl.ftype = FlitHeadTail;
      else if (f == 0) bus.ctrl.ftype = FlitHead;
      else if (f == nflits - 1) bus.ctrl.ftype = FlitTail;
      else bus.ctrl.ftype = FlitBody;
      if (f == 0) begin
        bus.ctrl.out_port = port_e'(step.port);
        bus.ctrl.route_state = state;
        head = head_t'({$urandom, $urandom, $urandom, $urandom});
        head.src = tile_t'(src);
        head.dst = tile_t'(dst);
        head.opcode = msg ? OpReadRsp : OpRead;
        head.qos = QosW'($urandom_range(3));
        head.addr[31:0] = 32'(p.id);
        bus.flit.payload = head;
      end else begin
        bus.flit.payload = {$urandom, $urandom, $urandom, 32'(p.id)};
      end
      bus.flit.check = $urandom;
      p.flits.push_back(bus);
    end
    pkts[p.id] = p;
    id = p.id;
  endtask

  task automatic send(input int src, input int dst, input bit alg, input int nflits = 0);
    int id;
    make_packet(src, dst, alg, nflits, id);
    if (id > 0) send_q[src][pkts[id].vc].push_back(id);
  endtask

  // SCOREBOARD
  function automatic void receive(int tile, flit_bus_t bus);
    packet p;
    head_t head;
    int    vc = int'(bus.ctrl.vc);
    int    id;
    if (open_id[tile][vc] < 0) begin
      if (!is_head(bus.ctrl.ftype)) begin
        fail($sformatf("%s VC %0d: %s flit with no packet open", tile_name(tile), vc, bus.ctrl.ftype.name()));
        return;
      end
      head = head_t'(bus.flit.payload);
      id = int'(head.addr[31:0]);
      if (!pkts.exists(id)) begin
        fail($sformatf("%s: head of unknown packet %0d", tile_name(tile), id));
        return;
      end
      p = pkts[id];
      if (p.received != 0) fail($sformatf("%s arrived twice (at %s)", pkt_name(p), tile_name(tile)));
      if (bus.flit != p.flits[0].flit) fail($sformatf("%s: head changed", pkt_name(p)));
      if (bus.ctrl.poison) fail($sformatf("%s: head poisoned", pkt_name(p)));
      if (int'(bus.ctrl.vc) / 2 != p.vc / 2) fail($sformatf("%s delivered on VC %0d, sent on %0d", pkt_name(p), bus.ctrl.vc, p.vc));
      p.out_tile = tile;
      if (p.strict) begin
        if (int'(bus.ctrl.vc) != p.expect_vc && p.may_switch && int'(bus.ctrl.vc) == (p.vc | 1)) begin
          switched_early++;
        end else if (int'(bus.ctrl.vc) != p.expect_vc) begin
          fail($sformatf("%s delivered on VC %0d, model says %0d%s", pkt_name(p), bus.ctrl.vc, p.expect_vc,
                         p.may_switch ? " or, after an early hop, the class 1 VC" : ""));
        end
        if (tile != p.expect_tile || bus.ctrl.unreachable != p.expect_unreachable) begin
          fail($sformatf("%s ejected at %s unreachable %0b, model says %s unreachable %0b", pkt_name(p), tile_name(tile),
                         bus.ctrl.unreachable, tile_name(p.expect_tile), p.expect_unreachable));
        end
      end else if (tile != p.dst && !bus.ctrl.unreachable) begin
        fail($sformatf("%s ejected at %s without the verdict", pkt_name(p), tile_name(tile)));
      end else if (tile == p.dst && bus.ctrl.unreachable) begin
        fail($sformatf("%s reached its destination with the verdict", pkt_name(p)));
      end
      p.received = 1;
      if (is_tail(bus.ctrl.ftype)) begin
        p.done = 1'b1;
        complete(p);
      end else begin
        open_id[tile][vc] = id;
      end
      return;
    end
    p = pkts[open_id[tile][vc]];
    if (is_head(bus.ctrl.ftype)) begin
      fail($sformatf("%s VC %0d: head while %s is open", tile_name(tile), vc, pkt_name(p)));
      return;
    end
    if (bus.ctrl.poison) begin
      // A cut packet is closed by a poisoned tail
      if (bus.ctrl.ftype != FlitTail) fail($sformatf("%s: poisoned %s flit", pkt_name(p), bus.ctrl.ftype.name()));
      if (!p.may_be_cut) fail($sformatf("%s closed by a poisoned tail, but no fault lay on its path", pkt_name(p)));
      p.poisoned_end = 1'b1;
      p.received++;
      p.done = 1'b1;
      open_id[tile][vc] = -1;
      return;
    end
    if (p.received >= p.flits.size()) begin
      fail($sformatf("%s: extra flit", pkt_name(p)));
      return;
    end
    if (bus.ctrl.ftype != p.flits[p.received].ctrl.ftype || bus.flit != p.flits[p.received].flit) begin
      fail($sformatf("%s: flit %0d differs", pkt_name(p), p.received));
    end
    p.received++;
    if (is_tail(bus.ctrl.ftype)) begin
      p.done = 1'b1;
      open_id[tile][vc] = -1;
      complete(p);
    end
  endfunction

  // A request that arrives whole waits for its answer, an answer closes its transaction
  function automatic void complete(packet p);
    if (p.answer_flits > 0 && p.out_tile == p.dst) answer_q.push_back(p.id);
    if (p.answer) begin
      outstanding[p.dst][p.write]--;
      completed++;
    end
  endfunction

  // NETWORK INTERFACE MODELS
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int t = 0; t < NumTiles; t++) begin
        if (local_dead[t] && dead_since[t] < 0) dead_since[t] = cycle;
        // A flit already in the output register when the kill lands may still leave
        if (local_out[t].ctrl.valid && dead_since[t] >= 0 && cycle > dead_since[t]) begin
          fail($sformatf("killed router %s delivers", tile_name(t)));
        end else if (local_out[t].ctrl.valid) begin
          int v;
          v = int'(local_out[t].ctrl.vc);
          sink_occ[t][v]++;
          if (sink_occ[t][v] > VcDepth) fail($sformatf("%s overran local VC %0d", tile_name(t), v));
          // The tile takes the flit at the end of this cycle and frees the slot from the next
          sink_due[t][v].push_back(cycle + 1 + $urandom_range(sink_delay_max));
          ejected_flits++;
          receive(t, local_out[t]);
        end
        for (int v = 0; v < NumVcs; v++) if (local_in_credit[t][v]) send_credit[t][v]++;
        ev_drained_total += $countones(events[t].drained);
        ev_died_total += $countones(events[t].port_died);
        ev_unreachable_total += events[t].unreachable;
      end
    end
    drive();
  end

  function automatic void drive();
    for (int t = 0; t < NumTiles; t++) begin
      int choices[$];
      int v;
      packet p;
      choices.delete();
      local_in[t] = '0;
      local_out_credit[t] = '0;
      if (!rst_n) continue;

      // One credit a cycle back to the router
      for (int k = 0; k < NumVcs; k++) begin
        int u;
        u = (k + cycle) % NumVcs;
        if (sink_due[t][u].size() > 0 && sink_due[t][u][0] <= cycle) begin
          void'(sink_due[t][u].pop_front());
          local_out_credit[t][u] = 1'b1;
          sink_occ[t][u]--;
          break;
        end
      end

      if (local_dead[t] || $urandom_range(99) >= inject_rate) continue;
      if (tile_port) begin
        // Round robin between the initiator and the target, flit by flit
        int request_vc = side_next(t, 0);
        int answer_vc = side_next(t, 1);
        bit take_answer = answer_vc >= 0 && (request_vc < 0 || prefer_answer[t]);
        if (request_vc < 0 && answer_vc < 0) continue;
        v = take_answer ? answer_vc : request_vc;
        prefer_answer[t] = !take_answer;
      end else if (active_vc[t] >= 0 && send_credit[t][active_vc[t]] > 0 && $urandom_range(3) != 0) begin
        v = active_vc[t];
      end else begin
        for (int u = 0; u < NumVcs; u++) if (send_q[t][u].size() > 0 && send_credit[t][u] > 0) choices.push_back(u);
        if (choices.size() == 0) continue;
        v = choices[$urandom_range(choices.size() - 1)];
      end
      p = pkts[send_q[t][v][0]];
      local_in[t] = p.flits[p.sent];
      if (p.sent == 0) p.inject_cycle = cycle;
      p.sent++;
      send_credit[t][v]--;
      if (p.sent == p.flits.size()) begin
        void'(send_q[t][v].pop_front());
        active_vc[t] = -1;
        side_vc[t][v/2] = -1;
      end else begin
        active_vc[t] = v;
        side_vc[t][v/2] = v;
      end
    end
  endfunction

  // The VC that one side of a tile sends on next: the packet it has begun, or
  // the first VC of its message class with a packet and a credit
  function automatic int side_next(int t, int side);
    if (side_vc[t][side] >= 0) return send_credit[t][side_vc[t][side]] > 0 ? side_vc[t][side] : -1;
    for (int u = 2 * side; u < 2 * side + 2; u++) begin
      if (send_q[t][u].size() > 0 && send_credit[t][u] > 0) return u;
    end
    return -1;
  endfunction

  // TARGETS
  // The target of a request makes its answer after the tail has arrived, on
  // the algorithm opposite to the request's, so that it comes back over the
  // links the request used. The answers are made after the network interface
  // models have run, before the next cycle starts.
  initial begin
    forever begin
      @(negedge clk);
      #4;
      while (answer_q.size() > 0) begin
        automatic packet q = pkts[answer_q.pop_front()];
        int id;
        make_packet(q.dst, q.src, !q.alg, q.answer_flits, id, 1);
        if (id == 0) begin
          fail($sformatf("%s: no answer could be made", pkt_name(q)));
          continue;
        end
        pkts[id].answer = 1'b1;
        pkts[id].write = q.write;
        send_q[q.dst][pkts[id].vc].push_back(id);
      end
    end
  end

  // CONTROL
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
    #2;
  endtask

  task automatic reset_mesh();
    rst_n = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      ctrl[t] = '0;
      ctrl[t].ue_threshold = TmwCfgDefault.limits.ue_threshold;
      ctrl[t].hb_timeout = TmwCfgDefault.limits.hb_timeout;
      ctrl[t].age_threshold = TmwCfgDefault.limits.age_threshold;
      active_vc[t] = -1;
      dead_since[t] = -1;
      side_vc[t] = '{-1, -1};
      prefer_answer[t] = 1'b0;
      outstanding[t] = '{0, 0};
      for (int v = 0; v < NumVcs; v++) begin
        send_credit[t][v] = VcDepth;
        open_id[t][v] = -1;
        sink_occ[t][v] = 0;
      end
    end
    map_now = '0;
    dr_model = compute_dr(map_now);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(6);
    check_dr_all("after reset");
  endtask

  function automatic void check_dr_all(string when);
    for (int t = 0; t < NumTiles; t++) begin
      if (dr[t] != dr_set_t'(dr_model[t])) begin
        fail($sformatf("%s: %s holds N%0d E%0d S%0d W%0d, model N%0d E%0d S%0d W%0d", when, tile_name(t), dr[t][0],
                       dr[t][1], dr[t][2], dr[t][3], dr_model[t][0], dr_model[t][1], dr_model[t][2], dr_model[t][3]));
      end
    end
  endfunction

  function automatic int queued();
    int n = answer_q.size();
    for (int t = 0; t < NumTiles; t++) for (int v = 0; v < NumVcs; v++) n += send_q[t][v].size();
    return n;
  endfunction

  // Wait until every packet that can still arrive has arrived
  task automatic drain(int limit);
    int waited = 0;
    int open;
    do begin
      wait_cycles(10);
      waited += 10;
      open = queued();
      foreach (pkts[id]) if (!pkts[id].done && !pkts[id].may_be_cut) open++;
    end while (open > 0 && waited < limit);
    wait_cycles(60);
  endtask

  function automatic void final_checks();
    int delivered = 0, ejected = 0, cut_closed = 0, lost = 0;
    foreach (pkts[id]) begin
      packet p;
      p = pkts[id];
      if (p.sent == 0 && map_now.dead_router[p.src]) continue;
      if (p.done) begin
        if (p.poisoned_end) cut_closed++;
        else if (p.out_tile == p.dst) delivered++;
        else ejected++;
        continue;
      end
      if (p.may_be_cut && p.received == 0) begin
        lost++;
        continue;
      end
      // The network interface of a killed router drops what its router left half delivered
      if (p.may_be_cut && p.out_tile >= 0 && map_now.dead_router[p.out_tile]) begin
        lost++;
        continue;
      end
      fail($sformatf("%s never completed (%0d of %0d flits sent, %0d received%s)", pkt_name(p), p.sent, p.flits.size(),
                     p.received, p.may_be_cut ? ", cut by the fault" : ""));
    end
    for (int t = 0; t < NumTiles; t++) begin
      if (map_now.dead_router[t]) continue;
      if (local_dead[t]) fail($sformatf("local_dead_o of live router %s is high", tile_name(t)));
      for (int v = 0; v < NumVcs; v++) begin
        if (open_id[t][v] >= 0) fail($sformatf("%s local VC %0d left open by packet %0d", tile_name(t), v, open_id[t][v]));
        if (send_credit[t][v] != VcDepth) fail($sformatf("%s local input VC %0d holds %0d credits", tile_name(t), v,
                                                         send_credit[t][v]));
      end
      if (status[t].vcs_empty != '1) fail($sformatf("%s reports VCs not empty (%b) at the end", tile_name(t),
                                                    status[t].vcs_empty));
    end
    $display("packets: %0d delivered, %0d ejected with the verdict, %0d closed by a poisoned tail, %0d drained by the fault",
             delivered, ejected, cut_closed, lost);
    $display("events: %0d flits drained, %0d unreachable verdicts", ev_drained_total, ev_unreachable_total);
    $display("early switch: %0d strict packets arrived in class 1 where the model's path stays in class 0", switched_early);
  endfunction


  `include "tb_mesh_tests.svh"

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    $display("tb_mesh: test %s, seed %0d", test_name, seed);
    reset_mesh();
    run_test(test_name);
    final_checks();
    if (errors == 0) begin
      $display("PASS tb_mesh %s", test_name);
    end else begin
      $error("tb_mesh %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
