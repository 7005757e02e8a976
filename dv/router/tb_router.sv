// Router testbench: neighbour links, local network interfaces, scoreboard and fault scenarios.
module tb_router;
  timeunit 1ns; timeprecision 1ps;

  import tmw_pkg::*;
  import tmw_ref_route_pkg::*;
  import tb_link_pkg::*;

`ifdef TB_ROUTER_TILE
  localparam int Tile = `TB_ROUTER_TILE;
`else
  localparam int Tile = 5;
`endif
  localparam int Local = 4;
  localparam int MaxFlits = 1 + MaxDataFlits;
  localparam int WatchdogCycles = 120000;
  localparam int CreditUseDelay = 3;  // credit seen in cycle c carries a flit on the wire in c + 3
  localparam int CreditReturnDelay = 3;  // flit seen in cycle w frees its slot in w + 3
  localparam int DrSettle = 2;  // cycles from a decided change to dr_o
  localparam int DeadBound = 3;  // cycles from a fatal word or kill to the dead status
  localparam int SilentBound = 3;  // cycles from the dead status to all-zero words
  localparam int HopCycles = 4;
  localparam int SourceCycles = 3;
  localparam int EpochCycles = 1 << TimeoutW;  // cycles between two age pulses
  localparam int AgeSlack = 8;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 0, so the asynchronous reset acts before the first edge
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;
  string test_name = "random";

  always #5 clk = ~clk;

  link_fwd_t      [NumDirs-1:0] fwd_in;
  link_fwd_t      [NumDirs-1:0] fwd_out;
  link_bwd_t      [NumDirs-1:0] bwd_in;
  link_bwd_t      [NumDirs-1:0] bwd_out;
  link_mirror_t   [NumDirs-1:0] mirror_in;
  link_mirror_t   [NumDirs-1:0] mirror_out;
  flit_bus_t                    local_in;
  logic           [ NumVcs-1:0] local_in_credit;
  flit_bus_t                    local_out;
  logic           [ NumVcs-1:0] local_out_credit;
  dr_set_t                      dr;
  logic                         local_dead;
  router_ctrl_t                 ctrl;
  router_status_t               status;
  router_events_t               events;

  tmw_router #(
    .Cfg (TmwCfgDefault),
    .Tile(tile_t'(Tile))
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .fwd_i             (fwd_in),
    .fwd_o             (fwd_out),
    .bwd_i             (bwd_in),
    .bwd_o             (bwd_out),
    .mirror_i          (mirror_in),
    .mirror_o          (mirror_out),
    .local_in_i        (local_in),
    .local_in_credit_o (local_in_credit),
    .local_out_o       (local_out),
    .local_out_credit_i(local_out_credit),
    .dr_o              (dr),
    .local_dead_o      (local_dead),
    .vcs_empty_o       (),
    .neighbor_vcs_empty_i('1),  // the peer models hold nothing at a restore
    .ctrl_i            (ctrl),
    .status_o          (status),
    .events_o          (events)
  );

  // ROUTE STATE ENCODER
  // The route state encoding belongs to the route unit, so a copy of it produces the states
  // that upstream routers would have written into the headers.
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
    int           id;
    int           in_port;
    int           in_vc;
    int           out_port;  // Local when ejected here
    int           out_vc;
    int           src;
    int           dst;
    bit           arrive_unreachable;
    bit           may_switch;  // the hop out is early, either class is right
    bit           class_east;  // leaves in class 1 toward a router that would move east
    flit_bus_t    flits[$];
    int           next_port;  // lookahead fields the head must leave with
    bit           next_unreachable;
    route_state_t next_state;
    int           sent;  // flits the router took
    int           send_cycle;
    int           out_cycle;
    int           received;
    bit           done;
    bit           swallowed;
    bit           dropped;
    bit           cut;  // input died with the packet open
    bit           settled;  // toward an output that died, accounted for
    bit           may_drain;  // in the router when it was killed, so it may have been discarded whole
    bit           poison_at[MaxFlits];
  endclass

  packet pkts[int];
  int    next_id = 1;
  int    order_q[5][4][5][$];  // ids per input port, input VC and output port, in send order

  // NEIGHBOURS AND LOCAL INTERFACES
  bit              link_exists[NumDirs];
  dr_set_t         mirror_dr[NumDirs];  // what each neighbour mirrors to the router

  int              send_q[5][4][$];
  int              send_credit[5][4];
  int              credit_due_cycle[NumDirs][$];
  int              credit_due_vc[NumDirs][$];
  int              local_credit_due[4];
  bit              send_hb[NumDirs];
  int              send_rate[5];  // percent of cycles a flit is offered
  bit              send_hold[5];  // idle words only
  bit              nbr_silent[NumDirs];  // neighbour drives all-zero words
  link_fwd_t       last_fwd[NumDirs];
  int              active_vc[5];  // VC whose packet is being sent, -1 for free choice
  int              cfg_send_count[NumDirs][$];
  bit              cfg_send_epoch[NumDirs][$];

  int              recv_occ[5][4];
  int              ret_due_cycle[5][$];
  int              ret_due_vc[5][$];
  int              recv_delay_max[5];
  int              recv_stall_pct[5];
  int              recv_stall_until[5];
  bit              recv_fast[5];
  bit              credit_hb[NumDirs];
  bit              recv_dead[NumDirs];
  int              recv_dead_cycle[NumDirs];
  bit              recv_hb_prev[NumDirs];
  bit              recv_hb_seen[NumDirs];
  bit              rcred_hb_prev[NumDirs];
  bit              rcred_hb_seen[NumDirs];
  int              open_id[5][4];
  int              recv_flits[5];
  int              recv_first[5];
  int              recv_last[5];
  int              sent_first[5];
  int              sent_last[5];
  int              sent_count[5];
  int              local_ret_due[4][$];

  // Injections, each taken by the next word that fits
  int              inj_ctrl_bits[NumDirs];
  int              inj_ctrl_on_flit[NumDirs];  // 0 any word, 1 idle word, 2 body flit
  int              inj_flit_bits[NumDirs];
  int              inj_flit_kind[NumDirs];  // 0 any flit, 1 head, 2 body
  bit              inj_skip_hb[NumDirs];
  bit              inj_freeze[NumDirs];
  bit              freeze_active[NumDirs];
  int              inj_credit_bits[NumDirs];
  bit              inj_credit_skip_hb[NumDirs];
  bit              inj_extra_credit[NumDirs];
  int              inj_mirror_bits[NumDirs];
  bit              inj_overrun[NumDirs];
  bit              inj_ue_last[NumDirs];
  bit              inj_cfg_double[NumDirs];
  int              mirror_double_until[NumDirs];
  bit              router_killed;
  bit              dead_local_seen;
  bit              local_loose;         // local output flits are counted, not matched to packets
  int              loose_received;      // flits the local output delivered in that mode
  int              fault_cycle[NumDirs];
  int              injected_cycle[NumDirs];
  int              multi_corrected_cycles = 0;  // cycles with two or more corrected words on one port
  int              poison_ids[$];
  int              aged_heads;  // heads held two age epochs or more
  int              young_heads;  // heads held between half an epoch and one
  int              between_heads;
  int              swallow_ids[$];

  // Expected state of the router
  dr_set_t         dr_expect;
  int              dr_change_cycle;
  bit              epoch_expect;
  bit              dead_expect[NumDirs];
  dead_reason_e    reason_expect[NumDirs];
  int              dead_latency[NumDirs];
  int              deaths[NumDirs];
  int              restore_cycle = -100;
  int              revive_until[NumDirs];
  bit              dead_seen[NumDirs];
  int              dead_seen_cycle[NumDirs];
  int              exp_corrected[NumDirs];
  int              exp_uncorrectable[NumDirs];
  int              exp_swallowed[NumDirs];
  int              exp_hb_missed[NumDirs];
  int              exp_unreachable;
  int              exp_eject_unreachable;
  int              exp_class_east;  // class-1 heads whose next router would move east
  int              early_class[2];  // heads that could switch early, by the class they took
  int              early_arrivals;  // heads sent in class 1 after an early hop upstream
  int              early_requests;  // requests on an early hop, whose class is fixed
  int              ev_corrected[NumDirs];
  int              ev_uncorrectable[NumDirs];
  int              ev_hb_missed[NumDirs];
  int              ev_swallowed[NumDirs];
  int              ev_died[NumDirs];
  int              ev_drained[5];
  int              ev_unreachable;
  bit              check_mirror_out = 1'b1;
  bit              local_credit_parallel = 1'b0;
  bit              local_kill_on = 1'b0;  // the router is killed and revived under local traffic
  dr_set_t         dr_prev;
  int              dead_local_cycle;
  int              drained_base[5];

  // Config flits expected on an output, matched in order per port
  int              cfg_exp_port[$];
  int              cfg_exp_count[$];
  bit              cfg_exp_epoch[$];
  int              cfg_exp_from[$];
  int              cfg_worst_hop = 0;
  int              cfg_samples = 0;
  int              cfg_unexpected_ok[NumDirs];  // extra copies allowed after a value was seen

  // Figures
  int              lat_link_link[$];
  int              lat_local_link[$];
  int              lat_link_local[$];

  // REPORTING
  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string pkt_name(packet p);
    return $sformatf("packet %0d (%s in, VC %0d, to %s, %0d flits)", p.id, dir_name(p.in_port),
                     p.in_vc, dir_name(p.out_port), p.flits.size());
  endfunction

  // ROUTE HELPERS
  function automatic coord_t coord_of(int tile);
    coord_t c;
    c.x = CoordW'(tile_x(tile));
    c.y = CoordW'(tile_y(tile));
    return c;
  endfunction

  task automatic route_copy(input int tile, input dr_set_t dr_set, input int in_port, input int dst,
                            input bit alg, input route_state_t state, output int out_port,
                            output bit unreachable, output route_state_t next_state);
    ru_router = coord_of(tile);
    ru_dr = dr_set;
    ru_in_port = port_e'(in_port);
    ru_dst = coord_of(dst);
    ru_alg = alg_e'(alg);
    ru_state = state;
    #1ps;
    out_port = int'(ru_out_port);
    unreachable = ru_unreachable;
    next_state = ru_state_out;
  endtask

  function automatic head_t make_head(int id, int src, int dst, bit msg);
    head_t head;
    head = head_t'({$urandom, $urandom, $urandom, $urandom});
    head.dst = tile_t'(dst);
    head.src = tile_t'(src);
    head.opcode = msg ? opcode_e'($urandom_range(2, 3)) : opcode_e'($urandom_range(0, 1));
    head.addr[31:0] = 32'(id);
    // Mostly low levels with a few urgent packets
    case ($urandom_range(9))
      0, 1, 2, 3: head.qos = 2'd0;
      4, 5, 6:    head.qos = 2'd1;
      7, 8:       head.qos = 2'd2;
      default:    head.qos = 2'd3;
    endcase
    return head;
  endfunction

  // EARLY SWITCH
  // The hop in direction dir into tile next may take class 1, by the rule of the routing
  // note: never east; Extended-YX at or east of the destination column; Extended-XY in the
  // destination column with the rows left clear, or in the destination row east of the
  // destination with the columns left clear.
  function automatic bit pair_parity(int src, int dst);
    return ^{4'(src), 4'(dst)};
  endfunction

  function automatic bit early_expected(int next, dr_set_t dr, int dir, int dst, bit alg);
    int nx = tile_x(next);
    int ny = tile_y(next);
    int dx = tile_x(dst);
    int dy = tile_y(dst);
    if (dir == int'(PortE) || dir == Local) return 1'b0;
    if (alg) return nx >= dx;
    if (nx == dx && dy > ny) return int'(dr[PortN]) >= dy - ny;
    if (nx == dx) return int'(dr[PortS]) >= ny - dy;
    if (ny == dy && nx > dx) return int'(dr[PortW]) >= nx - dx;
    return 1'b0;
  endfunction

  // Build a packet that enters the router on in_port. With want_out >= 0 only packets that
  // leave by that port are taken. Returns 0 when none was found. The forced source,
  // destination, algorithm and class fix those of a directed packet.
  task automatic make_packet(input int in_port, input ref_dr_table_t world, input int want_out,
                             input int want_flits, input bit want_msg_random, output int id,
                             input int force_src = -1, input int force_dst = -1,
                             input int force_alg = -1, input int force_class = -1);
    ref_path_t    path;
    ref_step_t    step_here;
    ref_step_t    step_next;
    packet        p;
    int           src, dst, hop, nflits, out_port, next_out, next_tile_index;
    bit           alg, msg, unreachable, next_unreachable, cls_in, found;
    bit           early_before = 1'b0;
    route_state_t state, state_here, state_next;
    id = 0;
    found = 1'b0;
    for (int attempt = 0; attempt < 4000 && !found; attempt++) begin
      alg = (force_alg >= 0) ? 1'(force_alg) : 1'($urandom_range(1));
      if (in_port == Local) begin
        src = Tile;
        do dst = $urandom_range(NumTiles - 1); while (dst == Tile);
        if (force_dst >= 0) dst = force_dst;
        step_here = route_step(tile_x(Tile), tile_y(Tile), world[Tile], RefL, tile_x(dst),
                               tile_y(dst), ref_alg_e'(alg), RefStateInit);
        if (step_here.unreachable) continue;
        if (want_out >= 0 && int'(step_here.port) != want_out) continue;
        hop = 0;
        cls_in = 1'b0;
        path = '0;
        path.router[0] = 4'(Tile);
        path.in_port[0] = 3'(RefL);
        path.state[0] = RefStateInit;
      end else begin
        if (!link_exists[in_port]) return;
        src = (force_src >= 0) ? force_src : $urandom_range(NumTiles - 1);
        dst = (force_dst >= 0) ? force_dst : $urandom_range(NumTiles - 1);
        if (src == Tile || src == dst) continue;
        path = walk(world, src, dst, ref_alg_e'(alg));
        if (path.outcome != OutDelivered && path.outcome != OutUnreachable) continue;
        hop = -1;
        for (int k = 1; k <= int'(path.hops); k++) begin
          if (int'(path.router[k]) == Tile && int'(path.in_port[k]) == in_port) hop = k;
        end
        if (hop < 0) continue;
        step_here = route_step(tile_x(Tile), tile_y(Tile), world[Tile], ref_port_e'(in_port),
                               tile_x(dst), tile_y(dst), ref_alg_e'(alg),
                               ref_state_t'(path.state[hop]));
        out_port = step_here.unreachable ? Local : int'(step_here.port);
        if (want_out >= 0 && out_port != want_out) continue;
        cls_in = path.cls[hop-1];
        early_before = 1'b0;
        for (int k = 0; k < hop; k++) begin
          if (early_expected(int'(path.router[k+1]), dr_set_t'(world[int'(path.router[k+1])]),
                             int'(path.port[k]), dst, alg)) begin
            early_before = 1'b1;
          end
        end
      end
      found = 1'b1;
    end
    if (!found) return;
    msg = 1'($urandom_range(1));

    // After an early hop upstream the packet may already be in class 1: a
    // response in half the cases, a request whenever its pair parity is 1
    if (in_port != Local && !cls_in && early_before) begin
      if (msg ? $urandom_range(1) == 1 : pair_parity(src, dst)) begin
        cls_in = 1'b1;
        early_arrivals++;
      end
    end
    if (force_class >= 0) cls_in = 1'(force_class);

    // Route states along the path, produced by the route unit itself
    state = RouteStateInit;
    for (int i = 0; i < hop; i++) begin
      route_copy(int'(path.router[i]), dr_set_t'(world[int'(path.router[i])]),
                 int'(path.in_port[i]), dst, alg, state, next_out, unreachable, state_next);
      if (unreachable || next_out != int'(path.port[i])) begin
        fail($sformatf("route unit copy leaves %s by %s where the model says %s (dst %s, %s)",
                       tile_name(int'(path.router[i])), dir_name(next_out),
                       dir_name(int'(path.port[i])), tile_name(dst), alg ? "YX" : "XY"));
      end
      state = state_next;
    end
    route_copy(Tile, dr_set_t'(world[Tile]), in_port, dst, alg, state, out_port, unreachable,
               state_here);
    if (unreachable != step_here.unreachable
        || (!unreachable && out_port != int'(step_here.port))) begin
      fail($sformatf("route unit copy and model differ at the router (dst %s, %s)",
                     tile_name(dst), alg ? "YX" : "XY"));
    end
    if (unreachable) out_port = Local;
    if (unreachable) exp_eject_unreachable++;

    p = new();
    p.id = next_id++;
    p.in_port = in_port;
    p.src = src;
    p.dst = dst;
    p.arrive_unreachable = unreachable;
    p.out_port = out_port;
    p.in_vc = int'({msg, cls_in});
    p.out_vc = int'({msg, (out_port == Local) ? cls_in
                          : tmw_pkg::class_after(cls_in, port_e'(in_port), port_e'(out_port))});
    p.may_switch = 1'b0;
    p.class_east = 1'b0;
    p.next_port = Local;
    p.next_unreachable = 1'b0;
    p.next_state = '0;

    // Lookahead the router must compute for the next router
    if (out_port != Local) begin
      next_tile_index = next_tile(Tile, out_port);
      step_next = route_step(tile_x(next_tile_index), tile_y(next_tile_index),
                             ref_dr_t'(mirror_dr[out_port]), ref_port_e'(back_dir(out_port)),
                             tile_x(dst), tile_y(dst), ref_alg_e'(alg), step_here.state);
      route_copy(next_tile_index, mirror_dr[out_port], back_dir(out_port), dst, alg, state_here,
                 next_out, next_unreachable, state_next);
      if (next_unreachable != step_next.unreachable
          || (!next_unreachable && next_out != int'(step_next.port))) begin
        fail($sformatf("route unit copy and model differ at %s (dst %s, %s)",
                       tile_name(next_tile_index), tile_name(dst), alg ? "YX" : "XY"));
      end
      p.next_unreachable = step_next.unreachable;
      p.next_port = step_next.unreachable ? Local : int'(step_next.port);
      p.next_state = state_next;
      p.may_switch = p.out_vc % 2 == 0
          && early_expected(next_tile_index, mirror_dr[out_port], out_port, dst, alg);
      // A request switches on an early hop exactly when its pair parity is 1
      if (!msg && p.may_switch) begin
        if (pair_parity(src, dst)) p.out_vc++;
        p.may_switch = 1'b0;
        early_requests++;
      end
      // A packet that leaves in class 1 gets the verdict rather than move east
      if (p.out_vc % 2 == 1 && p.next_port == int'(PortE)) begin
        p.next_unreachable = 1'b1;
        p.next_port = Local;
        p.next_state = '0;
        p.class_east = 1'b1;
        exp_class_east++;
      end
      if (p.next_unreachable) exp_unreachable++;
    end

    // Flits
    nflits = (want_flits > 0) ? want_flits : $urandom_range(1, MaxFlits);
    for (int f = 0; f < nflits; f++) begin
      flit_bus_t flit;
      flit.ctrl = '0;
      flit.ctrl.valid = 1'b1;
      flit.ctrl.vc = VcW'(p.in_vc);
      flit.ctrl.alg = alg_e'(alg);
      if (nflits == 1) flit.ctrl.ftype = FlitHeadTail;
      else if (f == 0) flit.ctrl.ftype = FlitHead;
      else if (f == nflits - 1) flit.ctrl.ftype = FlitTail;
      else flit.ctrl.ftype = FlitBody;
      if (f == 0) begin
        flit.ctrl.out_port = port_e'(out_port);
        flit.ctrl.unreachable = unreachable;
        flit.ctrl.route_state = state_here;
        flit.flit.payload = make_head(p.id, src, dst, msg);
      end else begin
        flit.flit.payload = {$urandom, $urandom, $urandom, 32'(p.id)};
      end
      flit.flit.check = $urandom;
      p.flits.push_back(flit);
    end
    pkts[p.id] = p;
    order_q[in_port][p.in_vc][out_port].push_back(p.id);
    id = p.id;
  endtask

  function automatic void queue_packet(int id);
    packet p = pkts[id];
    send_q[p.in_port][p.in_vc].push_back(id);
  endfunction

  function automatic void remove_order(packet p);
    for (int i = 0; i < order_q[p.in_port][p.in_vc][p.out_port].size(); i++) begin
      if (order_q[p.in_port][p.in_vc][p.out_port][i] == p.id) begin
        order_q[p.in_port][p.in_vc][p.out_port].delete(i);
        return;
      end
    end
  endfunction

  // SCOREBOARD
  function automatic void receive_flit(int port, flit_bus_t bus);
    packet p;
    int    vc = int'(bus.ctrl.vc);
    int    id;
    int    index;
    head_t head;
    if (recv_flits[port] == 0) recv_first[port] = cycle;
    recv_last[port] = cycle;
    recv_flits[port]++;
    if (open_id[port][vc] < 0) begin
      if (!is_head(bus.ctrl.ftype)) begin
        fail($sformatf("%s VC %0d: %s flit with no packet open", dir_name(port), vc,
                       bus.ctrl.ftype.name()));
        return;
      end
      head = head_t'(bus.flit.payload);
      id = int'(head.addr[31:0]);
      if (!pkts.exists(id)) begin
        fail($sformatf("%s VC %0d: head of unknown packet %0d", dir_name(port), vc, id));
        return;
      end
      p = pkts[id];
      if (p.swallowed) fail($sformatf("%s left by %s although its head was swallowed", pkt_name(p), dir_name(port)));
      if (p.dropped) fail($sformatf("%s left by %s although it was never taken", pkt_name(p), dir_name(port)));
      if (p.received != 0) fail($sformatf("%s left a second time by %s", pkt_name(p), dir_name(port)));
      if (p.out_port != port) fail($sformatf("%s left by %s", pkt_name(p), dir_name(port)));
      if (p.out_vc != vc && !(p.may_switch && vc == p.out_vc + 1)) begin
        fail($sformatf("%s left on VC %0d, expected %0d%s", pkt_name(p), vc, p.out_vc,
                       p.may_switch ? " or the next one" : ""));
      end
      if (p.may_switch) early_class[vc%2]++;
      while (order_q[p.in_port][p.in_vc][port].size() > 0 && order_q[p.in_port][p.in_vc][port][0] != id
             && pkts[order_q[p.in_port][p.in_vc][port][0]].may_drain) begin
        void'(order_q[p.in_port][p.in_vc][port].pop_front());
      end
      if (order_q[p.in_port][p.in_vc][port].size() == 0 || order_q[p.in_port][p.in_vc][port][0] != id) begin
        fail($sformatf("%s left out of order (next expected %0d)", pkt_name(p),
                       (order_q[p.in_port][p.in_vc][port].size() > 0) ? order_q[p.in_port][p.in_vc][port][0] : -1));
        remove_order(p);
      end else begin
        void'(order_q[p.in_port][p.in_vc][port].pop_front());
      end
      if (bus.flit != p.flits[0].flit) fail($sformatf("%s: head flit changed", pkt_name(p)));
      if (bus.ctrl.ftype != p.flits[0].ctrl.ftype || bus.ctrl.alg != p.flits[0].ctrl.alg)
        fail($sformatf("%s: head control fields changed (type %s)", pkt_name(p), bus.ctrl.ftype.name()));
      check_head_age(p, bus.ctrl.poison);
      if (port != Local) begin
        if (int'(bus.ctrl.out_port) != p.next_port || bus.ctrl.unreachable != p.next_unreachable
            || bus.ctrl.route_state != p.next_state) begin
          fail($sformatf("%s: lookahead %s unreachable %0b state %0h, expected %s %0b %0h", pkt_name(p),
                         dir_name(int'(bus.ctrl.out_port)), bus.ctrl.unreachable, bus.ctrl.route_state,
                         dir_name(p.next_port), p.next_unreachable, p.next_state));
        end
      end else if (bus.ctrl.unreachable != p.arrive_unreachable) begin
        fail($sformatf("%s: ejected with unreachable %0b, expected %0b", pkt_name(p),
                       bus.ctrl.unreachable, p.arrive_unreachable));
      end
      p.out_cycle = cycle;
      p.received = 1;
      if (is_tail(bus.ctrl.ftype)) p.done = 1'b1;
      else open_id[port][vc] = id;
      return;
    end

    p = pkts[open_id[port][vc]];
    index = p.received;
    if (is_head(bus.ctrl.ftype)) begin
      fail($sformatf("%s VC %0d: new head while %s is open", dir_name(port), vc, pkt_name(p)));
      return;
    end
    if (p.cut && index == p.sent) begin
      if (bus.ctrl.ftype != FlitTail || !bus.ctrl.poison) begin
        fail($sformatf("%s: flit %0d after the cut is %s poison %0b, expected a poisoned tail",
                       pkt_name(p), index, bus.ctrl.ftype.name(), bus.ctrl.poison));
      end
      p.received++;
      p.done = 1'b1;
      open_id[port][vc] = -1;
      return;
    end
    if (index >= p.flits.size()) begin
      fail($sformatf("%s: extra flit", pkt_name(p)));
      return;
    end
    if (bus.ctrl.ftype != p.flits[index].ctrl.ftype) begin
      fail($sformatf("%s: flit %0d is %s, expected %s (poison %0b)", pkt_name(p), index,
                     bus.ctrl.ftype.name(), p.flits[index].ctrl.ftype.name(), bus.ctrl.poison));
    end
    if (p.poison_at[index]) begin
      if (!bus.ctrl.poison) fail($sformatf("%s: flit %0d with a double error is not poisoned", pkt_name(p), index));
    end else begin
      if (bus.ctrl.poison) fail($sformatf("%s: flit %0d poisoned", pkt_name(p), index));
      if (bus.flit != p.flits[index].flit) fail($sformatf("%s: flit %0d changed", pkt_name(p), index));
    end
    p.received++;
    if (is_tail(bus.ctrl.ftype)) begin
      p.done = 1'b1;
      open_id[port][vc] = -1;
    end
  endfunction

  // Copy age rule: a head that stayed two age epochs or more in its input slot leaves
  // poisoned, one that stayed less than one epoch leaves clean. The phase of the epochs is
  // not modelled, so a head held between the two may leave either way. The hold counted here
  // includes the link and pipeline cycles, which AgeSlack covers.
  function automatic void check_head_age(packet p, bit poison);
    int held = cycle - p.send_cycle;
    if (held >= 2 * EpochCycles + AgeSlack) begin
      aged_heads++;
      if (!poison) fail($sformatf("%s held %0d cycles left without poison", pkt_name(p), held));
    end else if (held <= EpochCycles) begin
      if (held > EpochCycles / 2) young_heads++;
      if (poison) fail($sformatf("%s held %0d cycles left poisoned", pkt_name(p), held));
    end else begin
      between_heads++;
    end
  endfunction

  // Input port d of the router died: open packets are cut, queued ones never enter
  function automatic void input_died(int port);
    packet p;
    for (int v = 0; v < NumVcs; v++) begin
      for (int i = 0; i < send_q[port][v].size(); i++) begin
        p = pkts[send_q[port][v][i]];
        if (p.sent == 0) begin
          p.dropped = 1'b1;
          remove_order(p);
        end else if (p.sent < p.flits.size()) begin
          p.cut = 1'b1;
        end
      end
      send_q[port][v].delete();
    end
    active_vc[port] = -1;
  endfunction

  // WATCHDOG
  initial begin
    wait (rst_n);
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test %s did not end after %0d cycles", test_name, WatchdogCycles);
  end

  // OBSERVE AND DRIVE
  // Every cycle, after the falling edge: read what the router drives in this cycle, then
  // drive the words of this cycle, which the router captures at the next rising edge.
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      observe();
    end
    drive();
  end

  function automatic void observe();
    decoded_t  dc;
    decoded_t  df;
    link_ctrl_t word;
    link_credit_t credit;
    flit_bus_t bus;

    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d]) begin
        dc = decode(code_t'(fwd_out[d].ctrl), CtrlW);
        word = link_ctrl_t'(dc.data[CtrlW-1:0]);
        if (!dc.uncorrectable && word.ctrl.valid) fail($sformatf("flit sent out of edge port %s", dir_name(d)));
        if (status.dead[d]) fail($sformatf("edge port %s declared dead", dir_name(d)));
        continue;
      end

      // Status and silence of a dead port
      if (status.dead[d] && !dead_seen[d]) begin
        dead_seen[d] = 1'b1;
        dead_seen_cycle[d] = cycle;
        if (!dead_expect[d]) fail($sformatf("port %s declared dead (reason %s) with no fault", dir_name(d),
                                          status.reason[d].name()));
        if (status.reason[d] != reason_expect[d]) fail($sformatf("port %s dead with reason %s, expected %s", dir_name(d),
                                                                 status.reason[d].name(), reason_expect[d].name()));
        $display("cycle %0d: port %s dead (%s), %0d cycles after its fault", cycle, dir_name(d),
                 status.reason[d].name(), cycle - fault_cycle[d]);
        dead_latency[d] = cycle - fault_cycle[d];
        deaths[d]++;
        input_died(d);
        dr_expect[d] = '0;
        dr_change_cycle = cycle;
        if (!router_killed) expect_config(back_dir(d), 1, epoch_expect, fault_cycle[d]);
      end
      if (dead_seen[d] && !status.dead[d]) begin
        if (cycle - restore_cycle > 2) fail($sformatf("port %s came back without a restore", dir_name(d)));
        revive_link(d);
      end
      if (dead_seen[d] && cycle >= dead_seen_cycle[d] + SilentBound) begin
        if (fwd_out[d] != '0 || bwd_out[d] != '0 || mirror_out[d] != '0) begin
          fail($sformatf("dead port %s still drives its link (fwd %0b bwd %0b mirror %0b)", dir_name(d),
                         fwd_out[d] != '0, bwd_out[d] != '0, mirror_out[d] != '0));
        end
      end
      if (dead_expect[d] && !dead_seen[d] && cycle > fault_cycle[d] + DeadBound) begin
        fail($sformatf("port %s not declared dead %0d cycles after its fault", dir_name(d), cycle - fault_cycle[d]));
        dead_expect[d] = 1'b0;
      end
      if (recv_dead[d]) continue;

      // Forward words of the router
      dc = decode(code_t'(fwd_out[d].ctrl), CtrlW);
      word = link_ctrl_t'(dc.data[CtrlW-1:0]);
      // The router's output register takes a cycle or two to carry words again
      if (dc.uncorrectable && cycle <= revive_until[d]) continue;
      if (dc.uncorrectable) begin
        // The neighbour takes the link for dead, as a router would
        recv_dead[d] = 1'b1;
        recv_dead_cycle[d] = cycle;
        nbr_silent[d] = 1'b1;
        if (!status.dead[d]) fail($sformatf("router drives an uncorrectable control word on live port %s", dir_name(d)));
        continue;
      end
      if (dc.corrected) fail($sformatf("router drives a control word with an error on %s", dir_name(d)));
      if (recv_hb_seen[d] && word.heartbeat == recv_hb_prev[d]) begin
        fail($sformatf("control heartbeat of the router did not toggle on %s", dir_name(d)));
      end
      recv_hb_prev[d] = word.heartbeat;
      recv_hb_seen[d] = 1'b1;
      if (word.ctrl.valid) begin
        df = decode(code_t'(fwd_out[d].flit), FlitW);
        if (df.uncorrectable || df.corrected) fail($sformatf("router drives a flit codeword with an error on %s", dir_name(d)));
        bus.ctrl = word.ctrl;
        bus.flit = flit_t'(df.data[FlitW-1:0]);
        if (word.ctrl.ftype == FlitConfig) begin
          config_seen(d, cfg_flit_t'(bus.flit.payload[$bits(cfg_flit_t)-1:0]));
        end else begin
          recv_occ[d][word.ctrl.vc]++;
          if (recv_occ[d][word.ctrl.vc] > VcDepth) fail($sformatf("router overran VC %0d of %s", word.ctrl.vc, dir_name(d)));
          schedule_return(d, int'(word.ctrl.vc));
          receive_flit(d, bus);
        end
      end

      // Credits of the router toward our sender
      dc = decode(code_t'(bwd_out[d]), CreditWordW);
      credit = link_credit_t'(dc.data[CreditWordW-1:0]);
      if (dc.uncorrectable && cycle <= revive_until[d]) continue;
      if (dc.uncorrectable) begin
        recv_dead[d] = 1'b1;
        recv_dead_cycle[d] = cycle;
        nbr_silent[d] = 1'b1;
        if (!status.dead[d]) fail($sformatf("router drives an uncorrectable credit word on live port %s", dir_name(d)));
        continue;
      end
      if (dc.corrected) fail($sformatf("router drives a credit word with an error on %s", dir_name(d)));
      if (rcred_hb_seen[d] && credit.heartbeat == rcred_hb_prev[d]) begin
        fail($sformatf("credit heartbeat of the router did not toggle on %s", dir_name(d)));
      end
      rcred_hb_prev[d] = credit.heartbeat;
      rcred_hb_seen[d] = 1'b1;
      if (credit.valid) begin
        credit_due_cycle[d].push_back(cycle + CreditUseDelay);
        credit_due_vc[d].push_back(int'(credit.vc));
      end

      // Mirror of the router's domain registers
      if (check_mirror_out) begin
        dc = decode(code_t'(mirror_out[d]), MirrorW);
        if (dc.uncorrectable || dc.corrected || (dr_set_t'(dc.data[MirrorW-1:0]) != dr
            && dr_set_t'(dc.data[MirrorW-1:0]) != dr_prev)) begin
          if (cycle > dr_change_cycle + DrSettle + 1)
            fail($sformatf("mirror on %s does not carry the domain registers", dir_name(d)));
        end
      end
    end

    // Local output
    if (local_dead && !dead_local_seen) begin
      dead_local_seen = 1'b1;
      dead_local_cycle = cycle;
      if (!router_killed) fail("local_dead_o raised while the router is not killed");
      // The tile gives up the place of the tail that closes a cut packet, and
      // owes it when it has no credit left
      for (int v = 0; v < NumVcs; v++) begin
        if (active_packet(Local, v)) send_credit[Local][v]--;
      end
      input_died(Local);
    end
    if (!local_dead && dead_local_seen) begin
      if (router_killed || cycle - restore_cycle > 2) fail("local_dead_o fell without a restore");
      dead_local_seen = 1'b0;
    end
    // A flit already in the output register when the kill lands may still leave
    if (dead_local_seen && cycle > dead_local_cycle && local_out.ctrl.valid) fail("killed router delivers on its local output");
    if (local_out.ctrl.valid && !(dead_local_seen && cycle > dead_local_cycle)) begin
      int v;
      v = int'(local_out.ctrl.vc);
      recv_occ[Local][v]++;
      if (recv_occ[Local][v] > VcDepth) fail($sformatf("router overran local output VC %0d", v));
      schedule_return(Local, v);
      if (local_loose) loose_received++;
      else receive_flit(Local, local_out);
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (local_in_credit[v]) begin
        local_credit_due[v]++;
      end
    end

    // Events
    for (int d = 0; d < NumDirs; d++) begin
      ev_corrected[d] += events.corrected[d];
      ev_uncorrectable[d] += events.uncorrectable[d];
      ev_hb_missed[d] += events.hb_missed[d];
      ev_swallowed[d] += events.head_swallowed[d];
      ev_died[d] += events.port_died[d];
    end
    for (int q = 0; q < NumPorts; q++) ev_drained[q] += events.drained[q];
    ev_unreachable += events.unreachable;

    // Domain registers
    if (dr != dr_expect && cycle > dr_change_cycle + DrSettle) begin
      fail($sformatf("dr_o %s, expected %s", dr_text(dr), dr_text(dr_expect)));
      dr_change_cycle = cycle;  // one report per change
    end
    if (status.dr != dr) fail("status DR differs from dr_o");
    dr_prev = dr;
    if (local_kill_on) local_kill_observe();
  endfunction

  // Both ends come back at a restore with full credit counters and a fresh heartbeat. When the
  // whole router was killed, flits toward d can still wait in the local input, so that test
  // closes the books at its end instead.
  function automatic void revive_link(int d);
    if (!local_kill_on) begin
      if (dead_seen[d]) settle_dead_output(d);
      for (int q = 0; q < 5; q++) for (int v = 0; v < NumVcs; v++) order_q[q][v][d].delete();
    end
    dead_seen[d] = 1'b0;
    dead_expect[d] = 1'b0;
    recv_dead[d] = 1'b0;
    nbr_silent[d] = 1'b0;
    recv_hb_seen[d] = 1'b0;
    rcred_hb_seen[d] = 1'b0;
    freeze_active[d] = 1'b0;
    send_hold[d] = 1'b0;
    credit_due_cycle[d].delete();
    credit_due_vc[d].delete();
    ret_due_cycle[d].delete();
    ret_due_vc[d].delete();
    for (int v = 0; v < NumVcs; v++) begin
      send_credit[d][v] = VcDepth;
      recv_occ[d][v] = 0;
      open_id[d][v] = -1;
    end
    reason_expect[d] = DeadFatal;
  endfunction

  // The router acts on a restore one cycle after its control input carries it, so the
  // peers and the expected state change from that cycle
  task automatic pulse_restore();
    ctrl.restore = 1'b1;
    @(negedge clk);
    #1;
    ctrl.restore = 1'b0;
    restore_cycle = cycle;
    neighbours_restore();
  endtask

  // At a restore every neighbour whose link is not killed comes back in the same cycle
  function automatic void neighbours_restore();
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d] || !nbr_silent[d]) continue;
      if (ctrl.kill_port[d] || ctrl.neighbor_killed[d] || ctrl.kill_router) continue;
      revive_link(d);
      revive_until[d] = cycle + 3;
    end
  endfunction

  function automatic string dr_text(dr_set_t value);
    return $sformatf("N%0d E%0d S%0d W%0d", value[0], value[1], value[2], value[3]);
  endfunction

  function automatic void schedule_return(int port, int vc);
    int at;
    if (recv_fast[port]) begin
      at = cycle + CreditReturnDelay;
    end else begin
      at = cycle + CreditReturnDelay + $urandom_range(recv_delay_max[port]);
      if (recv_stall_until[port] > at) at = recv_stall_until[port];
      if ($urandom_range(99) < recv_stall_pct[port]) begin
        recv_stall_until[port] = cycle + $urandom_range(10, 60);
      end
    end
    // The credit word carries one credit a cycle, so returns keep their order
    if (port != Local && ret_due_cycle[port].size() > 0 && ret_due_cycle[port][$] >= at) begin
      at = ret_due_cycle[port][$] + 1;
    end
    if (port == Local) begin
      local_ret_due[vc].push_back(at);
    end else begin
      ret_due_cycle[port].push_back(at);
      ret_due_vc[port].push_back(vc);
    end
  endfunction

  function automatic void config_seen(int port, cfg_flit_t cfg);
    int found = -1;
    foreach (cfg_exp_port[i]) begin
      if (found < 0 && cfg_exp_port[i] == port) found = i;
    end
    if (found >= 0 && int'(cfg.count) == cfg_exp_count[found] && cfg.epoch == cfg_exp_epoch[found]) begin
      if (cycle - cfg_exp_from[found] > cfg_worst_hop) cfg_worst_hop = cycle - cfg_exp_from[found];
      cfg_samples++;
      if (cycle - cfg_exp_from[found] > HopCycles) begin
        fail($sformatf("config flit count %0d left by %s %0d cycles after its cause, bound %0d",
                       cfg.count, dir_name(port), cycle - cfg_exp_from[found], HopCycles));
      end
      cfg_exp_port.delete(found);
      cfg_exp_count.delete(found);
      cfg_exp_epoch.delete(found);
      cfg_exp_from.delete(found);
      cfg_unexpected_ok[port] = 1;
      return;
    end
    if (cfg_unexpected_ok[port] > 0) begin
      // A second copy of the value just sent is allowed by the fault manager note
      cfg_unexpected_ok[port]--;
      return;
    end
    fail($sformatf("unexpected config flit count %0d epoch %0b on %s", cfg.count, cfg.epoch, dir_name(port)));
  endfunction

  function automatic void expect_config(int port, int count, bit epoch, int from);
    if (!link_exists[port] || dead_expect[port]) return;
    cfg_exp_port.push_back(port);
    cfg_exp_count.push_back(count);
    cfg_exp_epoch.push_back(epoch);
    cfg_exp_from.push_back(from);
  endfunction

  // The packet of an input VC that is half sent
  function automatic bit active_packet(int port, int v);
    if (send_q[port][v].size() == 0) return 1'b0;
    return pkts[send_q[port][v][0]].sent > 0;
  endfunction

  // A VC of an input may start a packet when it holds one, has a credit and no other packet
  // of that VC is half sent
  function automatic int pick_vc(int port);
    int choices[$];
    // Packets on different VCs interleave freely, so the open one is only preferred
    if (active_vc[port] >= 0 && $urandom_range(3) != 0) begin
      if (send_credit[port][active_vc[port]] > 0 || inj_overrun[port]) return active_vc[port];
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (send_q[port][v].size() > 0 && (send_credit[port][v] > 0 || inj_overrun[port])) choices.push_back(v);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  // Take the next flit of a VC, or an idle bus when there is none
  function automatic flit_bus_t next_flit(int port, output packet p, output int index);
    int v;
    flit_bus_t bus = '0;
    p = null;
    index = -1;
    if (send_hold[port] || $urandom_range(99) >= send_rate[port]) return bus;
    v = pick_vc(port);
    if (v < 0) return bus;
    p = pkts[send_q[port][v][0]];
    index = p.sent;
    bus = p.flits[index];
    return bus;
  endfunction

  function automatic void flit_taken(int port, packet p, int index);
    int v = p.in_vc;
    p.sent++;
    if (sent_count[port] == 0) sent_first[port] = cycle;
    sent_last[port] = cycle;
    sent_count[port]++;
    if (index == 0) p.send_cycle = cycle;
    send_credit[port][v]--;
    if (p.sent == p.flits.size()) begin
      void'(send_q[port][v].pop_front());
      if (active_vc[port] == v) active_vc[port] = -1;
    end else begin
      active_vc[port] = v;
    end
  endfunction

  // Control word faults aim at any word, an idle word inside an open packet, or a body flit
  function automatic bit inj_word_fits(int d, flit_bus_t bus, packet p);
    case (inj_ctrl_on_flit[d])
      1:       return !bus.ctrl.valid && active_vc[d] >= 0;
      2:       return p != null && bus.ctrl.ftype == FlitBody;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void drive();
    link_ctrl_t   word;
    link_credit_t credit;
    flit_bus_t    bus;
    packet        p;
    int           index;
    bit           taken;
    bit           cfg_corrupt = 1'b0;
    link_fwd_t    fwd;

    if (!rst_n) begin
      // In reset the neighbours already toggle their heartbeats
      for (int d = 0; d < NumDirs; d++) begin
        if (!link_exists[d] || nbr_silent[d]) begin
          fwd_in[d] = '0;
          bwd_in[d] = '0;
          mirror_in[d] = '0;
          continue;
        end
        word = '0;
        word.heartbeat = send_hb[d];
        fwd_in[d] = encode_fwd(word, '0);
        last_fwd[d] = fwd_in[d];
        send_hb[d] = ~send_hb[d];
        credit = '0;
        credit.heartbeat = credit_hb[d];
        bwd_in[d] = encode_credit(credit);
        credit_hb[d] = ~credit_hb[d];
        mirror_in[d] = encode_mirror(mirror_dr[d]);
      end
      local_in = '0;
      local_out_credit = '0;
      return;
    end

    for (int d = 0; d < NumDirs; d++) begin
      int corrected_before;
      if (!link_exists[d] || nbr_silent[d]) begin
        fwd_in[d] = '0;
        bwd_in[d] = '0;
        mirror_in[d] = '0;
        continue;
      end
      corrected_before = exp_corrected[d];

      // Credits of the router become usable
      while (credit_due_cycle[d].size() > 0 && credit_due_cycle[d][0] <= cycle) begin
        int v;
        v = credit_due_vc[d].pop_front();
        void'(credit_due_cycle[d].pop_front());
        send_credit[d][v]++;
        if (send_credit[d][v] > VcDepth) fail($sformatf("router returned a credit beyond the depth on %s VC %0d", dir_name(d), v));
      end

      // A fault on the credit word holds the sender from this cycle on, so no flit shares the
      // cycle with it
      if (inj_credit_bits[d] > 1 || inj_credit_skip_hb[d]
          || (inj_extra_credit[d] && !(ret_due_cycle[d].size() > 0 && ret_due_cycle[d][0] <= cycle))) begin
        send_hold[d] = 1'b1;
      end

      // Forward word
      if (freeze_active[d]) begin
        fwd_in[d] = last_fwd[d];
      end else begin
        word = '0;
        p = null;
        index = -1;
        taken = 1'b0;
        if (cfg_send_count[d].size() > 0) begin
          bus = '0;
          bus.ctrl.valid = 1'b1;
          bus.ctrl.ftype = FlitConfig;
          bus.flit.payload[$bits(cfg_flit_t)-1:0] = {3'(cfg_send_count[d].pop_front()), cfg_send_epoch[d].pop_front()};
          cfg_corrupt = inj_cfg_double[d];
          inj_cfg_double[d] = 1'b0;
        end else begin
          bus = next_flit(d, p, index);
          if (p != null && send_credit[d][p.in_vc] == 0) begin
            // Flit into a full VC
            inj_overrun[d] = 1'b0;
            fault_cycle[d] = cycle;
            dead_expect[d] = 1'b1;
            send_hold[d] = 1'b1;
            p = null;
          end
        end
        word.ctrl = bus.ctrl;
        word.heartbeat = send_hb[d];
        if (inj_skip_hb[d] && inj_word_fits(d, bus, p)) begin
          word.heartbeat = ~send_hb[d];
          inj_skip_hb[d] = 1'b0;
          exp_hb_missed[d]++;
          fault_cycle[d] = cycle;
          dead_expect[d] = 1'b1;
          send_hold[d] = 1'b1;
          p = null;  // a word whose heartbeat did not toggle is never taken
        end
        fwd = encode_fwd(word, bus.flit);
        if (cfg_corrupt) begin
          // A config flit with a double error is dropped and counted
          fwd.flit = FlitCodeW'(flip_bits(code_t'(fwd.flit), FlitCodeW, 2));
          exp_uncorrectable[d]++;
          cfg_corrupt = 1'b0;
        end
        if (inj_ctrl_bits[d] > 0 && inj_word_fits(d, bus, p)) begin
          fwd.ctrl = CtrlCodeW'(flip_bits(code_t'(fwd.ctrl), CtrlCodeW, inj_ctrl_bits[d]));
          injected_cycle[d] = cycle;
          if (inj_ctrl_bits[d] == 1) begin
            exp_corrected[d]++;
          end else begin
            fault_cycle[d] = cycle;
            dead_expect[d] = 1'b1;
            send_hold[d] = 1'b1;
            p = null;
          end
          inj_ctrl_bits[d] = 0;
        end
        if (inj_flit_bits[d] > 0 && p != null && (inj_flit_kind[d] == 0
            || (inj_flit_kind[d] == 1 && index == 0) || (inj_flit_kind[d] == 2 && index > 0))) begin
          fwd.flit = FlitCodeW'(flip_bits(code_t'(fwd.flit), FlitCodeW, inj_flit_bits[d]));
          injected_cycle[d] = cycle;
          if (inj_flit_bits[d] == 1) begin
            exp_corrected[d]++;
          end else if (index == 0) begin
            p.swallowed = 1'b1;
            remove_order(p);
            exp_swallowed[d]++;
            swallow_ids.push_back(p.id);
          end else begin
            p.poison_at[index] = 1'b1;
            exp_uncorrectable[d]++;
            poison_ids.push_back(p.id);
            if (inj_ue_last[d]) begin
              // This flit reaches the threshold: it is kept, then the port dies
              inj_ue_last[d] = 1'b0;
              reason_expect[d] = DeadUe;
              fault_cycle[d] = cycle;
              dead_expect[d] = 1'b1;
              send_hold[d] = 1'b1;
            end
          end
          inj_flit_bits[d] = 0;
        end
        if (p != null) flit_taken(d, p, index);
        fwd_in[d] = fwd;
        last_fwd[d] = fwd;
        // The bus freezes at this body flit from the next cycle on
        if (inj_freeze[d] && p != null && index > 0 && !is_tail(bus.ctrl.ftype)) begin
          inj_freeze[d] = 1'b0;
          exp_hb_missed[d]++;  // the repeated word carries the same heartbeat
          freeze_active[d] = 1'b1;
          fault_cycle[d] = cycle + 1;
          send_hold[d] = 1'b1;
          dead_expect[d] = 1'b1;
        end
      end
      send_hb[d] = ~send_hb[d];

      // Credit word toward the router
      credit = '0;
      if (ret_due_cycle[d].size() > 0 && ret_due_cycle[d][0] <= cycle) begin
        credit.valid = 1'b1;
        credit.vc = VcW'(ret_due_vc[d].pop_front());
        void'(ret_due_cycle[d].pop_front());
        recv_occ[d][credit.vc]--;
      end else if (inj_extra_credit[d]) begin
        credit.valid = 1'b1;
        credit.vc = VcW'(0);
        inj_extra_credit[d] = 1'b0;
        fault_cycle[d] = cycle;
        dead_expect[d] = 1'b1;
        send_hold[d] = 1'b1;
      end
      credit.heartbeat = credit_hb[d];
      if (inj_credit_skip_hb[d]) begin
        credit.heartbeat = ~credit_hb[d];
        inj_credit_skip_hb[d] = 1'b0;
        exp_hb_missed[d]++;
        fault_cycle[d] = cycle;
        dead_expect[d] = 1'b1;
        send_hold[d] = 1'b1;
      end
      bwd_in[d] = encode_credit(credit);
      if (inj_credit_bits[d] > 0) begin
        bwd_in[d] = CreditCodeW'(flip_bits(code_t'(bwd_in[d]), CreditCodeW, inj_credit_bits[d]));
        injected_cycle[d] = cycle;
        if (inj_credit_bits[d] == 1) begin
          exp_corrected[d]++;
        end else begin
          fault_cycle[d] = cycle;
          dead_expect[d] = 1'b1;
          send_hold[d] = 1'b1;
        end
        inj_credit_bits[d] = 0;
      end
      credit_hb[d] = ~credit_hb[d];

      // Mirror
      mirror_in[d] = encode_mirror(mirror_dr[d]);
      if (cycle < mirror_double_until[d]) begin
        mirror_in[d] = MirrorCodeW'(flip_bits(code_t'(mirror_in[d]), MirrorCodeW, 2));
        exp_uncorrectable[d]++;
      end else if (inj_mirror_bits[d] > 0) begin
        mirror_in[d] = MirrorCodeW'(flip_bits(code_t'(mirror_in[d]), MirrorCodeW, inj_mirror_bits[d]));
        injected_cycle[d] = cycle;
        exp_corrected[d]++;
        inj_mirror_bits[d] = 0;
      end
      if (exp_corrected[d] - corrected_before > 1) multi_corrected_cycles++;
    end

    // Local network interfaces
    if (local_kill_on) begin
      local_kill_drive();
      return;
    end
    for (int v = 0; v < NumVcs; v++) begin
      send_credit[Local][v] += local_credit_due[v];
      if (send_credit[Local][v] > int'(VcDepth)) fail($sformatf("local input credit beyond the depth on VC %0d", v));
      local_credit_due[v] = 0;
    end
    bus = next_flit(Local, p, index);
    if (p != null) flit_taken(Local, p, index);
    local_in = bus;
    // The two network interfaces free slots on their own VCs independently, but by default
    // one credit is returned a cycle
    local_out_credit = '0;
    for (int k = 0; k < NumVcs; k++) begin
      int v;
      v = (k + cycle) % NumVcs;
      if (local_out_credit != '0 && !local_credit_parallel) break;
      if (local_ret_due[v].size() > 0 && local_ret_due[v][0] <= cycle) begin
        void'(local_ret_due[v].pop_front());
        local_out_credit[v] = 1'b1;
        recv_occ[Local][v]--;
      end
    end
  endfunction

  // TEST CONTROL
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
    #2;
  endtask

  task automatic reset_router(int silent_port);
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.ue_threshold = TmwCfgDefault.limits.ue_threshold;
    ctrl.hb_timeout = TmwCfgDefault.limits.hb_timeout;
    ctrl.age_threshold = TmwCfgDefault.limits.age_threshold;
    for (int d = 0; d < NumDirs; d++) begin
      link_exists[d] = next_tile(Tile, d) >= 0;
      mirror_dr[d] = link_exists[d] ? edge_set(next_tile(Tile, d)) : '0;
      send_hb[d] = 1'($urandom_range(1));
      credit_hb[d] = 1'($urandom_range(1));
      nbr_silent[d] = 1'b0;
      recv_dead[d] = 1'b0;
      recv_hb_seen[d] = 1'b0;
      rcred_hb_seen[d] = 1'b0;
      dead_expect[d] = 1'b0;
      reason_expect[d] = DeadFatal;
      dead_seen[d] = 1'b0;
      freeze_active[d] = 1'b0;
      fault_cycle[d] = 0;
    end
    for (int q = 0; q < 5; q++) begin
      for (int v = 0; v < NumVcs; v++) begin
        send_credit[q][v] = VcDepth;
        open_id[q][v] = -1;
        recv_occ[q][v] = 0;
      end
      send_rate[q] = 100;
      send_hold[q] = 1'b0;
      active_vc[q] = -1;
      recv_delay_max[q] = 0;
      recv_stall_pct[q] = 0;
      recv_fast[q] = 1'b1;
    end
    dr_expect = edge_set(Tile);
    epoch_expect = 1'b0;
    if (silent_port >= 0 && link_exists[silent_port]) begin
      nbr_silent[silent_port] = 1'b1;
      dead_expect[silent_port] = 1'b1;
      reason_expect[silent_port] = DeadTimeout;
      fault_cycle[silent_port] = int'(ctrl.hb_timeout) - 1;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);
  endtask

  // Faults that leave the router, its links and its neighbours alone
  function automatic ref_fault_map_t random_map(int faults);
    ref_fault_map_t map = '0;
    ref_fault_map_t trial;
    ref_dr_table_t  table_now;
    int             site;
    for (int n = 0; n < faults; n++) begin
      for (int attempt = 0; attempt < 100; attempt++) begin
        site = $urandom_range(NumFaults - 1);
        // Mostly faults in the router's own row or column, which change its registers
        if (attempt < 50 && $urandom_range(3) != 0 && !in_line(site)) continue;
        trial = add_fault(map, site);
        if (trial.dead_router[Tile]) continue;
        table_now = compute_dr(trial);
        if (touches_router(trial)) continue;
        map = trial;
        break;
      end
    end
    return map;
  endfunction

  function automatic bit in_line(int site);
    if (site < NumRouters) return tile_x(site) == tile_x(Tile) || tile_y(site) == tile_y(Tile);
    if (site < NumRouters + NumHLinks) return (site - NumRouters) / (tmw_pkg::MeshX - 1) == tile_y(Tile);
    return (site - NumRouters - NumHLinks) % tmw_pkg::MeshX == tile_x(Tile);
  endfunction

  // A fault at the router, one of its links or a neighbour would need a dead port
  function automatic bit touches_router(ref_fault_map_t map);
    int n;
    for (int d = 0; d < NumDirs; d++) begin
      n = next_tile(Tile, d);
      if (n < 0) continue;
      if (map.dead_router[n] || link_dead(map, Tile, ref_port_e'(d))) return 1'b1;
    end
    return map.dead_router[Tile];
  endfunction

  // Restore and bring the router's registers and the mirrors to a world table. Config flits
  // lower the router's registers, and each that lowers one must be forwarded with one more.
  task automatic set_world(input ref_dr_table_t world, input bit do_restore);
    if (do_restore) begin
      pulse_restore();
      epoch_expect = ~epoch_expect;
      dr_expect = edge_set(Tile);
      for (int d = 0; d < NumDirs; d++) if (dead_seen[d]) dr_expect[d] = '0;
      dr_change_cycle = cycle + 1;
      wait_cycles(6);
      if (status.epoch != epoch_expect) fail("epoch did not flip at the restore");
    end
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d]) continue;
      mirror_dr[d] = dr_set_t'(world[next_tile(Tile, d)]);
    end
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d] || int'(world[Tile][d]) >= int'(dr_expect[d])) continue;
      cfg_send_count[d].push_back(int'(world[Tile][d]));
      cfg_send_epoch[d].push_back(epoch_expect);
    end
    @(negedge clk);
    #1;
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d] || int'(world[Tile][d]) >= int'(dr_expect[d])) continue;
      // The flit is on the wire in this cycle
      dr_expect[d] = dr_t'(world[Tile][d]);
      dr_change_cycle = cycle;
      expect_config(back_dir(d), int'(world[Tile][d]) + 1, epoch_expect, cycle);
    end
    wait_cycles(8);
  endtask

  // Let every queue drain, then check that nothing is left open
  task automatic drain(int limit);
    int busy;
    int waited = 0;
    do begin
      wait_cycles(10);
      waited += 10;
      busy = 0;
      for (int q = 0; q < 5; q++) for (int v = 0; v < NumVcs; v++) busy += send_q[q][v].size();
      foreach (pkts[id]) begin
        packet p;
        p = pkts[id];
        if (local_loose && p.out_port == Local) continue;
        if (!p.done && !p.swallowed && !p.dropped && !p.settled && !(p.out_port < NumDirs && dead_seen[p.out_port])
            && !(p.out_port == Local && dead_local_seen)) busy++;
      end
      if (local_loose && loose_taken() != loose_received + ev_drained[Local] - drained_base[Local]) busy++;
      // Credits still held by the downstream models keep the router's output units busy
      for (int q = 0; q < NumDirs; q++) if (!nbr_silent[q]) busy += ret_due_cycle[q].size();
      for (int v = 0; v < NumVcs; v++) busy += local_ret_due[v].size();
    end while (busy > 0 && waited < limit);
    wait_cycles(40);
  endtask

  // Flits the router took toward the local output in the loose mode, a
  // poisoned tail included for a packet whose input was cut
  function automatic int loose_taken();
    int taken = 0;
    foreach (pkts[id]) begin
      packet p;
      p = pkts[id];
      if (p.out_port != Local || p.settled || p.swallowed || p.dropped) continue;
      taken += p.cut ? p.sent + 1 : p.sent;
    end
    return taken;
  endfunction

  // In the loose mode every flit toward the local output either left or was drained
  function automatic void settle_loose_local();
    int taken = loose_taken();
    int drained = ev_drained[Local] - drained_base[Local];
    if (loose_received + drained != taken) begin
      fail($sformatf("local output: %0d flits taken toward it, %0d left and %0d drained", taken, loose_received,
                     drained));
    end
    $display("local output: %0d flits taken toward it, %0d left, %0d drained", taken, loose_received, drained);
    foreach (pkts[id]) if (pkts[id].out_port == Local) pkts[id].settled = 1'b1;
    loose_received = 0;
    drained_base[Local] = ev_drained[Local];
  endfunction

  // Every flit toward a dead output either left before the death or was drained
  function automatic void settle_dead_output(int q);
    int taken = 0;
    int received = 0;
    int drained = ev_drained[q] - drained_base[q];
    foreach (pkts[id]) begin
      packet p;
      p = pkts[id];
      if (p.out_port != q || p.settled || p.swallowed || p.dropped) continue;
      taken += p.cut ? p.sent + 1 : p.flits.size();
      received += p.received;
      p.settled = 1'b1;
    end
    if (received + drained != taken) begin
      fail($sformatf("output %s: %0d flits taken, %0d left and %0d drained", dir_name(q), taken, received, drained));
    end
    $display("output %s dead: %0d flits taken toward it, %0d left before the death, %0d drained", dir_name(q),
             taken, received, drained);
    drained_base[q] = ev_drained[q];
  endfunction

  function automatic void final_checks();
    for (int q = 0; q < NumDirs; q++) if (link_exists[q] && dead_seen[q]) settle_dead_output(q);
    if (local_loose) settle_loose_local();
    else if (dead_local_seen) settle_dead_output(Local);
    foreach (pkts[id]) begin
      packet p;
      p = pkts[id];
      if (p.swallowed) begin
        if (p.received != 0) fail($sformatf("%s: swallowed but seen", pkt_name(p)));
        continue;
      end
      if (p.dropped || p.settled) continue;
      if (!p.done) fail($sformatf("%s never completed (%0d of %0d flits sent, %0d received%s)", pkt_name(p),
                                  p.sent, p.flits.size(), p.received, p.cut ? ", cut" : ""));
    end

    for (int q = 0; q < 5; q++) begin
      if (ev_drained[q] != drained_base[q]) begin
        fail($sformatf("%0d flits drained toward live output %s", ev_drained[q] - drained_base[q], dir_name(q)));
      end
    end

    // Open packets and credits
    for (int q = 0; q < 5; q++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (q < NumDirs && (!link_exists[q] || dead_seen[q])) continue;
        if (q == Local && dead_local_seen) continue;
        if (open_id[q][v] >= 0) fail($sformatf("output %s VC %0d left open by packet %0d", dir_name(q), v, open_id[q][v]));
        if (send_credit[q][v] != VcDepth) fail($sformatf("input %s VC %0d holds %0d of %0d credits", dir_name(q), v,
                                                         send_credit[q][v], VcDepth));
      end
    end
    for (int q = 0; q < 5; q++) begin
      if (q < NumDirs && !link_exists[q]) continue;
      if (!status.vcs_empty[q]) fail($sformatf("VCs of port %s not empty at the end", dir_name(q)));
    end

    // Event counts
    for (int d = 0; d < NumDirs; d++) begin
      if (!link_exists[d]) continue;
      if (ev_corrected[d] != exp_corrected[d]) fail($sformatf("port %s: %0d corrected events, %0d single errors injected",
                                                              dir_name(d), ev_corrected[d], exp_corrected[d]));
      // A swallowed head counts as uncorrectable too
      if (ev_uncorrectable[d] != exp_uncorrectable[d] + exp_swallowed[d]) fail($sformatf("port %s: %0d uncorrectable events, %0d expected",
                                                                      dir_name(d), ev_uncorrectable[d], exp_uncorrectable[d]));
      if (ev_swallowed[d] != exp_swallowed[d]) fail($sformatf("port %s: %0d heads swallowed, %0d expected",
                                                              dir_name(d), ev_swallowed[d], exp_swallowed[d]));
      if (ev_hb_missed[d] != exp_hb_missed[d]) fail($sformatf("port %s: %0d missed heartbeat events, %0d expected",
                                                              dir_name(d), ev_hb_missed[d], exp_hb_missed[d]));
      if (ev_died[d] != deaths[d]) fail($sformatf("port %s: %0d died pulses for %0d deaths", dir_name(d), ev_died[d], deaths[d]));
    end
    $display("unreachable: %0d events, %0d heads left with the verdict for the next router, %0d ejected here with it",
             ev_unreachable, exp_unreachable, exp_eject_unreachable);
    // The event marks the router that acts on the verdict, that is, ejects the packet
    if (ev_unreachable != exp_eject_unreachable) fail($sformatf("%0d unreachable events, %0d packets ejected with the verdict",
                                                                ev_unreachable, exp_eject_unreachable));
    $display("early switch: %0d responses could switch, %0d left in class 0 and %0d in class 1, %0d requests on an early hop, %0d sent in class 1 after an early hop, %0d class-1 verdicts for an east move",
             early_class[0] + early_class[1], early_class[0], early_class[1], early_requests, early_arrivals, exp_class_east);
    if (cfg_exp_port.size() > 0) begin
      fail($sformatf("%0d config flits never seen, first count %0d toward %s", cfg_exp_port.size(), cfg_exp_count[0],
                     dir_name(cfg_exp_port[0])));
    end
  endfunction

  function automatic void print_counts();
    int total = 0, done = 0, swallowed = 0, dropped = 0, cut = 0;
    foreach (pkts[id]) begin
      total++;
      done += pkts[id].done;
      swallowed += pkts[id].swallowed;
      dropped += pkts[id].dropped;
      cut += pkts[id].cut;
    end
    $display("packets: %0d made, %0d completed, %0d swallowed, %0d never taken, %0d cut by a dead input",
             total, done, swallowed, dropped, cut);
  endfunction

  `include "tb_router_tests.svh"
  `include "tb_router_local_kill.svh"

  // MAIN
  initial begin
    int silent;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    $display("tb_router: tile %0d (%0d,%0d), test %s, seed %0d", Tile, tile_x(Tile), tile_y(Tile), test_name, seed);
    // The timeout test keeps one neighbour silent from reset on
    silent = -1;
    if (test_name == "timeout") begin
      do silent = $urandom_range(NumDirs - 1); while (next_tile(Tile, silent) < 0);
    end
    reset_router(silent);
    run_test(test_name);
    final_checks();
    print_counts();
    if (errors == 0) begin
      $display("PASS tb_router %s", test_name);
    end else begin
      $error("tb_router %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
