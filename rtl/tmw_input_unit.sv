// Router input port: link decode, liveness check, four VC buffers and the lookahead route.
module tmw_input_unit
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault,
  parameter bit LinkPort = 1'b1,
  parameter port_e Port = PortN,
  parameter tile_t Tile = 0
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  link_fwd_t               fwd_i,
  output link_bwd_t               bwd_o,
  input  flit_bus_t               local_i,
  output logic      [ NumVcs-1:0] local_credit_o,
  input  dr_set_t   [NumDirs-1:0] neighbor_dr_i,
  output vc_front_t [ NumVcs-1:0] front_o,
  output logic      [ NumVcs-1:0][NumPorts-1:0][NumVcs/2-1:0] front_dest_o,  // port and message class
  input  logic                    grant_i,
  input  logic      [    VcW-1:0] grant_vc_i,
  input  logic      [ NumVcs-1:0] vc_grant_i,   // grant_i and grant_vc_i as one bit a VC
  input  logic      [ NumVcs-1:0] out_class_i,  // class of the output VC each front takes
  output flit_bus_t               xbar_o,
  output cfg_msg_t                cfg_o,
  input  logic                    dead_i,
  input  logic                    age_pulse_i,
  output logic                    word_ok_o,
  output logic                    ctrl_corrected_o,
  output logic                    flit_corrected_o,
  output logic                    uncorrectable_o,
  output logic                    hb_missed_o,
  output logic                    fatal_o,
  output logic                    head_swallowed_o,
  output logic                    vcs_empty_o
);

  // The local port holds one slot per VC beyond the places it gives credits
  // for, which only a synthesized tail takes
  localparam int unsigned Slots = LinkPort ? VcDepth : VcDepth + 1;
  localparam int unsigned BufDepth = NumVcs * Slots;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned PtrW = $clog2(Slots);
  localparam int unsigned CtrlBusW = $bits(ctrl_t);
  localparam link_bwd_t IdleCredit = {{(CreditCodeW - CreditWordW) {1'b1}}, {CreditWordW{1'b0}}};

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CreditW-1:0] count_t;
  typedef logic [BufAddrW-1:0] buf_addr_t;
  typedef logic [NumPorts-1:0][NumVcs/2-1:0] dest_t;

  typedef struct packed {
    logic            head;
    logic            tail;
    port_e           out_port;
    logic [VcW-1:0]  out_vc;
    logic            early;
    logic [QosW-1:0] qos;
  } front_fields_t;

  // EARLY SWITCH
  // The hop in direction dir to router next may take class 1 when every move
  // left to the packet from there is west, north or south, whatever faults
  // it can't see yet. An Extended-XY detour can turn back east, so Extended-XY
  // qualifies only once its column, or its westward row, is clear from next.
  function automatic logic early_hop(coord_t next, dr_t north, dr_t south, dr_t west, port_e dir,
                                     coord_t dst, alg_e alg);
    logic [CoordW-1:0] rows;
    logic [CoordW-1:0] columns;
    logic              column_clear;
    logic              row_clear;

    rows = dst.y > next.y ? dst.y - next.y : next.y - dst.y;
    columns = next.x - dst.x;
    column_clear = next.x == dst.x
        && DrW'(rows) <= (dst.y > next.y ? north : south);
    row_clear = next.y == dst.y && next.x > dst.x && DrW'(columns) <= west;
    if (!(dir inside {PortN, PortS, PortW})) return 1'b0;
    if (alg == AlgXy) return column_clear || row_clear;
    return next.x >= dst.x;
  endfunction

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(Slots - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic dest_t dest_of(port_e port, logic message_class);
    dest_t dest;
    dest = '0;
    for (int o = 0; o < NumPorts; o++) begin
      if (port == port_e'(o)) dest[o][message_class] = 1'b1;
    end
    return dest;
  endfunction

  function automatic logic is_data_type(flit_type_e ftype);
    return ftype == FlitBody || ftype == FlitHead || ftype == FlitTail || ftype == FlitHeadTail;
  endfunction

  // RECEIVED WORD
  // The link variant decodes its input register, the local variant takes the
  // tile's flit as it is. Both yield one stage-1 word below.
  ctrl_t in_ctrl;
  flit_t in_flit;
  logic  in_take;          // word is taken as a flit or a config flit
  logic  in_flit_error;    // double error in the flit
  logic  link_fatal;       // control word lost or heartbeat missed

  if (LinkPort) begin : g_link_rx
    logic       [CtrlCodeW-1:0] ctrl_code_q;
    logic       [FlitCodeW-1:0] flit_code_q;
    link_ctrl_t                 link_ctrl;
    logic                       ctrl_corrected;
    logic                       ctrl_uncorrectable;
    logic                       flit_corrected;
    logic                       flit_uncorrectable;
    logic                       synced_q;
    logic                       hb_q;
    logic                       halted_q;
    logic                       watching;
    logic                       hb_fresh;
    logic                       word_ok;

    // INPUT REGISTER
    // The control code resets to all zero, an uncorrectable word, which the
    // receiver ignores until it has seen its first good word.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_code_q <= '0;
      end else begin
        ctrl_code_q <= fwd_i.ctrl;
      end
    end

    always_ff @(posedge clk_i) begin
      flit_code_q <= fwd_i.flit;
    end

    // DECODE
    tmw_secded_dec #(
      .DataW(CtrlW)
    ) u_ctrl_dec (
      .code_i         (ctrl_code_q),
      .data_o         (link_ctrl),
      .corrected_o    (ctrl_corrected),
      .uncorrectable_o(ctrl_uncorrectable)
    );

    tmw_secded_dec #(
      .DataW(FlitW)
    ) u_flit_dec (
      .code_i         (flit_code_q),
      .data_o         (in_flit),
      .corrected_o    (flit_corrected),
      .uncorrectable_o(flit_uncorrectable)
    );

    // HEARTBEAT
    assign watching = !dead_i && !halted_q;
    assign hb_fresh = !synced_q || (link_ctrl.heartbeat != hb_q);
    assign word_ok = watching && !ctrl_uncorrectable && hb_fresh;
    assign hb_missed_o = watching && synced_q && !ctrl_uncorrectable && !hb_fresh;
    assign link_fatal = watching && synced_q && (ctrl_uncorrectable || !hb_fresh);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        synced_q <= 1'b0;
        hb_q     <= 1'b0;
      end else if (dead_i) begin
        synced_q <= 1'b0;
      end else if (word_ok) begin
        synced_q <= 1'b1;
        hb_q     <= link_ctrl.heartbeat;
      end
    end

    // HALT
    // After a fatal error nothing more is taken from the link until the fault
    // manager has declared the port dead.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        halted_q <= 1'b0;
      end else if (dead_i) begin
        halted_q <= 1'b0;
      end else if (fatal_o) begin
        halted_q <= 1'b1;
      end
    end

    logic unused_local;
    assign unused_local = ^local_i;

    assign in_ctrl = link_ctrl.ctrl;
    assign in_take = word_ok && in_ctrl.valid;
    assign in_flit_error = flit_uncorrectable;
    assign word_ok_o = word_ok;
    assign ctrl_corrected_o = watching && !ctrl_uncorrectable && ctrl_corrected;
    assign flit_corrected_o = in_take && flit_corrected;

