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
  input  logic [InstW-1:0]              instance_id_i,
  input  dr_set_t                       dr_i,
  input  logic                          local_dead_i,

  // Fresh read from the splitter
  input  logic                          rd_valid_i,
  input  piece_t                        rd_piece_i,
  input  logic                          rd_pick_valid_i,
  input  logic [SlotW-1:0]              rd_pick_i,
  output logic                          rd_take_o,      // piece consumed
  output logic                          rd_send_o,      // sent on a new slot
  output logic                          rd_fail_o,      // no route, ends at once with SLVERR

  // Held write and re-send from the slot table
  input  logic                          wr_cand_valid_i,
  // A held write carries no sequence number or re-send kind yet
  /* verilator lint_off UNUSEDSIGNAL */
  input  send_cand_t                    wr_cand_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          wr_take_o,
  input  logic                          rs_cand_valid_i,
  input  send_cand_t                    rs_cand_i,
  output logic                          rs_take_o,

  // Destination bookkeeping
  input  logic [NumTiles-1:0][SeqW-1:0] next_seq_i,
  input  logic [NumTiles-1:0][SeqW-1:0] oldest_open_i,
  input  logic [NumTiles-1:0]           span_ok_i,
  input  alg_e [NumTiles-1:0]           cur_alg_i,
  // Only the XY health bit steers the choice, YX is the fallback
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [NumTiles-1:0][1:0]      health_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [NumTiles-1:0][1:0]      out_any_i,

  // QoS gate for new pieces
  output logic                          qos_valid_o,
  output logic                          qos_write_o,
  output logic [2:0]                    qos_flits_o,
  input  logic                          qos_allow_i,
  output logic                          qos_inject_o,

  // Outcomes
  output logic                          send_valid_o,
  output send_event_t                   send_o,
  output logic                          fail_valid_o,
  output logic [SlotW-1:0]              fail_slot_o,
  output logic                          noroute_valid_o,
  output logic [SlotW-1:0]              noroute_slot_o,
  output logic [1:0]                    noroute_plan_o,
  output logic                          fresh_o,
  output tile_t                         fresh_dst_o,
  output logic                          switch_o,
  output alg_e                          switch_alg_o,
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
      if (!ok[AlgXy]) preferred = AlgYx;
      else if (!ok[AlgYx]) preferred = AlgXy;
      else preferred = xy_failed ? AlgYx : AlgXy;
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

  // The plan needs the kind, the algorithm and the critical bit of the candidate
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic plan_t resend_plan(send_cand_t c, logic [1:0] ok, alg_e cur);
  /* verilator lint_on UNUSEDSIGNAL */
    plan_t p = '0;
    alg_e  first;
    if (c.kind.resend || c.kind.repeat_rd) begin
      first = c.kind.resend ? other(c.last_alg) : cur;
      if (c.piece.critical) p.plan = ok;
      else if (ok[first]) p.plan = one_alg(first);
      else p.plan = ok & one_alg(other(first));
    end else begin
      p.plan = c.kind.early & ok;
    end
    p.go = p.plan != 2'b00;
    p.fail = p.plan == 2'b00;
    return p;
  endfunction

  // ROUTES OUT OF THE SOURCE ROUTER
  typedef enum logic [1:0] {
    CandRead   = 2'd0,
    CandWrite  = 2'd1,
    CandResend = 2'd2
  } cand_e;

  tile_t  [2:0]      cand_dst;
  route_t [2:0][1:0] route;
  logic   [2:0][1:0] route_ok;
  route_t [1:0]      sel_route;

  assign cand_dst[CandRead] = rd_piece_i.dst;
  assign cand_dst[CandWrite] = wr_cand_i.piece.dst;
  assign cand_dst[CandResend] = rs_cand_i.piece.dst;

  for (genvar c = 0; c < 3; c++) begin : g_cand
    for (genvar a = 0; a < 2; a++) begin : g_alg
      tmw_route_unit #(
        .Cfg(Cfg)
      ) u_route (
        .router_i     (tile_coord(Tile)),
        .dr_i         (dr_i),
        .in_port_i    (PortL),
        .dst_i        (tile_coord(cand_dst[c])),
        .alg_i        (alg_e'(a)),
        .state_i      (RouteStateInit),
        .out_port_o   (route[c][a].port),
        .state_o      (route[c][a].state),
        .unreachable_o(route[c][a].unreachable)
      );
      assign route_ok[c][a] = !route[c][a].unreachable;
    end
  end

  // GATES
  plan_t rd_plan;
  plan_t wr_plan;
  plan_t rs_plan;
  logic  rd_ready;
  logic  wr_ready;
  logic  rs_ready;

  assign rd_plan = fresh_plan(rd_piece_i.critical, route_ok[CandRead], cur_alg_i[rd_piece_i.dst],
                              health_i[rd_piece_i.dst][AlgXy], out_any_i[rd_piece_i.dst]);
  assign wr_plan = fresh_plan(wr_cand_i.piece.critical, route_ok[CandWrite],
                              cur_alg_i[wr_cand_i.piece.dst], health_i[wr_cand_i.piece.dst][AlgXy],
                              out_any_i[wr_cand_i.piece.dst]);
  assign rs_plan = resend_plan(rs_cand_i, route_ok[CandResend], cur_alg_i[rs_cand_i.piece.dst]);

  assign rd_ready = rd_valid_i && rd_pick_valid_i && rd_plan.go && span_ok_i[rd_piece_i.dst];
  assign wr_ready = wr_cand_valid_i && wr_plan.go && span_ok_i[wr_cand_i.piece.dst];
  assign rs_ready = rs_cand_valid_i && rs_plan.go;

  // SENDER STATE
  flit_bus_t              out_q;
  logic                   out_valid_q;
  logic [CreditCountW-1:0] credit_q;
  flit_t                  head_q;
  ctrl_t [1:0]            copy_ctrl_q;    // head control of each copy
  logic                   second_q;       // the YX copy follows the XY one
  alg_e                   copy_alg_q;     // copy being sent
  logic [SlotW-1:0]       slot_q;
  logic                   write_q;
  logic [RowW-1:0]        first_row_q;
  logic [RowCountW-1:0]   rows_q;
  logic [RowCountW-1:0]   data_left_q;    // data flits of the current copy still to load
  logic [RowW-1:0]        read_row_q;     // next row to read from the retention RAM
  logic                   ram_valid_q;    // RAM output holds the next data flit
  logic                   out_free;
  logic                   credit_ok;
  logic                   load;
  logic                   start_ok;
  logic                   continuing;

  assign out_free = !out_valid_q || inj_ready_i;
  assign credit_ok = credit_q != '0;
  assign continuing = data_left_q != '0 || second_q;
  assign start_ok = out_free && credit_ok && !continuing && !local_dead_i;

  // DECISION
  logic   fresh_pref_write_q;
  logic   fresh_valid;
  cand_e  fresh_sel;
  logic   go;
  cand_e  sel;

  assign fresh_valid = rd_ready || wr_ready;
  assign fresh_sel = (wr_ready && (!rd_ready || fresh_pref_write_q)) ? CandWrite : CandRead;
  assign qos_valid_o = fresh_valid && !rs_ready;
  assign qos_write_o = fresh_sel == CandWrite;
  assign qos_flits_o = (fresh_sel == CandWrite) ? 3'd1 + 3'(wr_cand_i.piece.rows) : 3'd1;

  always_comb begin
    go = 1'b0;
    sel = CandResend;
    if (start_ok) begin
      if (rs_ready) begin
        go = 1'b1;
      end else if (fresh_valid && qos_allow_i) begin
        go = 1'b1;
        sel = fresh_sel;
      end
    end
  end

  // PACKET OF THE WINNER
  logic [SlotW-1:0] pkt_slot;
  piece_t           pkt_piece;
  logic [31:0]      pkt_data_crc;
  logic [SeqW-1:0]  pkt_seq;
  logic             pkt_attempt;
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t            pkt_plan;  // its verdict bits are used per candidate
  /* verilator lint_on UNUSEDSIGNAL */
  logic             pkt_fresh;
  logic [SeqW-1:0]  base_diff;
  head_t            head;

  always_comb begin
    unique case (sel)
      CandRead: begin
        pkt_slot = rd_pick_i;
        pkt_piece = rd_piece_i;
        pkt_data_crc = '0;
        pkt_seq = next_seq_i[rd_piece_i.dst];
        pkt_attempt = 1'b0;
        pkt_plan = rd_plan;
        pkt_fresh = 1'b1;
      end
      CandWrite: begin
        pkt_slot = wr_cand_i.slot;
        pkt_piece = wr_cand_i.piece;
        pkt_data_crc = wr_cand_i.data_crc;
        pkt_seq = next_seq_i[wr_cand_i.piece.dst];
        pkt_attempt = 1'b0;
        pkt_plan = wr_plan;
        pkt_fresh = 1'b1;
      end
      default: begin
        pkt_slot = rs_cand_i.slot;
        pkt_piece = rs_cand_i.piece;
        pkt_data_crc = rs_cand_i.data_crc;
        pkt_seq = rs_cand_i.seq;
        pkt_attempt = (rs_cand_i.kind.resend || rs_cand_i.kind.repeat_rd) ? 1'b1 : rs_cand_i.attempt;
        pkt_plan = rs_plan;
        pkt_fresh = 1'b0;
      end
    endcase
  end

  // A repeat may sit below the open pointer until the pointer moves back to it
  assign base_diff = pkt_seq - oldest_open_i[pkt_piece.dst];

  always_comb begin
    head = '0;
    head.dst = pkt_piece.dst;
    head.src = Tile;
    head.instance_id = instance_id_i;
    head.opcode = pkt_piece.write ? OpWrite : OpRead;
    head.status = '0;
    head.qos = pkt_piece.qos;
    head.tag = pkt_slot;
    head.seq = pkt_seq;
    head.base_offset = base_diff[SeqW-1] ? '0 : base_diff[BaseW-1:0];
    head.attempt = pkt_attempt;
    head.critical = pkt_piece.critical;
    head.send_tick = tick_i;
    head.axi_id = pkt_piece.axi_id;
    head.addr = pkt_piece.addr;
    head.len = pkt_piece.len;
    head.size = pkt_piece.size;
    head.burst = pkt_piece.burst;
    head.lock = pkt_piece.lock;
    head.cache = pkt_piece.cache;
    head.prot = pkt_piece.prot;
  end

  // CRC
  // The data CRC was run from a zero register while the data arrived. The
  // header's register is carried past the data bytes and the two are added.
  logic [31:0]                   crc_head;
  logic [MaxDataFlits:0][31:0]   crc_carried;
  logic [31:0]                   crc_packet;

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_crc_head (
    .crc_i (32'hFFFF_FFFF),
    .data_i(head),
    .crc_o (crc_head)
  );

  assign crc_carried[0] = crc_head;
  for (genvar n = 1; n <= MaxDataFlits; n++) begin : g_carry
    tmw_crc32 #(
      .Bytes(n * RetainW / 8)
    ) u_carry (
      .crc_i (crc_head),
      .data_i('0),
      .crc_o (crc_carried[n])
    );
  end

  always_comb begin
    crc_packet = ~crc_head;
    for (int n = 1; n <= MaxDataFlits; n++) begin
      if (pkt_piece.write && pkt_piece.rows == RowCountW'(n)) crc_packet = ~(crc_carried[n] ^ pkt_data_crc);
    end
  end

  // OUTCOMES
  logic   rd_go;
  logic   wr_go;
  logic   rs_go;
  logic   rd_no_route;
  logic   wr_no_route;
  logic   rs_no_route;
  route_t first_route;
  alg_e   first_alg;

  assign rd_go = go && sel == CandRead;
  assign wr_go = go && sel == CandWrite;
  assign rs_go = go && sel == CandResend;
  assign rd_no_route = rd_valid_i && rd_pick_valid_i && rd_plan.fail && !local_dead_i;
  assign wr_no_route = wr_cand_valid_i && wr_plan.fail && !local_dead_i;
  assign rs_no_route = rs_cand_valid_i && rs_plan.fail && !local_dead_i;

  assign rd_take_o = rd_go || rd_no_route;
  assign rd_send_o = rd_go;
  assign rd_fail_o = rd_no_route;
  assign wr_take_o = wr_go || wr_no_route;
  assign rs_take_o = rs_go || rs_no_route;

  assign send_valid_o = go;
  assign send_o.slot = pkt_slot;
  assign send_o.fresh = pkt_fresh;
  assign send_o.early = !pkt_fresh && !rs_cand_i.kind.resend && !rs_cand_i.kind.repeat_rd;
  assign send_o.plan = pkt_plan.plan;
  assign send_o.attempt = pkt_attempt;
  assign send_o.floor = !pkt_fresh && rs_cand_i.kind.repeat_rd;
  assign send_o.tick = tick_i;
  assign send_o.seq = pkt_seq;

  assign fail_valid_o = wr_no_route;
  assign fail_slot_o = wr_cand_i.slot;
  assign noroute_valid_o = rs_no_route;
  assign noroute_slot_o = rs_cand_i.slot;
  assign noroute_plan_o = rs_cand_i.kind.early;

  assign fresh_o = go && pkt_fresh;
  assign fresh_dst_o = pkt_piece.dst;
  assign switch_o = go && pkt_fresh && pkt_plan.switch_alg;
  assign switch_alg_o = pkt_plan.alg;
  assign reopen_o = rs_go && rs_cand_i.kind.repeat_rd;
  assign reopen_dst_o = rs_cand_i.piece.dst;
  assign reopen_seq_o = rs_cand_i.seq;
  assign resend_event_o = rs_go && rs_cand_i.kind.resend;
  assign slverr_event_o = rd_no_route;

  assign qos_inject_o = go && pkt_fresh;

  assign sel_route = (sel == CandRead) ? route[CandRead] : (sel == CandWrite) ? route[CandWrite]
      : route[CandResend];
  assign first_alg = pkt_plan.plan[AlgXy] ? AlgXy : AlgYx;
  assign first_route = sel_route[first_alg];

  // SENDER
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

  logic                 data_load;
  logic                 second_load;
  logic [RowCountW-1:0] pkt_rows;
  ctrl_t                data_ctrl;

  assign pkt_rows = pkt_piece.write ? pkt_piece.rows : '0;
  assign data_load = data_left_q != '0 && ram_valid_q && out_free && credit_ok;
  assign second_load = data_left_q == '0 && second_q && out_free && credit_ok;
  assign load = go || data_load || second_load;

  always_comb begin
    data_ctrl = copy_ctrl_q[copy_alg_q];
    data_ctrl.ftype = (data_left_q == RowCountW'(1)) ? FlitTail : FlitBody;
  end

  // Retention RAM reads run one cycle ahead of the flit they feed
  always_comb begin
    ram_read_o = 1'b0;
    ram_addr_o = ram_row(slot_q, read_row_q);
    if (go && pkt_piece.write) begin
      ram_read_o = 1'b1;
      ram_addr_o = ram_row(pkt_slot, pkt_piece.first_row);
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
      head_q <= '0;
      copy_ctrl_q <= '0;
      second_q <= 1'b0;
      copy_alg_q <= AlgXy;
      slot_q <= '0;
      write_q <= 1'b0;
      first_row_q <= '0;
      rows_q <= '0;
      data_left_q <= '0;
      read_row_q <= '0;
      ram_valid_q <= 1'b0;
      fresh_pref_write_q <= 1'b0;
    end else if (local_dead_i) begin
      // A dead router takes nothing, and it comes back with empty buffers
      out_valid_q <= 1'b0;
      credit_q <= CreditCountW'(VcDepth);
      second_q <= 1'b0;
      data_left_q <= '0;
      ram_valid_q <= 1'b0;
    end else begin
      credit_q <= credit_q - CreditCountW'(load) + CreditCountW'(inj_credit_i[0]);
      if (load) out_valid_q <= 1'b1;
      else if (inj_ready_i) out_valid_q <= 1'b0;
      ram_valid_q <= ram_read_o || (ram_valid_q && !data_load);

      if (go) begin
        out_q.ctrl <= head_ctrl(first_alg, first_route, pkt_rows == '0);
        out_q.flit <= '{check: crc_packet, payload: head};
        head_q <= '{check: crc_packet, payload: head};
        copy_ctrl_q[AlgXy] <= head_ctrl(AlgXy, sel_route[AlgXy], pkt_rows == '0);
        copy_ctrl_q[AlgYx] <= head_ctrl(AlgYx, sel_route[AlgYx], pkt_rows == '0);
        second_q <= pkt_plan.plan == 2'b11;
        copy_alg_q <= first_alg;
        slot_q <= pkt_slot;
        write_q <= pkt_piece.write;
        first_row_q <= pkt_piece.first_row;
        rows_q <= pkt_rows;
        data_left_q <= pkt_rows;
        read_row_q <= pkt_piece.first_row + 1'b1;
        if (pkt_fresh) fresh_pref_write_q <= sel == CandRead;
      end else if (second_load) begin
        out_q.ctrl <= copy_ctrl_q[AlgYx];
        out_q.flit <= head_q;
        second_q <= 1'b0;
        copy_alg_q <= AlgYx;
        data_left_q <= rows_q;
        read_row_q <= first_row_q + 1'b1;
      end else if (data_load) begin
        out_q.ctrl <= data_ctrl;
        out_q.flit.payload <= ram_data_i[PayloadW-1:0];
        out_q.flit.check <= CheckW'(ram_data_i[RetainW-1:PayloadW]);
        data_left_q <= data_left_q - 1'b1;
        read_row_q <= read_row_q + 1'b1;
      end
    end
  end

  always_comb begin
    inj_o = out_q;
    inj_o.ctrl.valid = out_valid_q;
  end

  assign sender_busy_o = out_valid_q || continuing;
  assign sender_slot_o = slot_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditCountW'(VcDepth));
  a_credit_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> credit_q != '0);
  a_no_credit_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || local_dead_i)
    inj_credit_i[0] |-> credit_q != CreditCountW'(VcDepth) || load);
  a_request_vc_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inj_credit_i[1]);
  a_hold_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || local_dead_i)
    out_valid_q && !inj_ready_i |=> out_valid_q && $stable(out_q));
  a_never_unreachable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go |-> pkt_plan.plan != 2'b00 && (pkt_plan.plan & {!sel_route[AlgYx].unreachable,
                                                         !sel_route[AlgXy].unreachable}) == pkt_plan.plan);
  a_base_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go |-> base_diff[SeqW-1] || base_diff < SeqW'(WindowDepth));
  a_fresh_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go && pkt_fresh |-> span_ok_i[pkt_piece.dst]);
  a_write_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    go && pkt_piece.write |-> pkt_piece.rows != '0 && pkt_piece.rows <= RowCountW'(MaxDataFlits));
`endif

endmodule
