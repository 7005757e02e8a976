// Router smoke test: every port pair, link errors and a frozen link on one router, and a full-rate VC over two routers.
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
    bit             may_switch;  // early hop, class 1 is right as well
    port_e          next_port;
    bit             next_unreachable;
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

  // Early hop of the routing note on a fault-free mesh: never east, Extended-YX
  // at or east of the destination column, Extended-XY into the destination
  // column, or into the destination row east of the destination. A fault only
  // lowers the registers, so with faults this allows more than the router.
  function automatic bit early_fault_free(coord_t here, port_e out_port, coord_t dst, alg_e alg);
    coord_t next;
    if (out_port inside {PortE, PortL}) return 1'b0;
    next = step(here, out_port);
    if (alg == AlgYx) return next.x >= dst.x;
    return next.x == dst.x || (next.y == dst.y && next.x > dst.x);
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
  logic           [NumRouters-1:0][NumDirs-1:0] empty_out;
  logic           [NumRouters-1:0][NumDirs-1:0] empty_in;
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
      .vcs_empty_o       (empty_out[r]),
      .neighbor_vcs_empty_i(empty_in[r]),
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
  logic [CtrlCodeW-1:0] peer_ctrl_flip[NumRouters][NumDirs];
  logic [FlitCodeW-1:0] peer_flit_flip[NumRouters][NumDirs];
  logic peer_freeze[NumRouters][NumDirs];
  logic peer_check[NumRouters][NumDirs];
  logic peer_credits_full[NumRouters][NumDirs];
  dr_set_t [NumRouters-1:0] router_dr_past;

  // A mirror word carries the domain registers of the cycle before
  always @(posedge clk) router_dr_past <= router_dr;

  for (genvar r = 0; r < NumRouters; r++) begin : g_links
    for (genvar d = 0; d < NumDirs; d++) begin : g_dir
      if (r == 1 && d == PortE) begin : g_chain_east
        assign fwd_in[1][PortE] = fwd_out[2][PortW];
        assign bwd_in[1][PortE] = bwd_out[2][PortW];
        assign mirror_in[1][PortE] = mirror_out[2][PortW];
        assign empty_in[1][PortE] = empty_out[2][PortW];
        assign peer_credit[r][d] = '0;
        assign peer_rx[r][d] = '0;
        assign peer_errors[r][d] = 0;
        assign peer_credits_full[r][d] = 1'b1;
      end else if (r == 2 && d == PortW) begin : g_chain_west
        assign fwd_in[2][PortW] = fwd_out[1][PortE];
        assign bwd_in[2][PortW] = bwd_out[1][PortE];
        assign mirror_in[2][PortW] = mirror_out[1][PortE];
        assign empty_in[2][PortW] = empty_out[1][PortE];
        assign peer_credit[r][d] = '0;
        assign peer_rx[r][d] = '0;
        assign peer_errors[r][d] = 0;
        assign peer_credits_full[r][d] = 1'b1;
      end else begin : g_peer
        assign empty_in[r][d] = 1'b1;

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
          .router_dr_i       (router_dr_past[r]),
          .tx_i              (peer_tx[r][d]),
          .tx_credit_o       (peer_credit[r][d]),
          .rx_o              (peer_rx[r][d]),
          .credit_delay_max_i(credit_delay_max),
          .ctrl_flip_i       (peer_ctrl_flip[r][d]),
          .flit_flip_i       (peer_flit_flip[r][d]),
          .freeze_i          (peer_freeze[r][d]),
          .rx_check_i        (peer_check[r][d]),
          .credits_full_o    (peer_credits_full[r][d]),
          .errors_o          (peer_errors[r][d])
        );
      end
    end
  end

  // SOURCES
  // One queue of flits a router input and VC; a flit leaves when its VC has a
  // credit, and the VC is picked at random among the ready ones.
  flit_bus_t   source_q[NumRouters][NumPorts][NumVcs][$];
  logic [CtrlCodeW-1:0] source_ctrl_flip_q[NumRouters][NumPorts][NumVcs][$];
  logic [FlitCodeW-1:0] source_flit_flip_q[NumRouters][NumPorts][NumVcs][$];
  logic freeze_after[NumRouters][NumPorts];  // freeze the link after its queues run dry
  int unsigned local_credit_count[NumRouters][NumVcs];
  int unsigned stream_sent_cycle[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_tx <= '0;
      local_in <= '0;
      for (int r = 0; r < NumRouters; r++) begin
        for (int d = 0; d < NumDirs; d++) begin
          peer_ctrl_flip[r][d] <= '0;
          peer_flit_flip[r][d] <= '0;
        end
      end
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
            logic empty;
            peer_tx[r][p] <= '0;
            peer_ctrl_flip[r][p] <= '0;
            peer_flit_flip[r][p] <= '0;
            if (pick != NumVcs) begin
              peer_tx[r][p] <= source_q[r][p][pick].pop_front();
              peer_ctrl_flip[r][p] <= source_ctrl_flip_q[r][p][pick].pop_front();
              peer_flit_flip[r][p] <= source_flit_flip_q[r][p][pick].pop_front();
            end
            empty = 1'b1;
            for (int v = 0; v < NumVcs; v++) if (source_q[r][p][v].size() != 0) empty = 1'b0;
            // Frozen right behind the last flit, so the bundle holds that flit's codeword
            if (freeze_after[r][p] && empty && pick != NumVcs) peer_freeze[r][p] <= 1'b1;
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
  int unsigned early_seen[2];  // heads on an early hop, by the class they left in
  int unsigned local_due[NumRouters][NumVcs][$];
  int unsigned cfg_expected[NumRouters][NumPorts];
  logic [DrW:0] cfg_count[NumRouters][NumPorts];
  int unsigned stream_seen_cycle[$];

  function automatic int unsigned payload_id(flit_t flit);
    return flit.payload[IdLsb+:24];
  endfunction

  task automatic receive(int unsigned r, int unsigned o, flit_bus_t bus);
    logic [VcW-1:0] w;
    w = bus.ctrl.vc;
    if (bus.ctrl.ftype == FlitConfig) begin
      cfg_flit_t cfg;
      cfg = cfg_flit_t'(bus.flit.payload[$bits(cfg_flit_t)-1:0]);
      if (cfg_expected[r][o] == 0) begin
        fail($sformatf("router %0d port %0d sent an unexpected config flit", r, o));
      end else if (cfg.count != cfg_count[r][o] || cfg.epoch != 1'b0) begin
        fail($sformatf("router %0d port %0d: config count %0d epoch %0d", r, o, cfg.count, cfg.epoch
             ));
      end else begin
        cfg_expected[r][o]--;
      end
      return;
    end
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
      if (current[r][o][w].may_switch) early_seen[w[0]]++;
      if (current[r][o][w].out_vc != w
          && !(current[r][o][w].may_switch && current[r][o][w].out_vc + 1'b1 == w)) begin
        fail($sformatf(
             "packet %0d left on VC %0d, expected %0d",
             current[r][o][w].id,
             w,
             current[r][o][w].out_vc
             ));
      end
      if (o != PortL && (bus.ctrl.out_port != current[r][o][w].next_port
                         || bus.ctrl.unreachable != current[r][o][w].next_unreachable)) begin
        fail($sformatf(
             "packet %0d: lookahead port %0d unreachable %0d, expected port %0d unreachable %0d",
             current[r][o][w].id,
             bus.ctrl.out_port,
             bus.ctrl.unreachable,
             current[r][o][w].next_port,
             current[r][o][w].next_unreachable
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
      // A poisoned flit carries whatever the double error left in it
      if ((!want.ctrl.poison && bus.flit != want.flit) || bus.ctrl.ftype != want.ctrl.ftype
          || bus.ctrl.poison != want.ctrl.poison) begin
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
        // The tile takes every flit at once and frees its slot after a random
        // delay, so credits of several VCs can come back in one cycle
        begin
          logic [NumVcs-1:0] due;
          due = '0;
          for (int v = 0; v < NumVcs; v++) begin
            if (local_due[r][v].size() > 0 && local_due[r][v][0] <= cycle) begin
              void'(local_due[r][v].pop_front());
              due[v] = 1'b1;
            end
          end
          local_out_credit[r] <= due;
        end
        if (local_out[r].ctrl.valid) begin
          int unsigned at;
          receive(r, PortL, local_out[r]);
          at = cycle + $urandom_range(credit_delay_max);
          if (local_due[r][local_out[r].ctrl.vc].size() > 0
              && at < local_due[r][local_out[r].ctrl.vc][$]) begin
            at = local_due[r][local_out[r].ctrl.vc][$];
          end
          local_due[r][local_out[r].ctrl.vc].push_back(at);
        end
      end
    end
  end

  // EVENT COUNTS
  int unsigned count_corrected[NumRouters][NumDirs];
  int unsigned count_uncorrectable[NumRouters][NumDirs];
  int unsigned count_hb_missed[NumRouters][NumDirs];
  int unsigned count_swallowed[NumRouters][NumDirs];
  int unsigned count_died[NumRouters][NumDirs];
  int unsigned count_drained[NumRouters][NumPorts];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NumRouters; r++) begin
        for (int d = 0; d < NumDirs; d++) begin
          count_corrected[r][d] += events[r].corrected[d];
          count_uncorrectable[r][d] += events[r].uncorrectable[d];
          count_hb_missed[r][d] += events[r].hb_missed[d];
          count_swallowed[r][d] += events[r].head_swallowed[d];
          count_died[r][d] += events[r].port_died[d];
        end
        for (int p = 0; p < NumPorts; p++) count_drained[r][p] += events[r].drained[p];
      end
    end
  end

  // PACKET BUILDER
  int unsigned next_id = 1;

  // Error modes of add_packet
  localparam int unsigned FlipNone = 0;
  localparam int unsigned FlipSingle = 1;  // one bit in every control and flit word
  localparam int unsigned FlipDouble = 2;  // two bits in the flit word of flip_index

  task automatic add_packet(int unsigned r, port_e in_port, port_e out_port, logic [VcW-1:0] vc,
                            coord_t dst, alg_e alg, int unsigned length, int unsigned deliver_r,
                            port_e deliver_port, port_e next_port, logic [VcW-1:0] out_vc,
                            int unsigned flip_mode = FlipNone, int unsigned flip_index = 0,
                            int unsigned sent_flits = 0, bit expect_delivery = 1'b1);
    packet_t pkt;
    packet_t want;
    head_t   header;
    int unsigned sent;
    sent = (sent_flits == 0) ? length : sent_flits;
    pkt.id = next_id++;
    pkt.router = deliver_r;
    pkt.in_port = in_port;
    pkt.out_port = deliver_port;
    pkt.vc = vc;
    pkt.out_vc = out_vc;
    pkt.may_switch = !out_vc[0]
        && early_fault_free(tile_coord(router_tile(deliver_r)), deliver_port, dst, alg);
    // A packet that leaves in class 1 never moves east at the next router, it
    // gets the verdict instead
    pkt.next_unreachable = out_vc[0] && next_port == PortE;
    pkt.next_port = pkt.next_unreachable ? PortL : next_port;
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

    // What the output must show: poison where a flit had a double error, and
    // a synthesized tail behind the flits sent before the link froze
    want = pkt;
    want.flits.delete();
    for (int i = 0; i < sent; i++) begin
      flit_bus_t f;
      f = pkt.flits[i];
      if (flip_mode == FlipDouble && i == flip_index) f.ctrl.poison = 1'b1;
      want.flits.push_back(f);
    end
    if (sent < length) begin
      flit_bus_t f;
      f = '0;
      f.ctrl.valid = 1'b1;
      f.ctrl.ftype = FlitTail;
      f.ctrl.poison = 1'b1;
      want.flits.push_back(f);
    end
    if (expect_delivery) expected[deliver_r][deliver_port].push_back(want);

    for (int i = 0; i < sent; i++) begin
      logic [CtrlCodeW-1:0] ctrl_flip;
      logic [FlitCodeW-1:0] flit_flip;
      int unsigned a;
      int unsigned b;
      ctrl_flip = '0;
      flit_flip = '0;
      if (flip_mode == FlipSingle) begin
        ctrl_flip[$urandom_range(CtrlCodeW - 1)] = 1'b1;
        flit_flip[$urandom_range(FlitCodeW - 1)] = 1'b1;
      end else if (flip_mode == FlipDouble && i == flip_index) begin
        a = $urandom_range(FlitCodeW - 1);
        b = (a + 1 + $urandom_range(FlitCodeW - 2)) % FlitCodeW;
        flit_flip[a] = 1'b1;
        flit_flip[b] = 1'b1;
      end
      source_q[r][in_port][vc].push_back(pkt.flits[i]);
      if (in_port != PortL) begin
        source_ctrl_flip_q[r][in_port][vc].push_back(ctrl_flip);
        source_flit_flip_q[r][in_port][vc].push_back(flit_flip);
      end
    end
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
          for (int v = 0; v < NumVcs; v++) begin
            if (source_q[r][p][v].size() != 0 || current_open[r][p][v]) busy = 1'b1;
          end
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
    $display("port pairs: %0d flits delivered, early heads in class 0: %0d, in class 1: %0d",
             delivered_flits, early_seen[0], early_seen[1]);
  endtask

  function automatic int unsigned total(int unsigned counts[NumDirs]);
    int unsigned sum = 0;
    for (int d = 0; d < NumDirs; d++) sum += counts[d];
    return sum;
  endfunction

  // Link errors on the lone router, then a frozen link in mid-packet
  task automatic run_errors();
    coord_t here;
    int unsigned corrected_before;
    here = tile_coord(SingleTile);
    corrected_before = count_corrected[0][PortN];

    // Single errors are corrected on the way, a double error poisons a body flit.
    // Every corrected word counts, two in each cycle of the first packet.
    add_packet(0, PortN, PortS, VcReq0, target_for(here, PortS), AlgXy, 5, 0, PortS, PortL, VcReq0,
               FlipSingle);
    add_packet(0, PortE, PortW, VcRsp0, target_for(here, PortW), AlgXy, 4, 0, PortW, PortL, VcRsp0,
               FlipDouble, 2);

    // A head with a double error is swallowed with its packet while two other
    // VCs of the same port keep the credit word busy; its VC is reused after
    for (int k = 0; k < 6; k++) begin
      add_packet(0, PortS, PortN, VcReq0, target_for(here, PortN), AlgXy, 5, 0, PortN, PortN,
                 VcReq0);
      add_packet(0, PortS, PortE, VcRsp0, target_for(here, PortE), AlgYx, 5, 0, PortE, PortE,
                 VcRsp0);
    end
    add_packet(0, PortS, PortN, VcReq1, target_for(here, PortN), AlgXy, 5, 0, PortN, PortN, VcReq1,
               FlipDouble, 0, 0, 1'b0);
    add_packet(0, PortS, PortN, VcReq1, target_for(here, PortN), AlgXy, 3, 0, PortN, PortN, VcReq1);
    wait_drained(5000);

    if (count_corrected[0][PortN] - corrected_before != 10) begin
      fail($sformatf(
           "%0d corrections counted on port N, 10 expected",
           count_corrected[0][PortN] - corrected_before
           ));
    end
    if (count_uncorrectable[0][PortE] != 1 || count_uncorrectable[0][PortS] != 1 || total(
            count_uncorrectable[0]
        ) != 2) begin
      fail("uncorrectable events do not match the two double errors");
    end
    if (count_swallowed[0][PortS] != 1 || total(count_swallowed[0]) != 1) begin
      fail("swallowed head not reported once on port S");
    end
    if (status[0].dead != '0) fail("a link error killed a port");
    for (int d = 0; d < NumDirs; d++) begin
      if (!peer_credits_full[0][d]) fail($sformatf("port %0d did not return every credit", d));
    end

    // The west link freezes on the codeword of a body flit: the heartbeat
    // stops, the port dies at once, the open packet gets a poisoned tail, the
    // opposite port announces the fault and later flits toward west are drained
    add_packet(0, PortW, PortE, VcRsp0, target_for(here, PortE), AlgXy, 5, 0, PortE, PortE, VcRsp0,
               FlipNone, 0, 3);
    cfg_expected[0][PortE] = 1;
    cfg_count[0][PortE] = 1;
    freeze_after[0][PortW] = 1'b1;
    wait (peer_freeze[0][PortW]);
    peer_check[0][PortW] = 1'b0;
    repeat (10) @(posedge clk);
    if (!status[0].dead[PortW] || status[0].reason[PortW] != DeadFatal) begin
      fail("frozen west link not declared dead with a fatal error");
    end
    if (count_hb_missed[0][PortW] != 1) fail("missed heartbeat not reported once");
    if (count_died[0][PortW] != 1) fail("death of the west port not reported once");
    if (status[0].dr[PortW] != '0) fail("west domain register not cleared");
    add_packet(0, PortN, PortW, VcReq0, target_for(here, PortW), AlgXy, 3, 0, PortW, PortL, VcReq1,
               FlipNone, 0, 0, 1'b0);
    wait_drained(5000);
    if (count_drained[0][PortW] != 3) begin
      fail($sformatf("%0d flits drained toward the dead port, 3 expected", count_drained[0][PortW]
           ));
    end
    if (cfg_expected[0][PortE] != 0) fail("no config flit left the east port");
    $display("errors: %0d corrections, west port dead, %0d flits drained",
             count_corrected[0][PortN] - corrected_before, count_drained[0][PortW]);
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
        freeze_after[r][p] = 1'b0;
        cfg_expected[r][p] = 0;
        cfg_count[r][p] = '0;
        count_drained[r][p] = 0;
      end
      for (int d = 0; d < NumDirs; d++) begin
        peer_freeze[r][d] = 1'b0;
        peer_check[r][d] = 1'b1;
        count_corrected[r][d] = 0;
        count_uncorrectable[r][d] = 0;
        count_hb_missed[r][d] = 0;
        count_swallowed[r][d] = 0;
        count_died[r][d] = 0;
      end
    end
    // Reset is asserted before the first clock edge, as the asynchronous reset of the chip
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    run_port_pairs();
    run_errors();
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