`ifndef SYNTHESIS
    // An unknown bit of a code word makes its SECDED verdict unknown, which
    // would spread into the swallow decision and the VC counts. The run
    // stops here instead, naming the port that took the word.
    /* verilator lint_off SYNCASYNCNET */
    a_ctrl_word_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ctrl_code_q))
    else $error("router %0d input %0d: control word with unknown bits", Tile, Port);

    a_flit_word_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_take |-> !$isunknown(flit_code_q))
    else $error("router %0d input %0d: flit word taken with unknown bits", Tile, Port);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end else begin : g_local_rx
    assign in_ctrl = local_i.ctrl;
    assign in_flit = local_i.flit;
    assign in_take = in_ctrl.valid && !dead_i;
    assign in_flit_error = 1'b0;
    assign link_fatal = 1'b0;
    assign word_ok_o = 1'b0;
    assign hb_missed_o = 1'b0;
    assign ctrl_corrected_o = 1'b0;
    assign flit_corrected_o = 1'b0;

    logic unused_link;
    assign unused_link = ^fwd_i;
  end

  if (LinkPort == (Port == PortL)) begin : g_bad_port
    $error("input unit: the local port has no link and every other port has one");
  end

  // CLASSIFY
  logic           in_data;
  logic           in_config;
  logic           in_head;
  logic           in_tail;
  logic [VcW-1:0] in_vc;
  // Only the source, destination and QoS level of a header are read at a hop
  /* verilator lint_off UNUSEDSIGNAL */
  head_t          in_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_data = in_take && is_data_type(in_ctrl.ftype);
  assign in_config = LinkPort && in_take && in_ctrl.ftype == FlitConfig;
  assign in_head = is_head(in_ctrl.ftype);
  assign in_tail = is_tail(in_ctrl.ftype);
  assign in_vc = in_ctrl.vc;
  assign in_header = head_t'(in_flit.payload);

  assign cfg_o.valid = in_config && !in_flit_error;
  assign cfg_o.cfg = cfg_flit_t'(in_flit.payload[$bits(cfg_flit_t)-1:0]);

  // VC STATE
  count_t        [NumVcs-1:0]              count_q;
  count_t        [NumVcs-1:0]              owed_q;         // credits due for swallowed flits
  ptr_t          [NumVcs-1:0]              read_ptr_q;
  ptr_t          [NumVcs-1:0]              write_ptr_q;
  logic          [NumVcs-1:0]              open_q;         // last flit written was not a tail
  logic          [NumVcs-1:0]              swallow_q;      // dropping a packet whose head was lost
  port_e         [NumVcs-1:0]              packet_port_q;  // route of the packet being written
  logic          [NumVcs-1:0][   VcW-1:0]  packet_vc_q;
  logic          [NumVcs-1:0][  QosW-1:0]  packet_qos_q;
  front_fields_t [NumVcs-1:0]              front;          // fields of the front entry
  dest_t         [NumVcs-1:0]              front_dest;     // its port and message class, one-hot
  logic          [NumVcs-1:0]              nonempty_q;     // count_q is not zero
  front_fields_t [NumVcs-1:0][Slots-1:0]   entry_q;        // the same fields of every entry

  // ARRIVAL CHECKS
  // A flit into a full VC, out of packet order or with an impossible port is
  // refused. On a link it is fatal, the tile port only asserts.
  logic in_full;
  logic in_order_error;
  logic in_port_error;
  logic in_refused;
  logic in_fatal;

  assign in_full = (count_q[in_vc] + owed_q[in_vc]) >= count_t'(VcDepth);
  assign in_order_error = in_head ? (open_q[in_vc] || swallow_q[in_vc])
                                  : !(open_q[in_vc] || swallow_q[in_vc]);
  assign in_port_error = in_head && !in_ctrl.unreachable && in_ctrl.out_port > PortL;
  assign in_refused = in_take && (!(in_data || in_config)
      || (in_data && (in_full || in_order_error || in_port_error)));
  assign in_fatal = LinkPort && in_refused;

  // SWALLOW OR KEEP
  logic in_accept;
  logic in_swallow;
  logic in_swallow_start;

  assign in_swallow_start = in_data && !in_refused && !swallow_q[in_vc] && in_head && in_flit_error;
  assign in_swallow = in_data && !in_refused && (swallow_q[in_vc] || in_swallow_start);
  assign in_accept = in_data && !in_refused && !in_swallow;

  // LOOKAHEAD
  // The route unit works for the neighbour that the head goes to, with that
  // neighbour's mirrored domain registers. One route unit per possible
  // direction and per algorithm runs with the neighbour's coordinates and the
  // algorithm as constants. The head's output port picks the result of each
  // algorithm, and the algorithm bit picks between the two last. On the local
  // port the bit arrives late with the tile's flit, and it would otherwise
  // steer the axis selects of every route unit and early flag.
  localparam int unsigned NumAlgs = 2;

  // Routing fields and class of a head under one algorithm
  typedef struct packed {
    port_e        out_port;
    logic         unreachable;
    route_state_t route_state;
    logic         out_class;
    logic         early;
  } head_route_t;

  port_e                      here_port;
  logic                       request;
  logic                       pair_parity;
  head_route_t [NumAlgs-1:0]  alg_route;
  head_route_t                head_route;
  logic                       out_class;
  logic        [    VcW-1:0]  out_vc;

  // The target drops a request that overtook an earlier one of its source with
  // a NACK (reason early), so every request of one source and destination
  // takes the same classes. An early hop switches a request only when the
  // parity of the pair is 1. Responses take whichever class the VC allocator
  // finds free.
  assign request = in_vc[1] == VcReq0[1];
  assign pair_parity = ^{in_header.src, in_header.dst};

  assign here_port = in_ctrl.unreachable ? PortL : in_ctrl.out_port;

  for (genvar a = 0; a < NumAlgs; a++) begin : g_alg
    port_e        [NumDirs-1:0] ahead_port;
    route_state_t [NumDirs-1:0] ahead_state;
    logic         [NumDirs-1:0] ahead_unreachable;
    logic         [NumDirs-1:0] ahead_early;
    head_route_t  [NumDirs-1:0] dir_route;  // a head that leaves in direction d

    for (genvar d = 0; d < NumDirs; d++) begin : g_ahead
      // No head leaves by its own input port or toward the mesh edge
      if (d != int'(Port)
          && mesh_edge_distance(tile_coord(Tile), port_e'(d), Cfg.mesh_x, Cfg.mesh_y) != '0)
      begin : g_route
        tmw_route_unit #(
          .Cfg(Cfg)
        ) u_route (
          .router_i     (neighbor(tile_coord(Tile), port_e'(d))),
          .dr_i         (neighbor_dr_i[d]),
          .in_port_i    (opposite(port_e'(d))),
          .dst_i        (tile_coord(in_header.dst)),
          .alg_i        (alg_e'(a)),
          .state_i      (in_ctrl.route_state),
          .out_port_o   (ahead_port[d]),
          .state_o      (ahead_state[d]),
          .unreachable_o(ahead_unreachable[d])
        );

        assign ahead_early[d] = early_hop(
            neighbor(tile_coord(Tile), port_e'(d)),
            neighbor_dr_i[d][PortN],
            neighbor_dr_i[d][PortS],
            neighbor_dr_i[d][PortW],
            port_e'(d),
            tile_coord(in_header.dst),
            alg_e'(a)
        );
      end else begin : g_none
        assign ahead_port[d] = PortL;
        assign ahead_state[d] = '0;
        assign ahead_unreachable[d] = 1'b1;
        assign ahead_early[d] = 1'b0;

        logic unused_dr;
        assign unused_dr = ^neighbor_dr_i[d];
      end
    end

    // A packet that leaves in class 1 must never move east at the next router.
    // No path of the routing function asks for it, so only a header outside
    // every path gets here, and it is ejected there as unreachable. The class
    // and this check are formed for every direction, so that the head's
    // output port, which arrives late on the local port, picks last.
    always_comb begin
      for (int d = 0; d < NumDirs; d++) begin
        logic head_class;
        head_class = class_after(in_vc[0], Port, port_e'(d))
            || (request && ahead_early[d] && pair_parity);
        dir_route[d] = '0;
        dir_route[d].out_port = PortL;
        dir_route[d].unreachable = 1'b1;
        dir_route[d].out_class = head_class;
        dir_route[d].early = ahead_early[d] && !head_class && !request;
        if (!(head_class && ahead_port[d] == PortE)) begin
          dir_route[d].out_port = ahead_port[d];
          dir_route[d].unreachable = ahead_unreachable[d];
          dir_route[d].route_state = ahead_state[d];
        end
      end
    end

    // A head that leaves by the local port needs no lookahead
    always_comb begin
      alg_route[a] = '0;
      alg_route[a].out_port = PortL;
      alg_route[a].unreachable = here_port != PortL || in_ctrl.unreachable;
      alg_route[a].out_class = in_vc[0];
      for (int d = 0; d < NumDirs; d++) begin
        if (here_port == port_e'(d)) alg_route[a] = dir_route[d];
      end
    end
  end

  assign head_route = alg_route[in_ctrl.alg];
  assign out_class = head_route.out_class;
  assign out_vc = {in_vc[1], out_class};

  // OUTGOING CONTROL
  // A head gets the next router's routing fields, the other flits carry type,
  // VC, poison and the algorithm, with the routing fields zero.
  ctrl_t in_out_ctrl;

  always_comb begin
    in_out_ctrl = '0;
    in_out_ctrl.valid = 1'b1;
    in_out_ctrl.ftype = in_ctrl.ftype;
    in_out_ctrl.poison = in_ctrl.poison || in_flit_error;
    in_out_ctrl.alg = in_ctrl.alg;
    if (in_head) begin
      in_out_ctrl.out_port = head_route.out_port;
      in_out_ctrl.unreachable = head_route.unreachable;
      in_out_ctrl.route_state = head_route.route_state;
    end
  end

  // TAIL SYNTHESIS
  // On a dead port the write side is free, so one VC a cycle whose packet is
  // still open gets a poisoned tail as soon as it has a free slot. On the
  // local port the spare slot of each VC is free for it, so the tail is
  // written in the first cycles of a kill, long before a revival.
  logic [NumVcs-1:0] synth_want;
  logic              synth_valid;
  logic [VcW-1:0]    synth_vc;

  always_comb begin
    synth_want = '0;
    for (int v = 0; v < NumVcs; v++) begin
      synth_want[v] = dead_i && open_q[v] && count_q[v] < count_t'(Slots);
    end
    synth_valid = |synth_want;
    synth_vc = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (synth_want[v]) synth_vc = VcW'(v);
    end
  end

  // BUFFER WRITE
  logic           write_valid;
  logic [VcW-1:0] write_vc;
  logic           write_head;
  logic           write_tail;
  port_e          write_port;
  logic [VcW-1:0] write_out_vc;
  logic           write_early;
  logic [QosW-1:0] write_qos;
  ctrl_t          write_ctrl;
  flit_t          write_flit;
  buf_addr_t      write_addr;

  // Buffer addresses per VC come straight from the pointers, so a late VC index only
  // steers a mux and never an adder
  buf_addr_t [NumVcs-1:0] vc_write_addr;
  buf_addr_t [NumVcs-1:0] vc_read_addr;

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_addr
    assign vc_write_addr[v] = buf_addr_t'(v * Slots) + buf_addr_t'(write_ptr_q[v]);
    assign vc_read_addr[v]  = buf_addr_t'(v * Slots) + buf_addr_t'(read_ptr_q[v]);
  end

  // The word and VC selects use the dead flag, a flop, and not in_accept. A dead port takes
  // nothing and a live one synthesizes nothing, so both pick the same word whenever a write
  // happens, and the late accept decision reaches only the write enable.
  always_comb begin
    write_valid = in_accept || synth_valid;
    write_vc = dead_i ? synth_vc : in_vc;
    if (!dead_i) begin
      write_head = in_head;
      write_tail = in_tail;
      write_ctrl = in_out_ctrl;
      write_flit = in_flit;
    end else begin
      write_head = 1'b0;
      write_tail = 1'b1;
      write_ctrl = '0;
      write_ctrl.valid = 1'b1;
      write_ctrl.ftype = FlitTail;
      write_ctrl.poison = 1'b1;
      write_flit = '0;
    end
    write_early = 1'b0;
    if (!dead_i && in_head) begin
      write_port = here_port;
      write_out_vc = out_vc;
      write_early = head_route.early;
      write_qos = in_header.qos;
    end else begin
      write_port = packet_port_q[write_vc];
      write_out_vc = packet_vc_q[write_vc];
      write_qos = packet_qos_q[write_vc];
    end
    write_ctrl.vc = write_out_vc;
    write_addr = vc_write_addr[write_vc];
  end

  // BUFFER READ
  // The allocators pop the front of the granted VC; the RAMs answer in stage 3.
  // The read registers load in every cycle in which some VC holds a flit, and
  // not only on a grant, which arrives late in stage 2 and would otherwise
  // drive the enables of all 179 read data flops. Their word is used only in
  // the cycle after a grant.
  buf_addr_t read_addr;
  logic      read_enable;
  flit_t     read_flit;
  ctrl_t     read_ctrl;
  logic      pop_q;

  assign read_addr = vc_read_addr[grant_vc_i];

  always_comb begin
    read_enable = 1'b0;
    for (int v = 0; v < NumVcs; v++) begin
      if (count_q[v] != '0) read_enable = 1'b1;
    end
  end

  // Write ports of the control RAM and the entry fields, and the flit RAM's enable
  logic          flit_write;
  logic          ctrl_write;
  buf_addr_t     ctrl_write_addr;
  ctrl_t         ctrl_write_data;
  ctrl_t         ram_ctrl;
  logic          entry_write;
  logic [VcW-1:0] entry_write_vc;
  ptr_t          entry_write_ptr;
  front_fields_t entry_write_fields;

  // On the local port the check field has a RAM of its own, so that the spare
  // slots leave both RAMs in flops
  localparam int unsigned FlitRamW = LinkPort ? FlitW : PayloadW;

  tmw_ram_1r1w #(
    .Depth(BufDepth),
    .Width(FlitRamW)
  ) u_flit_ram (
    .clk_i       (clk_i),
    .write_i     (flit_write),
    .write_addr_i(write_addr),
    .write_data_i(write_flit[FlitRamW-1:0]),
    .read_i      (read_enable),
    .read_addr_i (read_addr),
    .read_data_o (read_flit[FlitRamW-1:0])
  );

  if (!LinkPort) begin : g_check_ram
    tmw_ram_1r1w #(
      .Depth(BufDepth),
      .Width(CheckW)
    ) u_check_ram (
      .clk_i       (clk_i),
      .write_i     (flit_write),
      .write_addr_i(write_addr),
      .write_data_i(write_flit.check),
      .read_i      (read_enable),
      .read_addr_i (read_addr),
      .read_data_o (read_flit.check)
    );
  end

  tmw_ram_1r1w #(
    .Depth(BufDepth),
    .Width(CtrlBusW)
  ) u_ctrl_ram (
    .clk_i       (clk_i),
    .write_i     (ctrl_write),
    .write_addr_i(ctrl_write_addr),
    .write_data_i(ctrl_write_data),
    .read_i      (read_enable),
    .read_addr_i (read_addr),
    .read_data_o (ram_ctrl)
  );

  // SLOT AGES
  // Every slot counts the age pulses since its flit was written, saturating
  // at 3. A free slot is cleared in every cycle instead of on the write, so
  // the late accept decision stays off these flops. The slot at the write
  // pointer is free unless the VC is full.
  typedef logic [1:0] age_t;

  age_t [NumVcs-1:0][Slots-1:0]   age_q;
  logic [NumVcs-1:0]              front_old;
  logic                           pop_old_q;  // the popped head stayed two age periods or more

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int e = 0; e < Slots; e++) begin
          if (write_ptr_q[v] == ptr_t'(e) && count_q[v] != count_t'(Slots)) begin
            age_q[v][e] <= '0;
          end else if (age_pulse_i && age_q[v][e] != '1) begin
            age_q[v][e] <= age_q[v][e] + 1'b1;
          end
        end
      end
    end
  end

  // The old flag of each front comes from flops, so the grant only picks one
  // of four bits on its way to pop_old_q.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      front_old[v] = 1'b0;
      for (int e = 0; e < Slots; e++) begin
        if (read_ptr_q[v] == ptr_t'(e)) front_old[v] = front[v].head && age_q[v][e][1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q     <= 1'b0;
      pop_old_q <= 1'b0;
    end else begin
      pop_q     <= grant_i;
      pop_old_q <= front_old[grant_vc_i];
    end
  end

  // The buffer holds the class the packet arrived with. The class that the
  // VC allocator gave it is kept from the grant.
  logic pop_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_class_q <= 1'b0;
    end else begin
      pop_class_q <= out_class_i[grant_vc_i];
    end
  end

  // An old head leaves poisoned, so the NI at its destination drops the copy
  always_comb begin
    xbar_o.ctrl = read_ctrl;
    xbar_o.ctrl.vc[0] = pop_class_q;
    xbar_o.ctrl.valid = pop_q;
    xbar_o.ctrl.poison = read_ctrl.poison || pop_old_q;
    xbar_o.flit = read_flit;
  end

  // CREDIT RETURN
  // A popped flit returns its credit at once. On a link a synthesized tail is
  // popped only while the port is dead, because a link port revives with
  // empty VCs, so the dead flag alone keeps its credit off the link. Credits of swallowed
  // flits wait in owed_q for a free credit slot. When a grant and an owed
  // credit compete, the turn alternates and the loser is owed, so neither
  // can starve.
  logic              grant_credit;
  logic [NumVcs-1:0] owed_nonzero;
  logic              owed_any;
  logic [VcW-1:0]    owed_vc;
  logic              use_owed;
  logic              turn_q;
  logic              credit_valid;
  logic [VcW-1:0]    credit_vc;

  assign grant_credit = LinkPort && grant_i && !dead_i;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) owed_nonzero[v] = owed_q[v] != '0;
    owed_any = |owed_nonzero;
    owed_vc = '0;
    for (int v = NumVcs - 1; v >= 0; v--) begin
      if (owed_nonzero[v]) owed_vc = VcW'(v);
    end
  end

  assign use_owed = owed_any && (!grant_credit || turn_q);
  assign credit_valid = use_owed || grant_credit;
  assign credit_vc = use_owed ? owed_vc : grant_vc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (owed_any && grant_credit) begin
      turn_q <= !turn_q;
    end
  end

  if (LinkPort) begin : g_link_tx
    link_credit_t credit_word;
    link_bwd_t    credit_code;
    link_bwd_t    credit_code_q;
    logic         hb_tx_q;

    assign credit_word.valid = credit_valid;
    assign credit_word.vc = credit_vc;
    assign credit_word.heartbeat = !hb_tx_q;

    tmw_secded_enc #(
      .DataW(CreditWordW)
    ) u_credit_enc (
      .data_i(credit_word),
      .code_o(credit_code)
    );

    // The reset value is the idle word with heartbeat 0
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_code_q <= IdleCredit;
        hb_tx_q       <= 1'b0;
      end else begin
        credit_code_q <= dead_i ? '0 : credit_code;
        hb_tx_q       <= !hb_tx_q;
      end
    end

    assign bwd_o = credit_code_q;
    assign local_credit_o = '0;
  end else begin : g_local_tx
    logic [NumVcs-1:0] local_credit_q;

    // Every popped flit returns its credit to the tile, also on a dead port
    // and also a synthesized tail, whose place the NI gave up at the kill.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        local_credit_q <= '0;
      end else begin
        local_credit_q <= vc_grant_i;
      end
    end

    assign local_credit_o = local_credit_q;
    assign bwd_o = '0;

    logic unused_credit;
    assign unused_credit = ^{credit_valid, credit_vc};
  end

  // VC UPDATE
  logic [NumVcs-1:0] push;
  logic [NumVcs-1:0] pop;
  logic [NumVcs-1:0] swallowed;

  // The grant arrives late in stage 2, so the next count and owed values are
  // prepared for each grant outcome and the grant only picks one of them.
  count_t [NumVcs-1:0] count_push;
  count_t [NumVcs-1:0] owed_swallow;
  count_t [NumVcs-1:0] owed_no_grant;     // no credit from a grant this cycle
  count_t [NumVcs-1:0] owed_grant_here;   // the grant's credit is for this VC
  count_t [NumVcs-1:0] owed_grant_other;  // the grant's credit is for another VC
  logic                owed_turn;         // an owed credit wins over a grant

  assign owed_turn = owed_any && turn_q;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      logic first_owed;
      push[v] = write_valid && write_vc == VcW'(v);
      pop[v] = vc_grant_i[v];
      swallowed[v] = in_swallow && in_vc == VcW'(v);
      count_push[v] = count_q[v] + count_t'(push[v]);
      owed_swallow[v] = owed_q[v] + count_t'(swallowed[v]);

      first_owed = owed_any && owed_vc == VcW'(v);
      owed_no_grant[v] = owed_swallow[v] - count_t'(first_owed);
      owed_grant_other[v] = owed_swallow[v] - count_t'(owed_turn && first_owed);
      owed_grant_here[v] = owed_grant_other[v] + count_t'(owed_turn);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      nonempty_q    <= '0;
      owed_q        <= '0;
      read_ptr_q    <= '0;
      write_ptr_q   <= '0;
      open_q        <= '0;
      swallow_q     <= '0;
      packet_port_q <= {NumVcs{PortL}};
      packet_vc_q   <= '0;
      packet_qos_q  <= '0;
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        count_q[v] <= pop[v] ? count_push[v] - 1'b1 : count_push[v];
        nonempty_q[v] <= pop[v] ? count_push[v] > count_t'(1) : count_push[v] != '0;
        if (dead_i) begin
          owed_q[v] <= '0;
        end else if (!grant_credit) begin
          owed_q[v] <= owed_no_grant[v];
        end else if (pop[v]) begin
          owed_q[v] <= owed_grant_here[v];
        end else begin
          owed_q[v] <= owed_grant_other[v];
        end

        if (push[v]) write_ptr_q[v] <= ptr_next(write_ptr_q[v]);
        if (pop[v]) read_ptr_q[v] <= ptr_next(read_ptr_q[v]);
        if (push[v]) open_q[v] <= !write_tail;

        if (dead_i) begin
          swallow_q[v] <= 1'b0;
        end else if (swallowed[v]) begin
          swallow_q[v] <= !in_tail;
        end

        if (push[v] && write_head) begin
          packet_port_q[v] <= write_port;
          packet_vc_q[v]   <= write_out_vc;
          packet_qos_q[v]  <= write_qos;
        end
      end
    end
  end

  // FRONTS
  // The fields of each VC's front entry come from flops, so the allocators do
  // not start from a mux behind the read pointer. The output port and message
  // class are kept a second time, one-hot, which the allocators read in place
  // of a decode with a wide fan-out.
  //
  // The next front is one of three words: the entry behind the front, the
  // flit written in this cycle, or the front itself. All three are registered
  // as they are, and the choice is registered beside them and made after the
  // flops. The grant, which ends the stage 2 loop, and the accept decision of
  // the local port then drive two select flops a VC instead of a select of
  // every field.
  front_fields_t [NumVcs-1:0] behind;
  front_fields_t              written;
  dest_t                      written_dest;
  logic          [NumVcs-1:0] take_behind;   // popped with more flits behind
  logic          [NumVcs-1:0] take_written;  // the written flit becomes the front

  front_fields_t [NumVcs-1:0] behind_q;
  front_fields_t              written_q;
  front_fields_t [NumVcs-1:0] held_q;
  dest_t         [NumVcs-1:0] behind_dest_q;
  dest_t                      written_dest_q;
  dest_t         [NumVcs-1:0] held_dest_q;
  logic          [NumVcs-1:0] take_behind_q;
  logic          [NumVcs-1:0] take_written_q;

  assign written = '{
          head: write_head,
          tail: write_tail,
          out_port: write_port,
          out_vc: write_out_vc,
          early: write_early,
          qos: write_qos
      };
  assign written_dest = dest_of(write_port, write_out_vc[1]);

  // LATE WRITE
  // The tile's flit arrives late in the cycle. Its accept decision would
  // drive the enables of all control and field entries, and the lookahead
  // route of a head their data pins. The local port therefore writes both
  // one cycle late, from registers, and until then a read of the entry takes
  // the registered word. The entry behind a front is compared with the
  // pending write, and the control word of a pop takes a flag that the
  // grant's VC index picks from flops, like the old flag. The flit RAM is
  // written at once whenever a flit is offered and its VC has room, so its
  // enables wait for no check. A flit that is refused after all leaves its
  // word in a free entry.
  logic          [NumVcs-1:0] behind_pending;  // the pending entry is the one behind the front
  logic          [NumVcs-1:0] front_pending;   // the pending entry is the front
  front_fields_t              pend_fields;

  if (LinkPort) begin : g_write_direct
    assign flit_write = write_valid;
    assign ctrl_write = write_valid;
    assign ctrl_write_addr = write_addr;
    assign ctrl_write_data = write_ctrl;
    assign entry_write = write_valid;
    assign entry_write_vc = write_vc;
    assign entry_write_ptr = write_ptr_q[write_vc];
    assign entry_write_fields = written;
    assign behind_pending = '0;
    assign front_pending = '0;
    assign pend_fields = '0;
    assign read_ctrl = ram_ctrl;
  end else begin : g_write_late
    logic              pend_valid_q;
    logic [VcW-1:0]    pend_vc_q;
    ptr_t              pend_ptr_q;
    buf_addr_t         pend_addr_q;
    ctrl_t             pend_ctrl_q;
    front_fields_t     pend_fields_q;
    logic              pop_pend_q;
    ctrl_t             pop_pend_ctrl_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_valid_q <= 1'b0;
        pop_pend_q   <= 1'b0;
      end else begin
        pend_valid_q <= write_valid;
        pop_pend_q   <= front_pending[grant_vc_i];
      end
    end

    always_ff @(posedge clk_i) begin
      pend_vc_q       <= write_vc;
      pend_ptr_q      <= write_ptr_q[write_vc];
      pend_addr_q     <= write_addr;
      pend_ctrl_q     <= write_ctrl;
      pend_fields_q   <= written;
      pop_pend_ctrl_q <= pend_ctrl_q;
    end

    always_comb begin
      for (int v = 0; v < NumVcs; v++) begin
        front_pending[v] = pend_valid_q && pend_vc_q == VcW'(v) && pend_ptr_q == read_ptr_q[v];
        behind_pending[v] = pend_valid_q && pend_vc_q == VcW'(v)
            && pend_ptr_q == ptr_next(read_ptr_q[v]);
      end
    end

    assign flit_write = dead_i ? synth_valid : in_ctrl.valid && !in_full;
    assign ctrl_write = pend_valid_q;
    assign ctrl_write_addr = pend_addr_q;
    assign ctrl_write_data = pend_ctrl_q;
    assign entry_write = pend_valid_q;
    assign entry_write_vc = pend_vc_q;
    assign entry_write_ptr = pend_ptr_q;
    assign entry_write_fields = pend_fields_q;
    assign pend_fields = pend_fields_q;
    assign read_ctrl = pop_pend_q ? pop_pend_ctrl_q : ram_ctrl;
  end

  // Entry fields are only read where count_q says an entry is valid
  always_ff @(posedge clk_i) begin
    if (entry_write) entry_q[entry_write_vc][entry_write_ptr] <= entry_write_fields;
  end

  // A compare per entry keeps the pointer from indexing past the VC
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      behind[v] = entry_q[v][0];
      for (int e = 1; e < Slots; e++) begin
        if (ptr_next(read_ptr_q[v]) == ptr_t'(e)) behind[v] = entry_q[v][e];
      end
      if (behind_pending[v]) behind[v] = pend_fields;
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      take_behind[v] = pop[v] && count_q[v] > count_t'(1);
      take_written[v] = push[v] && (pop[v] ? count_q[v] <= count_t'(1) : count_q[v] == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    written_q      <= written;
    written_dest_q <= written_dest;
    for (int v = 0; v < NumVcs; v++) begin
      behind_q[v]      <= behind[v];
      behind_dest_q[v] <= dest_of(behind[v].out_port, behind[v].out_vc[1]);
      held_q[v]        <= front[v];
      held_dest_q[v]   <= front_dest[v];
    end
  end

  // No reset, like the words they choose. They are known from the first
  // clock edge of the reset on.
  always_ff @(posedge clk_i) begin
    take_behind_q  <= take_behind;
    take_written_q <= take_written;
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      front[v] = held_q[v];
      front_dest[v] = held_dest_q[v];
      if (take_behind_q[v]) begin
        front[v] = behind_q[v];
        front_dest[v] = behind_dest_q[v];
      end else if (take_written_q[v]) begin
        front[v] = written_q;
        front_dest[v] = written_dest_q;
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      front_o[v].valid = nonempty_q[v];
      front_o[v].head = front[v].head;
      front_o[v].tail = front[v].tail;
      front_o[v].out_port = front[v].out_port;
      front_o[v].out_vc = front[v].out_vc;
      front_o[v].early = front[v].head && front[v].early;
      front_o[v].qos = front[v].qos;
    end
  end

  assign front_dest_o = front_dest;

  // FLAGS
  assign fatal_o = link_fatal || in_fatal;
  assign uncorrectable_o = LinkPort && in_take && !in_fatal && in_flit_error;
  assign head_swallowed_o = in_swallow_start;

  always_comb begin
    vcs_empty_o = 1'b1;
    for (int v = 0; v < NumVcs; v++) begin
      if (count_q[v] != '0 || owed_q[v] != '0 || open_q[v] || swallow_q[v]) vcs_empty_o = 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_grant_front_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> front_o[grant_vc_i].valid);

  a_grant_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> read_enable);

  a_vc_grant_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vc_grant_i == (grant_i ? NumVcs'(1) << grant_vc_i : '0));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid |-> int'(count_q[write_vc]) + int'(owed_q[write_vc]) < Slots);

  for (genvar v = 0; v < NumVcs; v++) begin : g_slot_checks
    a_slots_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(count_q[v]) + int'(owed_q[v]) <= Slots);
  end

  a_write_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid |-> in_accept == !dead_i);

  a_nothing_taken_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dead_i |-> !in_accept && !cfg_o.valid);

  for (genvar v = 0; v < NumVcs; v++) begin : g_front_checks
    a_front_matches_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q[v] != '0 |-> front[v] == (front_pending[v] ? pend_fields : entry_q[v][read_ptr_q[v]]));

    a_front_dest_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q[v] != '0 |-> front_dest[v] == dest_of(front[v].out_port, front[v].out_vc[1]));

    a_nonempty_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) nonempty_q[v] == (count_q[v] != '0));
  end

  // A slot that holds a flit changes its age only on a pulse, and a written
  // slot starts from zero. The held test is written out in the property, so
  // that every operand is sampled at the same edge.
  for (genvar v = 0; v < NumVcs; v++) begin : g_age_checks
    for (genvar e = 0; e < Slots; e++) begin : g_slot
      a_age_moves_on_pulse :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (e >= int'(read_ptr_q[v]) ? e - int'(read_ptr_q[v])
                                  : e + int'(Slots) - int'(read_ptr_q[v])) < int'(count_q[v])
        && !age_pulse_i |=> $stable(age_q[v][e]));

      a_age_starts_at_zero :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        push[v] && write_ptr_q[v] == ptr_t'(e) |=> age_q[v][e] == '0);
    end
  end

  a_age_poisons_heads_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_q && pop_old_q |-> is_head(xbar_o.ctrl.ftype));

  // CLASS RULE
  // A class-1 packet stays in class 1, only a class-0 head may switch early,
  // and nothing that may leave in class 1 is routed east at the next router
  for (genvar v = 0; v < NumVcs; v++) begin : g_class_checks
    if (v % 2 == 1) begin : g_class_one
      a_class_one_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        front_o[v].valid |-> front_o[v].out_vc[0] && !front_o[v].early);
    end
  end

  a_class_one_leaves_in_class_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_i && grant_vc_i[0] |-> out_class_i[grant_vc_i]);

  a_early_never_east :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid && write_head && (write_early || write_out_vc[0])
        |-> write_ctrl.unreachable || write_ctrl.out_port != PortE);

  a_xbar_follows_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |=> xbar_o.ctrl.valid);

  a_credit_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(local_credit_o));

  if (!LinkPort) begin : g_local_checks
    // Every bit of a tile flit must be known, the payload included: the next
    // router decodes all of it, and stale bytes that are harmless in silicon
    // would make that verdict unknown in simulation.
    a_local_valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(local_i.ctrl.valid))
    else $error("router %0d local input: valid bit unknown", Tile);

    a_local_flit_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_i.ctrl.valid |-> !$isunknown(local_i))
    else $error("router %0d local input: flit with unknown bits", Tile);

    a_local_no_config :
    assert property (@(posedge clk_i) disable iff (!rst_ni) local_i.ctrl.valid |-> is_data_type(
        local_i.ctrl.ftype
    ));

    a_local_accepted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !in_refused);

    a_local_closed_at_revival :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(dead_i) |-> open_q == '0);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
