// Injection point: path choice, gates, sequence numbers, header, CRC and the flit sender.
module tmw_ini_inject
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter tmw_cfg_t Cfg  = TmwCfgDefault,
  parameter tile_t    Tile = '0
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic [TickW-1:0]              tick_i,
  input  logic [TimeoutW-1:0]           timeout_i,
  input  logic [InstW-1:0]              instance_id_i,
  input  dr_set_t                       dr_i,
  input  logic                          local_dead_i,

  // Fresh read from the splitter
  input  logic                          rd_wants_i,     // a read piece or error burst is on offer
  input  logic                          rd_valid_i,
  input  piece_t                        rd_piece_i,
  input  logic [NumTiles-1:0]           rd_hit_i,       // one-hot destination, zero if unmapped
  input  logic                          rd_held_i,      // the piece comes from the AR register
  input  logic [NumTiles-1:0]           rd_hit_held_i,  // its two sources, for the gates
  input  logic [NumTiles-1:0]           rd_hit_port_i,
  input  logic [7:0]                    rd_len_last_i,
  input  logic [7:0]                    rd_len_more_i,
  input  logic                          rd_lock_last_i,
  input  logic                          rd_last_i,      // the read piece is its burst's last
  input  logic                          rd_pick_valid_i,
  input  logic [SlotW-1:0]              rd_pick_i,
  output logic                          rd_take_o,      // piece consumed
  output logic                          rd_send_o,      // sent on a new slot
  output logic                          rd_fail_o,      // no route, ends at once with SLVERR
  output send_event_t                   rd_send_event_o,  // the send of the read, from its own fields

  // Held write and re-send from the slot table
  input  logic                          wr_cand_valid_i,
  // A held write carries no sequence number or re-send kind yet
  /* verilator lint_off UNUSEDSIGNAL */
  input  send_cand_t                    wr_cand_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          wr_take_o,
  input  logic                          rs_cand_valid_i,
  input  logic                          rs_cand_held_i,  // the candidate register is loaded, valid or not
  input  send_cand_t                    rs_cand_i,
  output logic                          rs_take_o,

  // Destination bookkeeping
  input  logic [NumTiles-1:0][SeqW-1:0] next_seq_i,
  input  logic [NumTiles-1:0][SeqW-1:0] oldest_open_i,
  input  logic [NumTiles-1:0]           span_ok_i,
  input  logic [NumTiles-1:0]           cap_ok_i,
  output logic [NumTiles-1:0]           cap_want_o,     // a new piece to the destination waits at the cap

  // Sync of a destination at the cap
  input  logic                          sync_valid_i,
  input  tile_t                         sync_dst_i,
  input  logic [SeqW-1:0]               sync_seq_i,
  output logic                          sync_take_o,
  input  alg_e [NumTiles-1:0]           cur_alg_i,
  // Only the XY health bit steers the choice, YX is the fallback
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [NumTiles-1:0][1:0]      health_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [NumTiles-1:0][1:0]      out_any_i,
  input  logic [NumTiles-1:0][BaseW-1:0] fresh_base_i,

  // QoS gate for new pieces
  output logic                          qos_valid_o,
  output logic                          qos_write_o,
  output logic [2:0]                    qos_flits_o,
  input  logic                          qos_allow_i,
  input  logic                          qos_read_room_i,
  input  logic                          qos_write_room_i,
  input  logic                          qos_read_allow_i,
  output logic                          qos_inject_o,

  // Outcomes
  output logic                          send_valid_o,
  output send_event_t                   send_o,
  output logic                          fail_valid_o,
  output logic [SlotW-1:0]              fail_slot_o,
  output logic                          noroute_valid_o,
  output logic [SlotW-1:0]              noroute_slot_o,
  output logic [1:0]                    noroute_plan_o,
  output logic  [1:0]                   fresh_o,        // index 0 the read, 1 the write
  output logic  [1:0][NumTiles-1:0]     fresh_at_o,     // one-hot destination of each
  output logic  [1:0]                   switch_o,
  output logic  [NumTiles-1:0]          idle_switch_o,  // the destination's algorithm changes alone
  output alg_e  [1:0]                   switch_alg_o,
  output logic                          reopen_o,
  output tile_t                         reopen_dst_o,
  output logic [SeqW-1:0]               reopen_seq_o,
  output logic                          resend_event_o,
  output logic                          slverr_event_o,

  // Router local input
  output flit_bus_t                     inj_o,
  input  logic                          inj_ready_i,
  input  logic [1:0]                    inj_credit_i,

  // Retention RAM read port
  output logic                          ram_read_o,
  output logic [RamAddrW-1:0]           ram_addr_o,
  input  logic [RetainW-1:0]            ram_data_i,

  output logic                          sender_busy_o,
  output logic [SlotW-1:0]              sender_slot_o
);

  localparam int unsigned CreditCountW = $clog2(VcDepth + 1);

  typedef struct packed {
    logic            go;
    logic            hold;
    logic            fail;
    logic [1:0]      plan;   // index alg_e
    logic            switch_alg;
    alg_e            alg;
  } plan_t;

  typedef struct packed {
    port_e        port;
    route_state_t state;
    logic         unreachable;
  } route_t;

  function automatic logic [1:0] one_alg(alg_e alg);
    return (alg == AlgXy) ? 2'b01 : 2'b10;
  endfunction

  function automatic alg_e other(alg_e alg);
    return (alg == AlgXy) ? AlgYx : AlgXy;
  endfunction

  function automatic alg_e preferred_alg(logic [1:0] ok, logic xy_failed);
    if (!ok[AlgXy]) return AlgYx;
    if (!ok[AlgYx]) return AlgXy;
    return xy_failed ? AlgYx : AlgXy;
  endfunction

  // First send: critical pieces go on every open path, others on the
  // destination's algorithm, which changes only once nothing is out on it
  function automatic plan_t fresh_plan(logic critical, logic [1:0] ok, alg_e cur, logic xy_failed,
                                       logic [1:0] out_any);
    plan_t p = '0;
    alg_e  preferred;
    if (ok == 2'b00) begin
      p.fail = 1'b1;
    end else if (critical) begin
      p.go = 1'b1;
      p.plan = ok;
    end else begin
      preferred = preferred_alg(ok, xy_failed);
      if (preferred == cur) begin
        p.go = 1'b1;
        p.plan = one_alg(cur);
      end else if (!out_any[cur]) begin
        p.go = 1'b1;
        p.plan = one_alg(preferred);
        p.switch_alg = 1'b1;
        p.alg = preferred;
      end else begin
        p.hold = 1'b1;
      end
    end
    return p;
  endfunction

  // The plan needs the kind, the algorithm and the critical bit of the
  // candidate. A repeat or a non-critical early copy takes the preferred
  // algorithm, not the current one or its own, because a refusal on a path
  // known to be broken would count as a failure of its slot.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic plan_t resend_plan(send_cand_t c, logic [1:0] ok, logic xy_failed);
  /* verilator lint_on UNUSEDSIGNAL */
    plan_t p = '0;
    alg_e  first;
    first = c.kind.resend ? other(c.last_alg) : preferred_alg(ok, xy_failed);
    if (c.piece.critical) p.plan = (c.kind.resend || c.kind.repeat_rd) ? ok : c.kind.early & ok;
    else if (ok[first]) p.plan = one_alg(first);
    else p.plan = ok & one_alg(other(first));
    p.go = p.plan != 2'b00;
    p.fail = p.plan == 2'b00;
    return p;
  endfunction

  // ROUTES OUT OF THE SOURCE ROUTER
  // The source router's domain registers are taken one cycle late, and both
  // routes to every destination are worked out from them ahead of any
  // request. A new read then only selects its destination's routes and plan
  // after the address decode. A head sent in the cycle after a register fell
  // toward a port that has just died is drained by the router and recovered
  // by the timeout.
  typedef enum logic [1:0] {
    CandRead   = 2'd0,
    CandWrite  = 2'd1,
    CandResend = 2'd2,
    CandSync   = 2'd3
  } cand_e;

  dr_set_t                          dr_q;
  route_t [NumTiles-1:0][1:0]       route;
  logic   [NumTiles-1:0][1:0]       route_ok;
  plan_t  [NumTiles-1:0][1:0]       plan_pre;  // first-send plan, index critical

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < NumDirs; d++) dr_q[d] <= '0;
    end else begin
      dr_q <= dr_i;
    end
  end

  for (genvar d = 0; d < NumTiles; d++) begin : g_dst
    for (genvar a = 0; a < 2; a++) begin : g_alg
      tmw_route_unit #(
        .Cfg(Cfg)
      ) u_route (
        .router_i     (tile_coord(Tile)),
        .dr_i         (dr_q),
        .in_port_i    (PortL),
        .dst_i        (tile_coord(tile_t'(d))),
        .alg_i        (alg_e'(a)),
        .state_i      (RouteStateInit),
        .out_port_o   (route[d][a].port),
        .state_o      (route[d][a].state),
        .unreachable_o(route[d][a].unreachable)
      );
      assign route_ok[d][a] = !route[d][a].unreachable;
    end
    for (genvar c = 0; c < 2; c++) begin : g_plan
      assign plan_pre[d][c] = fresh_plan(1'(c), route_ok[d], cur_alg_i[d], health_i[d][AlgXy], out_any_i[d]);
    end

    // The algorithm also changes without a new piece once no copy holds the
    // old one in place, so later syncs take the new one. Re-sends never hold
    // it: resends take the other algorithm of their last send, and repeats
    // and non-critical early copies the preferred one.
    assign idle_switch_o[d] = route_ok[d] != 2'b00
        && preferred_alg(route_ok[d], health_i[d][AlgXy]) != cur_alg_i[d]
        && !out_any_i[d][cur_alg_i[d]];
  end

  // READ DESTINATION
  // Every per-destination value the read needs is selected by the one-hot
  // decode, an AND-OR of flops behind the address compare. The gates of each
  // destination are combined ahead of the decode for both critical values,
  // and they are selected apart for the arriving AR and the AR register, so
  // the port's decode drives only these few gates on its way to the decision.
  function automatic logic at_dst(logic held, logic [NumTiles-1:0] hit_held, logic [NumTiles-1:0] hit_port,
                                  logic [NumTiles-1:0] flags);
    return held ? |(hit_held & flags) : |(hit_port & flags);
  endfunction

  plan_t [1:0]      rd_plan_by;    // index critical
  logic  [1:0][NumTiles-1:0] dst_go;    // gates passed, index critical
  logic  [1:0][NumTiles-1:0] dst_fail;  // no route
  logic  [NumTiles-1:0]      dst_capped;
  logic  [1:0]      rd_dst_go;     // index critical
  logic  [1:0]      rd_dst_fail;
  logic             rd_dst_capped;
  route_t [1:0]     rd_route;
  logic [SeqW-1:0]  rd_seq;
  logic [BaseW-1:0] rd_base;
  logic [31:0]      rd_crc_late;
  logic [NumTiles-1:0][31:0] dst_share;

  always_comb begin
    for (int d = 0; d < NumTiles; d++) begin
      for (int c = 0; c < 2; c++) begin
        dst_go[c][d] = plan_pre[d][c].go && span_ok_i[d] && cap_ok_i[d];
        dst_fail[c][d] = plan_pre[d][c].fail;
      end
      dst_capped[d] = !cap_ok_i[d];
    end
    for (int c = 0; c < 2; c++) begin
      rd_dst_go[c] = at_dst(rd_held_i, rd_hit_held_i, rd_hit_port_i, dst_go[c]);
      rd_dst_fail[c] = at_dst(rd_held_i, rd_hit_held_i, rd_hit_port_i, dst_fail[c]);
    end
    rd_dst_capped = at_dst(rd_held_i, rd_hit_held_i, rd_hit_port_i, dst_capped);
  end

  always_comb begin
    rd_plan_by = '0;
    rd_route = '0;
    rd_seq = '0;
    rd_base = '0;
    rd_crc_late = '0;
    for (int d = 0; d < NumTiles; d++) begin
      if (rd_hit_i[d]) begin
        for (int c = 0; c < 2; c++) rd_plan_by[c] |= plan_pre[d][c];
        rd_route |= route[d];
        rd_seq |= next_seq_i[d];
        rd_base |= fresh_base_i[d];
        rd_crc_late |= dst_share[d];
      end
    end
  end

  // GATES
  plan_t rd_plan;
  plan_t wr_plan;
  plan_t rs_plan;
  logic  rd_ready;
  logic  wr_ready;
  logic  rs_ready;

  assign rd_plan = rd_plan_by[rd_piece_i.critical];
  assign wr_plan = plan_pre[wr_cand_i.piece.dst][wr_cand_i.piece.critical];
  assign rs_plan = resend_plan(rs_cand_i, route_ok[rs_cand_i.piece.dst], health_i[rs_cand_i.piece.dst][AlgXy]);

  // A destination's gates pass only for a mapped address, so the read is
  // valid when they pass and the local router is alive
  assign rd_ready = rd_wants_i && !local_dead_i && rd_pick_valid_i && rd_dst_go[rd_piece_i.critical];
  // A re-send candidate takes the queued packet path, so the write waits for it
  assign wr_ready = wr_cand_valid_i && !rs_cand_held_i && wr_plan.go && span_ok_i[wr_cand_i.piece.dst]
      && cap_ok_i[wr_cand_i.piece.dst];
  assign rs_ready = rs_cand_valid_i && rs_plan.go;

  // CONFIRMATION CAP
  // A new piece held by the cap asks for a sync of its destination. One held
  // for longer than two timeouts ends with SLVERR without a sequence number,
  // through the same path as a piece without a route.
  logic                 rd_capped;
  logic                 wr_capped;
  logic                 rd_cap_timing_q;
  logic                 wr_cap_timing_q;
  logic [TickW-1:0]     rd_cap_since_q;
  logic [TickW-1:0]     wr_cap_since_q;
  logic [TickW-1:0]     rd_cap_age;
  logic [TickW-1:0]     wr_cap_age;
  logic [TimeoutW:0]    give_up_age;
  logic                 rd_overdue_q;   // held past two timeouts in the cycle before
  logic                 wr_overdue_q;
  logic                 rd_give_up;
  logic                 wr_give_up;

  assign rd_capped = rd_wants_i && !local_dead_i && rd_dst_capped;
  assign wr_capped = wr_cand_valid_i && !cap_ok_i[wr_cand_i.piece.dst];
  assign rd_cap_age = tick_i - rd_cap_since_q;
  assign wr_cap_age = tick_i - wr_cap_since_q;
  assign give_up_age = {timeout_i, 1'b0};
  // The age is compared a cycle ahead, so a piece gives up a cycle later and
  // the subtraction does not time into the decision
  assign rd_give_up = rd_capped && rd_cap_timing_q && rd_overdue_q && rd_pick_valid_i && !local_dead_i;
  assign wr_give_up = wr_capped && wr_cap_timing_q && wr_overdue_q && !local_dead_i;

  always_comb begin
    cap_want_o = '0;
    if (rd_capped) cap_want_o = rd_hit_i;
    if (wr_capped) cap_want_o[wr_cand_i.piece.dst] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cap_timing_q <= 1'b0;
      wr_cap_timing_q <= 1'b0;
      rd_cap_since_q <= '0;
      wr_cap_since_q <= '0;
      rd_overdue_q <= 1'b0;
      wr_overdue_q <= 1'b0;
    end else begin
      rd_overdue_q <= rd_cap_timing_q && rd_cap_age > TickW'(give_up_age);
      wr_overdue_q <= wr_cap_timing_q && wr_cap_age > TickW'(give_up_age);
      if (!rd_capped || rd_take_o) begin
        rd_cap_timing_q <= 1'b0;
      end else if (!rd_cap_timing_q) begin
        rd_cap_timing_q <= 1'b1;
        rd_cap_since_q <= tick_i;
      end
      if (!wr_capped || wr_take_o) begin
        wr_cap_timing_q <= 1'b0;
      end else if (!wr_cap_timing_q) begin
        wr_cap_timing_q <= 1'b1;
        wr_cap_since_q <= tick_i;
      end
    end
  end

  // A sync goes on the destination's algorithm, or on the other one when the
  // source's registers rule that out
  alg_e sync_alg;
  logic sync_ready;

  assign sync_alg = route_ok[sync_dst_i][cur_alg_i[sync_dst_i]] ? cur_alg_i[sync_dst_i]
      : other(cur_alg_i[sync_dst_i]);
  assign sync_ready = sync_valid_i && route_ok[sync_dst_i][sync_alg];

  // SENDER STATE
  flit_bus_t              out_q;
  logic                   out_valid_q;
  logic [CreditCountW-1:0] credit_q;
  flit_t                  head_q;         // head kept for the second copy
  logic                   go_q;           // out_q holds a head loaded in the cycle before
  ctrl_t [1:0]            copy_ctrl_q;    // head control of each copy
  logic                   second_q;       // the YX copy follows the XY one
  alg_e                   copy_alg_q;     // copy being sent
  logic [SlotW-1:0]       slot_q;
  logic                   write_q;
  logic [RowW-1:0]        first_row_q;
  logic [RowCountW-1:0]   rows_q;
  logic [RowW-1:0]        row_mask_q;   // rows a WRAP write cycles through
  logic [RowCountW-1:0]   data_left_q;    // data flits of the current copy still to load
  logic [RowW-1:0]        read_row_q;     // next row to read from the retention RAM
  logic                   ram_valid_q;    // RAM output holds the next data flit
  logic                   out_free;
  logic                   credit_ok;
  logic                   debt_q;         // a place given up with no credit left, paid by the next credit
  logic                   credit_in;      // a returned credit that is not a payment
  logic                   in_packet_q;    // the router's VC holds our packet open
  logic                   load;
  logic                   start_ok;
  logic                   start_free;     // start_ok without the dead router, which holds the sender anyway
  logic                   continuing;

  assign out_free = !out_valid_q || inj_ready_i;
  assign credit_ok = credit_q != '0;
  assign credit_in = inj_credit_i[0] && !debt_q;
  assign continuing = data_left_q != '0 || second_q;
  assign start_free = out_free && credit_ok && !continuing;
  assign start_ok = start_free && !local_dead_i;

  // DECISION
  // The fresh candidate offered to the QoS gate is chosen from what is
  // waiting, not from whether the read passes its gates, so the gate works
  // while the read's destination is still being decoded. The queued packet's
  // decision thus never waits for the read's, and only the read's own send
  // depends on the decode. A kind at its outstanding limit is passed over,
  // or a read held there would keep the writes back until it completes.
  logic   fresh_pref_write_q;
  cand_e  fresh_sel;
  logic   qd_go;
  logic   rd_go;
  logic   go;
  cand_e  sel;

  logic   sy_go;
  logic   fresh_blocked;
  logic   other_go;     // a winner other than the read
  logic   other_wins;   // the same while the sender could start
  logic   qd_wins;
  logic   sy_wins;
  cand_e  other_sel;

  // A sync goes ahead of new pieces, a re-send ahead of both
  assign fresh_blocked = rs_ready || sync_ready;
  // A read burst that ends in an error counts as waiting here, which costs a
  // write at most the cycle in which the burst ends, and keeps the decode of
  // the arriving AR out of the write's decision
  assign fresh_sel = (wr_ready && qos_write_room_i && (fresh_pref_write_q || !rd_wants_i || !qos_read_room_i))
      ? CandWrite : CandRead;
  assign qos_valid_o = !fresh_blocked && ((fresh_sel == CandWrite) ? wr_cand_valid_i : rd_wants_i);
  assign qos_write_o = fresh_sel == CandWrite;
  assign qos_flits_o = (fresh_sel == CandWrite) ? 3'd1 + 3'(wr_cand_i.piece.rows) : 3'd1;

  assign sy_wins = !rs_ready && sync_ready;
  assign qd_wins = rs_ready || (!sync_ready && fresh_sel == CandWrite && wr_ready && qos_allow_i);
  assign sy_go = start_ok && sy_wins;
  assign qd_go = start_ok && qd_wins;
  // The read's own send is the same condition written so that only its
  // gates follow the decode: with the read ready, the pick and the QoS gate
  // reduce to terms from flops
  assign rd_go = start_ok && !fresh_blocked && rd_ready && qos_read_allow_i
      && !(wr_ready && qos_write_room_i && fresh_pref_write_q);
  assign go = qd_go || rd_go || sy_go;
  assign other_go = qd_go || sy_go;
  assign other_wins = qd_wins || sy_wins;
  assign other_sel = rs_ready ? CandResend : sy_wins ? CandSync : CandWrite;
  assign sel = rd_go ? CandRead : other_sel;

  // PACKET OF THE WINNER
  // The fresh read and the queued candidate (a re-send, or else the held
  // write) get their own header and CRC, and the winner is picked last. The
  // read's header leaves the address decode through few gates, the queued
  // one starts from flops and may carry its CRC past the data.
  // The data layout of a piece is not part of its header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic head_t build_head(piece_t piece, logic [SlotW-1:0] slot, logic [SeqW-1:0] seq,
                                       logic [BaseW-1:0] base, logic attempt, logic [TickW-1:0] tick,
                                       logic [InstW-1:0] instance_id);
  /* verilator lint_on UNUSEDSIGNAL */
    head_t h = '0;
    h.dst = piece.dst;
    h.src = Tile;
    h.instance_id = instance_id;
    h.opcode = piece.write ? OpWrite : OpRead;
    h.qos = piece.qos;
    h.tag = slot;
    h.seq = seq;
    h.base_offset = base;
    h.attempt = attempt;
    h.critical = piece.critical;
    h.send_tick = tick;
    h.axi_id = piece.axi_id;
    h.addr = piece.addr;
    h.len = piece.len;
    h.size = piece.size;
    h.burst = piece.burst;
    h.lock = piece.lock;
    h.cache = piece.cache;
    h.prot = piece.prot;
    return h;
  endfunction

  // Fresh read
  head_t            rd_head;
  head_t            rd_head_early;
  logic             rd_last;
  head_t            rd_head_last;
  head_t            rd_head_more;
  logic [31:0]      rd_crc_early;
  logic [31:0]      rd_crc_last;
  logic [31:0]      rd_crc_more;
  logic [31:0]      rd_crc;

  assign rd_last = rd_last_i;
  assign rd_head = build_head(rd_piece_i, rd_pick_i, rd_seq, rd_base, 1'b0, tick_i, instance_id_i);

  // Three shares of its CRC, so that each field passes through a small tree:
  // the fields known early, the length and lock out of the burst split, and
  // dst, seq and base, which follow the address decode. The length share is
  // worked out for both outcomes of the split and picked last.
  always_comb begin
    rd_head_early = rd_head;
    rd_head_early.dst = '0;
    rd_head_early.seq = '0;
    rd_head_early.base_offset = '0;
    rd_head_early.len = '0;
    rd_head_early.lock = 1'b0;
    rd_head_last = '0;
    rd_head_last.len = rd_len_last_i;
    rd_head_last.lock = rd_lock_last_i;
    rd_head_more = '0;
    rd_head_more.len = rd_len_more_i;
  end

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_rd_crc_early (
    .crc_i (32'hFFFF_FFFF),
    .data_i(rd_head_early),
    .crc_o (rd_crc_early)
  );

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_rd_crc_last (
    .crc_i (32'h0),
    .data_i(rd_head_last),
    .crc_o (rd_crc_last)
  );

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_rd_crc_more (
    .crc_i (32'h0),
    .data_i(rd_head_more),
    .crc_o (rd_crc_more)
  );

  // The share of dst, seq and base is worked out for every destination from
  // flops, so only a select follows the decode

  for (genvar d = 0; d < NumTiles; d++) begin : g_share
    head_t part;
    always_comb begin
      part = '0;
      part.dst = tile_t'(d);
      part.seq = next_seq_i[d];
      part.base_offset = fresh_base_i[d];
    end
    tmw_crc32 #(
      .Bytes(PayloadW / 8)
    ) u_share (
      .crc_i (32'h0),
      .data_i(part),
      .crc_o (dst_share[d])
    );
  end

  assign rd_crc = ~(rd_crc_early ^ (rd_last ? rd_crc_last : rd_crc_more) ^ rd_crc_late);

  // Queued candidate
  logic             qd_resend;
  logic [SlotW-1:0] qd_slot;
  piece_t           qd_piece;
  logic [31:0]      qd_data_crc;
  logic [SeqW-1:0]  qd_seq;
  logic             qd_attempt;
  logic [SeqW-1:0]  qd_base_diff;
  logic [BaseW-1:0] qd_base;
  head_t            qd_head;
  logic [31:0]      qd_crc_head;
  logic [MaxDataFlits:0][31:0] qd_crc_carried;
  logic [31:0]      qd_crc;

  // The header follows the loaded re-send candidate before its check against
  // the table, so the check does not time into the CRC. A candidate that
  // fails the check holds the write back for the cycle it takes to clear.
  assign qd_resend = rs_cand_held_i;
  assign qd_slot = qd_resend ? rs_cand_i.slot : wr_cand_i.slot;
  assign qd_piece = qd_resend ? rs_cand_i.piece : wr_cand_i.piece;
  assign qd_data_crc = qd_resend ? rs_cand_i.data_crc : wr_cand_i.data_crc;
  assign qd_seq = qd_resend ? rs_cand_i.seq : next_seq_i[wr_cand_i.piece.dst];
  assign qd_attempt = qd_resend && (rs_cand_i.kind.resend || rs_cand_i.kind.repeat_rd || rs_cand_i.attempt);

  // A repeat may sit below the open pointer until the pointer moves back to it
  assign qd_base_diff = qd_seq - oldest_open_i[qd_piece.dst];
  assign qd_base = !qd_resend ? fresh_base_i[qd_piece.dst] : qd_base_diff[SeqW-1] ? '0 : qd_base_diff[BaseW-1:0];
  assign qd_head = build_head(qd_piece, qd_slot, qd_seq, qd_base, qd_attempt, tick_i, instance_id_i);

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_qd_crc_head (
    .crc_i (32'hFFFF_FFFF),
    .data_i(qd_head),
    .crc_o (qd_crc_head)
  );

  // The data CRC was run from a zero register while the data arrived. The
  // header's register is carried past the data bytes and the two are added.
  assign qd_crc_carried[0] = qd_crc_head;
  for (genvar n = 1; n <= MaxDataFlits; n++) begin : g_carry
    tmw_crc32 #(
      .Bytes(n * RetainW / 8)
    ) u_carry (
      .crc_i (qd_crc_head),
      .data_i('0),
      .crc_o (qd_crc_carried[n])
    );
  end

  always_comb begin
    qd_crc = ~qd_crc_head;
    for (int n = 1; n <= MaxDataFlits; n++) begin
      if (qd_piece.write && qd_piece.rows == RowCountW'(n)) qd_crc = ~(qd_crc_carried[n] ^ qd_data_crc);
    end
  end

  // Sync: a head alone, without a slot
  head_t            sy_head;
  piece_t           sy_piece;
  logic [31:0]      sy_crc_reg;

  always_comb begin
    sy_head = '0;
    sy_head.dst = sync_dst_i;
    sy_head.src = Tile;
    sy_head.instance_id = instance_id_i;
    sy_head.opcode = OpSync;
    sy_head.seq = sync_seq_i;
    sy_head.send_tick = tick_i;
    sy_piece = '0;
    sy_piece.dst = sync_dst_i;
  end

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_sy_crc (
    .crc_i (32'hFFFF_FFFF),
    .data_i(sy_head),
    .crc_o (sy_crc_reg)
  );

  // Winner
  // The queued packet and the sync are picked first, and the read's decision
  // selects over them last, because it settles last
  logic [SlotW-1:0] other_slot;
  piece_t           other_piece;
  plan_t            other_plan;
  logic             other_fresh;
  head_t            other_head;
  logic [31:0]      other_crc;
  logic [SlotW-1:0] pkt_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  piece_t           pkt_piece;  // the header was built per candidate
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t            pkt_plan;  // its verdict bits are used per candidate
  /* verilator lint_on UNUSEDSIGNAL */
  logic             pkt_fresh;

  always_comb begin
    unique case (other_sel)
      CandWrite: begin
        other_slot = qd_slot;
        other_piece = qd_piece;
        other_plan = wr_plan;
        other_fresh = 1'b1;
        other_head = qd_head;
        other_crc = qd_crc;
      end
      CandSync: begin
        other_slot = '0;
        other_piece = sy_piece;
        other_plan = '0;
        other_plan.go = 1'b1;
        other_plan.plan = one_alg(sync_alg);
        other_fresh = 1'b0;
        other_head = sy_head;
        other_crc = ~sy_crc_reg;
      end
      default: begin
        other_slot = qd_slot;
        other_piece = qd_piece;
        other_plan = rs_plan;
        other_fresh = 1'b0;
        other_head = qd_head;
        other_crc = qd_crc;
      end
    endcase
  end

  assign pkt_slot = rd_go ? rd_pick_i : other_slot;
  assign pkt_piece = rd_go ? rd_piece_i : other_piece;
  assign pkt_plan = rd_go ? rd_plan : other_plan;
  assign pkt_fresh = rd_go || other_fresh;

  // OUTCOMES
  logic   wr_go;
  logic   rs_go;
  logic   rd_no_route;
  logic   wr_no_route;
  logic   rs_no_route;

  assign wr_go = qd_go && !rs_ready;
  assign rs_go = qd_go && rs_ready;
  assign rd_no_route = rd_wants_i && rd_pick_valid_i && rd_dst_fail[rd_piece_i.critical] && !local_dead_i;
  assign wr_no_route = wr_cand_valid_i && wr_plan.fail && !local_dead_i;
  assign rs_no_route = rs_cand_valid_i && rs_plan.fail && !local_dead_i;

  assign rd_take_o = rd_go || rd_no_route || rd_give_up;
  assign rd_send_o = rd_go;
  assign rd_fail_o = rd_no_route || rd_give_up;
  assign wr_take_o = wr_go || wr_no_route || wr_give_up;
  assign rs_take_o = rs_go || rs_no_route;

  always_comb begin
    rd_send_event_o.slot = rd_pick_i;
    rd_send_event_o.fresh = 1'b1;
    rd_send_event_o.early = 1'b0;
    rd_send_event_o.plan = rd_plan.plan;
    rd_send_event_o.attempt = 1'b0;
    rd_send_event_o.floor = 1'b0;
    rd_send_event_o.tick = tick_i;
    rd_send_event_o.seq = rd_seq;
  end

  // Sends of the queued packet; the fresh read has its own event above
  assign send_valid_o = qd_go;
  assign send_o.slot = qd_slot;
  assign send_o.fresh = !rs_ready;
  assign send_o.early = rs_ready && !rs_cand_i.kind.resend && !rs_cand_i.kind.repeat_rd;
  assign send_o.plan = rs_ready ? rs_plan.plan : wr_plan.plan;
  assign send_o.attempt = rs_ready && qd_attempt;
  assign send_o.floor = rs_ready && rs_cand_i.kind.repeat_rd;
  assign send_o.tick = tick_i;
  assign send_o.seq = qd_seq;

  assign fail_valid_o = wr_no_route || wr_give_up;
  assign fail_slot_o = wr_cand_i.slot;
  assign noroute_valid_o = rs_no_route;
  assign noroute_slot_o = rs_cand_i.slot;
  assign noroute_plan_o = rs_cand_i.kind.early;

  assign fresh_o = {wr_go, rd_go};
  assign fresh_at_o = {NumTiles'(1) << wr_cand_i.piece.dst, rd_hit_i};
  assign switch_o = {wr_plan.switch_alg, rd_plan.switch_alg};
  assign switch_alg_o = {wr_plan.alg, rd_plan.alg};
  assign reopen_o = rs_go && rs_cand_i.kind.repeat_rd;
  assign reopen_dst_o = rs_cand_i.piece.dst;
  assign reopen_seq_o = rs_cand_i.seq;
  assign resend_event_o = rs_go && rs_cand_i.kind.resend;
  assign slverr_event_o = rd_no_route || rd_give_up;
  assign sync_take_o = sy_go;

  assign qos_inject_o = rd_go || wr_go;

  // HEAD CONTROL
  // Every candidate's head control words are worked out before the pick, so
  // the pick selects finished words
  // A route that was taken is never unreachable
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctrl_t head_ctrl(alg_e alg, route_t r, logic single);
  /* verilator lint_on UNUSEDSIGNAL */
    ctrl_t c = '0;
    c.valid = 1'b1;
    c.vc = VcReq0;
    c.ftype = single ? FlitHeadTail : FlitHead;
    c.alg = alg;
    c.out_port = r.port;
    c.route_state = r.state;
    return c;
  endfunction

  typedef struct packed {
    ctrl_t [1:0] copy;   // index alg_e
    alg_e        first;  // algorithm of the copy that leaves first
  } head_ctrl_t;

  function automatic head_ctrl_t head_ctrls(route_t [1:0] r, logic xy_first, logic single);
    head_ctrl_t h;
    h.copy[AlgXy] = head_ctrl(AlgXy, r[AlgXy], single);
    h.copy[AlgYx] = head_ctrl(AlgYx, r[AlgYx], single);
    h.first = xy_first ? AlgXy : AlgYx;
    return h;
  endfunction

  head_ctrl_t rd_ctrl;
  head_ctrl_t qd_ctrl;
  head_ctrl_t sy_ctrl;
  head_ctrl_t other_ctrl;
  ctrl_t [NumTiles-1:0][1:0] rd_first_pre;  // index critical
  ctrl_t [1:0] rd_first_by;
  ctrl_t      rd_first_ctrl;
  ctrl_t      other_first_ctrl;

  assign rd_ctrl = head_ctrls(rd_route, rd_plan.plan[AlgXy], 1'b1);
  assign qd_ctrl = head_ctrls(route[qd_piece.dst], rs_ready ? rs_plan.plan[AlgXy] : wr_plan.plan[AlgXy],
                              !qd_piece.write);
  assign sy_ctrl = head_ctrls(route[sync_dst_i], sync_alg == AlgXy, 1'b1);

  // The control word of a read's first copy is finished for every destination
  // and critical value, so the decode only selects it
  always_comb begin
    rd_first_by = '0;
    for (int d = 0; d < NumTiles; d++) begin
      for (int c = 0; c < 2; c++) begin
        alg_e first;
        first = plan_pre[d][c].plan[AlgXy] ? AlgXy : AlgYx;
        rd_first_pre[d][c] = head_ctrl(first, route[d][first], 1'b1);
        if (rd_hit_i[d]) rd_first_by[c] |= rd_first_pre[d][c];
      end
    end
  end

  always_comb begin
    other_ctrl = (other_sel == CandSync) ? sy_ctrl : qd_ctrl;
    rd_first_ctrl = rd_first_by[rd_piece_i.critical];
    other_first_ctrl = other_ctrl.copy[other_ctrl.first];
  end

  // SENDER

  logic                 data_load;
  logic                 second_load;
  logic [RowCountW-1:0] pkt_rows;
  ctrl_t                data_ctrl;
  flit_bus_t            out_next;
  head_ctrl_t           start_ctrl;
  logic [SlotW-1:0]     start_slot;
  logic                 start_write;
  logic [RowCountW-1:0] start_rows;
  logic [RowW-1:0]      start_first_row;

  assign pkt_rows = pkt_piece.write ? pkt_piece.rows : '0;
  assign data_load = data_left_q != '0 && ram_valid_q && out_free && credit_ok;
  assign second_load = data_left_q == '0 && second_q && out_free && credit_ok;
  assign load = go || data_load || second_load;

  always_comb begin
    data_ctrl = copy_ctrl_q[copy_alg_q];
    data_ctrl.ftype = (data_left_q == RowCountW'(1)) ? FlitTail : FlitBody;
  end

  // Output register
  // Whenever the sender could start a packet, the output register and the
  // packet's sender fields take the winner, or the read when nothing else
  // wins, whether the read goes or not. The read's late decision then only
  // reaches the valid bit, the credit count and the state that follows the
  // head (second copy, data flits), and a head loaded without it is never
  // valid. The other loads happen only while a packet continues, so they
  // exclude a start.
  assign start_ctrl = other_wins ? other_ctrl : rd_ctrl;
  assign start_slot = other_wins ? other_slot : rd_pick_i;
  assign start_write = other_wins && other_piece.write;
  assign start_rows = start_write ? other_piece.rows : '0;
  assign start_first_row = other_wins ? other_piece.first_row : rd_piece_i.first_row;

  always_comb begin
    out_next = out_q;
    if (start_free) begin
      if (other_wins) begin
        out_next.ctrl = other_first_ctrl;
        out_next.flit = '{check: other_crc, payload: other_head};
      end else begin
        out_next.ctrl = rd_first_ctrl;
        out_next.flit = '{check: rd_crc, payload: rd_head};
      end
    end else if (second_load) begin
      out_next.ctrl = copy_ctrl_q[AlgYx];
      if (!go_q) out_next.flit = head_q;
    end else if (data_load) begin
      out_next.ctrl = data_ctrl;
      out_next.flit.payload = ram_data_i[PayloadW-1:0];
      out_next.flit.check = CheckW'(ram_data_i[RetainW-1:PayloadW]);
    end
  end

  // Retention RAM reads run one cycle ahead of the flit they feed. The first
  // row of a queued write is read whenever the sender could start it, win or
  // not, so the read does not wait for the decision.
  always_comb begin
    ram_read_o = 1'b0;
    ram_addr_o = ram_row(slot_q, (first_row_q & ~row_mask_q) | (read_row_q & row_mask_q));
    if (!continuing && (rs_cand_valid_i || wr_cand_valid_i) && qd_piece.write) begin
      ram_read_o = 1'b1;
      ram_addr_o = ram_row(qd_slot, qd_piece.first_row);
    end else if (second_load && write_q) begin
      ram_read_o = 1'b1;
      ram_addr_o = ram_row(slot_q, first_row_q);
    end else if (data_load && data_left_q > RowCountW'(1)) begin
      ram_read_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_valid_q <= 1'b0;
      credit_q <= CreditCountW'(VcDepth);
      debt_q <= 1'b0;
      head_q <= '0;
      go_q <= 1'b0;
      copy_ctrl_q <= '0;
      second_q <= 1'b0;
      copy_alg_q <= AlgXy;
      slot_q <= '0;
      write_q <= 1'b0;
      first_row_q <= '0;
      rows_q <= '0;
      row_mask_q <= '0;
      data_left_q <= '0;
      read_row_q <= '0;
      ram_valid_q <= 1'b0;
      fresh_pref_write_q <= 1'b0;
    end else if (local_dead_i) begin
      // A dead router takes nothing, so the flit on offer gets its credit
      // back. It closes our open packet with a tail of its own, whose place
      // is given up here, and it returns a credit for every flit, that tail
      // included. A place given up without a credit left is owed.
      out_valid_q <= 1'b0;
      if (in_packet_q && credit_q == '0 && !out_valid_q && !credit_in) begin
        debt_q <= 1'b1;
      end else begin
        debt_q <= debt_q && !inj_credit_i[0];
        credit_q <= credit_q + CreditCountW'(out_valid_q) + CreditCountW'(credit_in)
            - CreditCountW'(in_packet_q);
      end
      go_q <= 1'b0;
      second_q <= 1'b0;
      data_left_q <= '0;
      ram_valid_q <= 1'b0;
    end else begin
      // The head is copied out of the output register a cycle after the
      // decision, so the decision does not load both
      go_q <= go;
      if (go_q) head_q <= out_q.flit;

      credit_q <= credit_q - CreditCountW'(load) + CreditCountW'(credit_in);
      debt_q <= debt_q && !inj_credit_i[0];
      if (load) out_valid_q <= 1'b1;
      else if (inj_ready_i) out_valid_q <= 1'b0;
      ram_valid_q <= ram_read_o || (ram_valid_q && !data_load);
      out_q <= out_next;

      if (go) begin
        second_q <= pkt_plan.plan == 2'b11;
        data_left_q <= pkt_rows;
        if (pkt_fresh) fresh_pref_write_q <= sel == CandRead;
      end else if (second_load) begin
        second_q <= 1'b0;
        data_left_q <= rows_q;
      end else if (data_load) begin
        data_left_q <= data_left_q - 1'b1;
      end

      if (start_free) begin
        copy_ctrl_q <= start_ctrl.copy;
        copy_alg_q <= start_ctrl.first;
        slot_q <= start_slot;
        write_q <= start_write;
        first_row_q <= start_first_row;
        rows_q <= start_rows;
        row_mask_q <= row_mask(other_piece.len, other_piece.size, other_piece.burst);
        read_row_q <= start_first_row + 1'b1;
      end else if (second_load) begin
        copy_alg_q <= AlgYx;
        read_row_q <= first_row_q + 1'b1;
      end else if (data_load) begin
        read_row_q <= read_row_q + 1'b1;
      end
    end
  end

  // The output register loads whenever the sender could start, also from an
  // idle AR whose fields may be unknown, so the control word is cleared
  // while valid is low
  always_comb begin
    inj_o = out_q;
    if (!out_valid_q) inj_o.ctrl = '0;
    inj_o.ctrl.valid = out_valid_q;
  end

  assign sender_busy_o = out_valid_q || continuing;
  assign sender_slot_o = slot_q;

  // A flit on offer in a live cycle is taken by the router
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (local_dead_i) begin
      in_packet_q <= 1'b0;
    end else if (inj_o.ctrl.valid && inj_ready_i) begin
      in_packet_q <= !is_tail(inj_o.ctrl.ftype);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t pkt_first_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  assign pkt_first_ctrl = rd_go ? rd_first_ctrl : other_first_ctrl;

  logic [31:0] crc_read_full;
  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_check_crc (
    .crc_i (32'hFFFF_FFFF),
    .data_i(rd_head),
    .crc_o (crc_read_full)
  );

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(inj_o.ctrl.valid));
  a_flit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_o.ctrl.valid |-> !$isunknown(inj_o));
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditCountW'(VcDepth));
  a_credit_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> credit_q != '0);
  a_no_credit_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inj_credit_i[0] |-> int'(credit_q) + int'(out_valid_q) < VcDepth);
  a_debt_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) debt_q |-> credit_q == '0 && !out_valid_q);
  a_request_vc_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inj_credit_i[1]);
  a_hold_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || local_dead_i)
    out_valid_q && !inj_ready_i |=> out_valid_q && $stable(out_q));
  a_never_unreachable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go |-> pkt_plan.plan != 2'b00 && (pkt_plan.plan & {!route[pkt_piece.dst][AlgYx].unreachable,
                                                         !route[pkt_piece.dst][AlgXy].unreachable}) == pkt_plan.plan);
  a_head_ctrl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go |-> pkt_first_ctrl.alg == (pkt_plan.plan[AlgXy] ? AlgXy : AlgYx)
        && pkt_first_ctrl.out_port == route[pkt_piece.dst][pkt_first_ctrl.alg].port
        && is_tail(pkt_first_ctrl.ftype) == (pkt_rows == '0));
  a_base_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && sel != CandRead && qd_resend |-> qd_base_diff[SeqW-1] || qd_base_diff < SeqW'(WindowDepth));
  a_read_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> rd_piece_i.len == (rd_last ? rd_len_last_i : rd_len_more_i)
        && rd_piece_i.lock == (rd_last && rd_lock_last_i));
  a_read_crc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go && sel == CandRead |-> rd_crc == ~crc_read_full);
  a_read_go_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_go |-> fresh_sel == CandRead && qos_allow_i);
  a_fresh_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go && pkt_fresh |-> span_ok_i[pkt_piece.dst]);
  a_write_row_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && pkt_piece.write |-> ram_read_o && ram_addr_o == ram_row(pkt_slot, pkt_piece.first_row));
  // A packet leaves whole: a head only outside a packet, a body or tail only
  // inside one, on the request VC
  a_packet_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || local_dead_i)
    inj_o.ctrl.valid |-> inj_o.ctrl.vc == VcReq0 && is_head(inj_o.ctrl.ftype) == !in_packet_q);
  a_one_winner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_go && other_go) && !(go && (second_load || data_load)));
  a_read_gates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_ready == (rd_valid_i && rd_pick_valid_i && rd_plan.go && span_ok_i[rd_piece_i.dst] && cap_ok_i[rd_piece_i.dst])
    && rd_no_route == (rd_valid_i && rd_pick_valid_i && rd_plan.fail && !local_dead_i)
    && rd_capped == (rd_valid_i && !cap_ok_i[rd_piece_i.dst]));
  a_read_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_wants_i |-> rd_hit_i == (rd_held_i ? rd_hit_held_i : rd_hit_port_i)
                   && (!rd_valid_i || rd_hit_i == NumTiles'(1) << rd_piece_i.dst));
  a_read_first_ctrl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> rd_first_ctrl == rd_ctrl.copy[rd_ctrl.first]);
  // A non-critical repeat or early copy never leaves on an algorithm whose
  // health bit is set while the other one is allowed and its health bit is
  // clear
  a_repeat_healthy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rs_go && !rs_cand_i.kind.resend && !rs_cand_i.piece.critical
    |-> !(rs_plan.plan == 2'b01 && health_i[rs_cand_i.piece.dst][AlgXy]
          && route_ok[rs_cand_i.piece.dst][AlgYx] && !health_i[rs_cand_i.piece.dst][AlgYx])
        && !(rs_plan.plan == 2'b10 && health_i[rs_cand_i.piece.dst][AlgYx]
             && route_ok[rs_cand_i.piece.dst][AlgXy] && !health_i[rs_cand_i.piece.dst][AlgXy]));
  a_write_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && pkt_piece.write |-> pkt_piece.rows != '0 && pkt_piece.rows <= RowCountW'(MaxDataFlits));
`endif

endmodule
