// Router smoke test: packets on every port pair of one router, then a full-rate VC stream over two routers.
module tb_router_smoke;
  import tmw_pkg::*;

  localparam int unsigned NumRouters = 3;  // 0 alone, 1 and 2 joined east to west
  localparam tile_t SingleTile = tile_t'(5);
  localparam tile_t ChainWestTile = tile_t'(5);
  localparam tile_t ChainEastTile = tile_t'(6);
  localparam int unsigned PacketsPerPair = 4;
  localparam int unsigned StreamPackets = 40;
  localparam int unsigned StreamFlitsPerPacket = 5;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned SourceLatency = 3;
  localparam int unsigned HopLatency = 4;
  localparam int unsigned IdLsb = 24;  // packet identifier inside the address field

  typedef struct {
    int unsigned    id;
    int unsigned    router;
    port_e          in_port;
    port_e          out_port;
    logic [VcW-1:0] vc;
    logic [VcW-1:0] out_vc;
    port_e          next_port;
    flit_bus_t      flits[$];
  } packet_t;

  function automatic tile_t router_tile(int unsigned r);
    return (r == 2) ? ChainEastTile : ((r == 1) ? ChainWestTile : SingleTile);
  endfunction

  function automatic dr_set_t edge_drs(tile_t tile);
    dr_set_t drs;
    for (int d = 0; d < NumDirs; d++) drs[d] = edge_distance(tile_coord(tile), port_e'(d));
    return drs;
  endfunction

  // Fault-free dimension-order route, written apart from the route unit
  function automatic port_e reference_route(coord_t here, coord_t dst, alg_e alg);
    logic x_first;
    x_first = alg == AlgXy || dst.y == here.y;
    if (x_first && dst.x > here.x) return PortE;
    if (x_first && dst.x < here.x) return PortW;
    if (dst.y > here.y) return PortN;
    if (dst.y < here.y) return PortS;
    if (dst.x > here.x) return PortE;
    if (dst.x < here.x) return PortW;
    return PortL;
  endfunction

  function automatic coord_t step(coord_t c, port_e p);
    coord_t n;
    n = c;
    case (p)
      PortN:   n.y = c.y + 1;
      PortS:   n.y = c.y - 1;
      PortE:   n.x = c.x + 1;
      PortW:   n.x = c.x - 1;
      default: n = c;
    endcase
    return n;
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors < 30) $error("%s", msg);
  endfunction

  // ROUTERS
  link_fwd_t      [NumRouters-1:0][NumDirs-1:0] fwd_in;
  link_fwd_t      [NumRouters-1:0][NumDirs-1:0] fwd_out;
  link_bwd_t      [NumRouters-1:0][NumDirs-1:0] bwd_in;
  link_bwd_t      [NumRouters-1:0][NumDirs-1:0] bwd_out;
  link_mirror_t   [NumRouters-1:0][NumDirs-1:0] mirror_in;
  link_mirror_t   [NumRouters-1:0][NumDirs-1:0] mirror_out;
  flit_bus_t      [NumRouters-1:0]              local_in;
  logic           [NumRouters-1:0][NumVcs-1:0]  local_in_credit;
  flit_bus_t      [NumRouters-1:0]              local_out;
  logic           [NumRouters-1:0][NumVcs-1:0]  local_out_credit;
  dr_set_t        [NumRouters-1:0]              router_dr;
  logic           [NumRouters-1:0]              local_dead;
  router_ctrl_t                                 ctrl;
  router_status_t [NumRouters-1:0]              status;
  router_events_t [NumRouters-1:0]              events;

  always_comb begin
    ctrl = '0;
    ctrl.ue_threshold = 8'd4;
    ctrl.hb_timeout = 8'd16;
    ctrl.age_threshold = 8'd64;
  end

  for (genvar r = 0; r < NumRouters; r++) begin : g_router
    tmw_router #(
      .Tile(router_tile(r))
    ) u_router (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .fwd_i             (fwd_in[r]),
      .fwd_o             (fwd_out[r]),
      .bwd_i             (bwd_in[r]),
      .bwd_o             (bwd_out[r]),
      .mirror_i          (mirror_in[r]),
      .mirror_o          (mirror_out[r]),
      .local_in_i        (local_in[r]),
      .local_in_credit_o (local_in_credit[r]),
      .local_out_o       (local_out[r]),
      .local_out_credit_i(local_out_credit[r]),
      .dr_o              (router_dr[r]),
      .local_dead_o      (local_dead[r]),
      .ctrl_i            (ctrl),
      .status_o          (status[r]),
      .events_o          (events[r])
    );
  end

  // LINKS AND PEERS
  // Router 1 east meets router 2 west; every other link port has a peer model.
  flit_bus_t   [NumRouters-1:0][NumDirs-1:0] peer_tx;
  logic        [NumRouters-1:0][NumDirs-1:0][NumVcs-1:0] peer_credit;
  flit_bus_t   [NumRouters-1:0][NumDirs-1:0] peer_rx;
  int unsigned peer_errors[NumRouters][NumDirs];
  int unsigned credit_delay_max = 4;

  for (genvar r = 0; r < NumRouters; r++) begin : g_links
    for (genvar d = 0; d < NumDirs; d++) begin : g_dir
      if (r == 1 && d == PortE) begin : g_chain_east
        assign fwd_in[1][PortE] = fwd_out[2][PortW];
        assign bwd_in[1][PortE] = bwd_out[2][PortW];
        assign mirror_in[1][PortE] = mirror_out[2][PortW];
        assign peer_credit[r][d] = '0;
        assign peer_rx[r][d] = '0;
        assign peer_errors[r][d] = 0;
      end else if (r == 2 && d == PortW) begin : g_chain_west
        assign fwd_in[2][PortW] = fwd_out[1][PortE];
        assign bwd_in[2][PortW] = bwd_out[1][PortE];
        assign mirror_in[2][PortW] = mirror_out[1][PortE];
        assign peer_credit[r][d] = '0;
        assign peer_rx[r][d] = '0;
        assign peer_errors[r][d] = 0;
      end else begin : g_peer
        tb_link_peer u_peer (
          .clk_i             (clk),
          .rst_ni            (rst_n),
          .fwd_o             (fwd_in[r][d]),
          .bwd_o             (bwd_in[r][d]),
          .mirror_o          (mirror_in[r][d]),
          .fwd_i             (fwd_out[r][d]),
          .bwd_i             (bwd_out[r][d]),
          .mirror_i          (mirror_out[r][d]),
          .peer_dr_i         (edge_drs(coord_tile(step(tile_coord(router_tile(r)), port_e'(d))))),
          .router_dr_i       (edge_drs(router_tile(r))),
          .tx_i              (peer_tx[r][d]),
          .tx_credit_o       (peer_credit[r][d]),
          .rx_o              (peer_rx[r][d]),
          .credit_delay_max_i(credit_delay_max),
          .errors_o          (peer_errors[r][d])
        );
      end
    end
  end

  // SOURCES
  // One queue of flits a router input and VC; a flit leaves when its VC has a
  // credit, and the VC is picked at random among the ready ones.
  flit_bus_t   source_q[NumRouters][NumPorts][NumVcs][$];
  int unsigned local_credit_count[NumRouters][NumVcs];
  int unsigned stream_sent_cycle[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_tx <= '0;
      local_in <= '0;
      for (int r = 0; r < NumRouters; r++) begin
        for (int v = 0; v < NumVcs; v++) local_credit_count[r][v] = VcDepth;
      end
    end else begin
      for (int r = 0; r < NumRouters; r++) begin
        for (int p = 0; p < NumPorts; p++) begin
          logic [NumVcs-1:0] ready;
          int unsigned pick;
          int unsigned start;
          ready = '0;
          for (int v = 0; v < NumVcs; v++) begin
            if (source_q[r][p][v].size() == 0) continue;
            if (p == PortL) begin
              int unsigned in_use;
              in_use = (local_in[r].ctrl.valid && local_in[r].ctrl.vc == VcW'(v)) ? 1 : 0;
              ready[v] = local_credit_count[r][v] > in_use;
            end else begin
              ready[v] = peer_credit[r][p][v];
            end
          end

          // Local credits are counted here because the tile has no peer model
          if (p == PortL) begin
            for (int v = 0; v < NumVcs; v++) begin
              if (local_in[r].ctrl.valid && local_in[r].ctrl.vc == VcW'(v)) begin
                local_credit_count[r][v]--;
              end
              if (local_in_credit[r][v]) local_credit_count[r][v]++;
              if (local_credit_count[r][v] > VcDepth) begin
                fail($sformatf("router %0d returned a local credit beyond the depth", r));
              end
            end
          end

          pick = NumVcs;
          start = $urandom_range(NumVcs - 1);
          for (int k = 0; k < NumVcs; k++) begin
            int unsigned v;
            v = (start + k) % NumVcs;
            if (pick == NumVcs && ready[v]) pick = v;
          end

          if (p == PortL) begin
            local_in[r] <= '0;
            if (pick != NumVcs) begin
              local_in[r] <= source_q[r][p][pick].pop_front();
              if (r == 1) stream_sent_cycle.push_back(cycle + 1);
            end
          end else begin
            peer_tx[r][p] <= '0;
            if (pick != NumVcs) peer_tx[r][p] <= source_q[r][p][pick].pop_front();
          end
        end
      end
    end
  end

  // SCOREBOARD
  // Expected packets wait per router output. A head picks its packet by the
  // identifier in the payload, the rest of the packet must follow on the same
  // output VC in order.
  packet_t expected[NumRouters][NumPorts][$];
  packet_t current[NumRouters][NumPorts][NumVcs];
  logic    current_open[NumRouters][NumPorts][NumVcs];
  int unsigned current_index[NumRouters][NumPorts][NumVcs];
  int unsigned delivered_flits = 0;
  int unsigned stream_seen_cycle[$];

  function automatic int unsigned payload_id(flit_t flit);
    return flit.payload[IdLsb+:24];
  endfunction

  task automatic receive(int unsigned r, int unsigned o, flit_bus_t bus);
    logic [VcW-1:0] w;
    w = bus.ctrl.vc;
    if (bus.ctrl.ftype == FlitConfig) begin
      fail($sformatf("router %0d port %0d sent a config flit", r, o));
      return;
    end
    if (bus.ctrl.poison) fail($sformatf("router %0d port %0d sent a poisoned flit", r, o));
    if (is_head(bus.ctrl.ftype)) begin
      int found;
      found = -1;
      if (current_open[r][o][w])
        fail($sformatf("router %0d port %0d VC %0d: head inside a packet", r, o, w));
      for (int i = 0; i < expected[r][o].size(); i++) begin
        if (found < 0 && payload_id(expected[r][o][i].flits[0].flit) == payload_id(bus.flit))
          found = i;
      end
      if (found < 0) begin
        fail($sformatf("router %0d port %0d: unexpected head id %0d", r, o, payload_id(bus.flit)));
        return;
      end
      current[r][o][w] = expected[r][o][found];
      expected[r][o].delete(found);
      current_open[r][o][w] = 1'b1;
      current_index[r][o][w] = 0;
      if (current[r][o][w].out_vc != w) begin
        fail($sformatf(
             "packet %0d left on VC %0d, expected %0d",
             current[r][o][w].id,
             w,
             current[r][o][w].out_vc
             ));
      end
      if (o != PortL && (bus.ctrl.out_port != current[r][o][w].next_port || bus.ctrl.unreachable)) begin
        fail($sformatf(
             "packet %0d: lookahead port %0d unreachable %0d, expected port %0d",
             current[r][o][w].id,
             bus.ctrl.out_port,
             bus.ctrl.unreachable,
             current[r][o][w].next_port
             ));
      end
    end
    if (!current_open[r][o][w]) begin
      fail($sformatf("router %0d port %0d VC %0d: flit outside a packet", r, o, w));
      return;
    end
    begin
      flit_bus_t want;
      want = current[r][o][w].flits[current_index[r][o][w]];
      if (bus.flit != want.flit || bus.ctrl.ftype != want.ctrl.ftype) begin
        fail($sformatf("packet %0d flit %0d differs", current[r][o][w].id, current_index[r][o][w]));
      end
    end
    current_index[r][o][w]++;
    delivered_flits++;
    if (r == 2) stream_seen_cycle.push_back(cycle);
    if (is_tail(bus.ctrl.ftype)) begin
      current_open[r][o][w] = 1'b0;
      if (current_index[r][o][w] != current[r][o][w].flits.size()) begin
        fail($sformatf("packet %0d ended early", current[r][o][w].id));
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_out_credit <= '0;
    end else begin
      for (int r = 0; r < NumRouters; r++) begin
        for (int d = 0; d < NumDirs; d++) begin
          if (peer_rx[r][d].ctrl.valid) receive(r, d, peer_rx[r][d]);
        end
        // The tile takes every flit at once and returns its credit in the next cycle
        local_out_credit[r] <= '0;
        if (local_out[r].ctrl.valid) begin
          receive(r, PortL, local_out[r]);
          local_out_credit[r][local_out[r].ctrl.vc] <= 1'b1;
        end
      end
    end
  end

  // PACKET BUILDER
  int unsigned next_id = 1;

  task automatic add_packet(int unsigned r, port_e in_port, port_e out_port, logic [VcW-1:0] vc,
                            coord_t dst, alg_e alg, int unsigned length, int unsigned deliver_r,
                            port_e deliver_port, port_e next_port, logic [VcW-1:0] out_vc);
    packet_t pkt;
    head_t   header;
    pkt.id = next_id++;
    pkt.router = deliver_r;
    pkt.in_port = in_port;
    pkt.out_port = deliver_port;
    pkt.vc = vc;
    pkt.out_vc = out_vc;
    pkt.next_port = next_port;
    for (int i = 0; i < length; i++) begin
      flit_bus_t f;
      f = '0;
      f.ctrl.valid = 1'b1;
      f.ctrl.vc = vc;
      if (length == 1) f.ctrl.ftype = FlitHeadTail;
      else if (i == 0) f.ctrl.ftype = FlitHead;
      else if (i == length - 1) f.ctrl.ftype = FlitTail;
      else f.ctrl.ftype = FlitBody;
      for (int k = 0; k < PayloadW / 32; k++) f.flit.payload[k*32+:32] = $urandom();
      f.flit.check = $urandom();
      if (i == 0) begin
        header = head_t'(f.flit.payload);
        header.dst = coord_tile(dst);
        header.qos = QosW'($urandom_range(NumQos - 1));
        f.flit.payload = PayloadW'(header);
        f.ctrl.alg = alg;
        f.ctrl.out_port = out_port;
        f.ctrl.route_state = RouteStateInit;
      end
      f.flit.payload[IdLsb+:24] = 24'(pkt.id);
      pkt.flits.push_back(f);
    end
    // The expected copy carries the outgoing VC
    expected[deliver_r][deliver_port].push_back(pkt);
    foreach (pkt.flits[i]) source_q[r][in_port][vc].push_back(pkt.flits[i]);
  endtask

  // Destination behind each output of the lone router, one hop past it
  function automatic coord_t target_for(coord_t here, port_e out_port);
    case (out_port)
      PortN:   return step(step(here, PortN), PortN);
      PortE:   return step(step(here, PortE), PortE);
      PortS:   return step(here, PortS);
      PortW:   return step(here, PortW);
      default: return here;
    endcase
  endfunction

  // TESTS
  task automatic wait_drained(int unsigned limit);
    int unsigned start;
    logic busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int r = 0; r < NumRouters; r++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (expected[r][p].size() != 0) busy = 1'b1;
          for (int v = 0; v < NumVcs; v++) if (source_q[r][p][v].size() != 0) busy = 1'b1;
        end
      end
    end while (busy && cycle - start < limit);
    if (busy) fail("traffic did not drain");
    repeat (20) @(posedge clk);
  endtask

  task automatic run_port_pairs();
    coord_t here;
    here = tile_coord(SingleTile);
    for (int p = 0; p < NumPorts; p++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (p == o && p != PortL) continue;
        for (int k = 0; k < PacketsPerPair; k++) begin
          logic [VcW-1:0] vc;
          logic [VcW-1:0] out_vc;
          coord_t dst;
          port_e next_port;
          alg_e alg;
          vc = VcW'($urandom_range(NumVcs - 1));
          out_vc = {vc[1], class_after(vc[0], port_e'(p), port_e'(o))};
          dst = target_for(here, port_e'(o));
          alg = alg_e'($urandom_range(1));
          next_port = (o == PortL) ? PortL : reference_route(step(here, port_e'(o)), dst, alg);
          add_packet(0, port_e'(p), port_e'(o), vc, dst, alg, 1 + $urandom_range(MaxDataFlits), 0,
                     port_e'(o), next_port, out_vc);
        end
      end
    end
    wait_drained(5000);
    for (int r = 0; r < NumRouters; r++) begin
      if (status[r].dead != '0) fail($sformatf("router %0d declared a port dead", r));
      if (events[r].uncorrectable != '0) fail("uncorrectable event without a fault");
    end
    $display("port pairs: %0d flits delivered", delivered_flits);
  endtask

  // One request VC from the west router's tile to the east router's tile
  task automatic run_stream();
    coord_t dst;
    int unsigned first;
    dst = tile_coord(ChainEastTile);
    credit_delay_max = 0;
    stream_sent_cycle.delete();
    stream_seen_cycle.delete();
    for (int k = 0; k < StreamPackets; k++) begin
      add_packet(1, PortL, PortE, VcReq0, dst, AlgXy, StreamFlitsPerPacket, 2, PortL, PortL,
                 VcReq0);
    end
    wait_drained(5000);
    if (stream_seen_cycle.size() != StreamPackets * StreamFlitsPerPacket) begin
      fail($sformatf("stream delivered %0d flits", stream_seen_cycle.size()));
      return;
    end
    first = stream_seen_cycle[0];
    if (stream_sent_cycle[0] + SourceLatency + HopLatency != first) begin
      fail($sformatf(
           "zero-load latency %0d cycles, expected %0d",
           first - stream_sent_cycle[0],
           SourceLatency + HopLatency
           ));
    end
    for (int i = 1; i < stream_seen_cycle.size(); i++) begin
      if (stream_seen_cycle[i] != first + i) begin
        fail(
            $sformatf(
            "stream flit %0d arrived in cycle %0d, expected %0d", i, stream_seen_cycle[i], first + i
            ));
        break;
      end
    end
    $display("stream: %0d flits in %0d cycles", stream_seen_cycle.size(),
             stream_seen_cycle[$] - first + 1);
  endtask

  initial begin
    for (int r = 0; r < NumRouters; r++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) current_open[r][p][v] = 1'b0;
      end
    end
    // Reset is asserted before the first clock edge, as the asynchronous reset of the chip
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    run_port_pairs();
    run_stream();
    for (int r = 0; r < NumRouters; r++) begin
      for (int d = 0; d < NumDirs; d++) errors += peer_errors[r][d];
    end
    if (errors == 0) $display("PASS tb_router_smoke");
    else $error("FAIL tb_router_smoke: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

endmodule
