// Initiator network interface: AXI4 slave port of one tile toward the fabric.
module tmw_ini_ni
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter tmw_cfg_t    Cfg        = TmwCfgDefault,
  parameter tile_t       Tile       = 0,
  parameter int unsigned ConfirmCap = (1 << (SeqW - 1)) - 1  // lowered in test builds only
) (
  input  logic                      clk_i,
  // The reset also disables the assertions, which lint sees as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                      rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [InstW-1:0]          instance_id_i,

  // Fabric-side AXI, after the clock crossing
  input  tmw_axi_pkg::ini128_req_t  axi_req_i,
  output tmw_axi_pkg::ini128_rsp_t  axi_rsp_o,
  input  logic                      ep_reset_i,

  // Router local port
  output flit_bus_t                 inj_o,
  input  logic                      inj_ready_i,
  input  logic [1:0]                inj_credit_i,
  input  flit_bus_t                 ej_i,
  output logic [1:0]                ej_credit_o,

  input  dr_set_t                   dr_i,
  input  logic                      local_dead_i,
  input  logic                      restore_i,       // clears the path health bits
  input  ni_ctrl_t                  ctrl_i,
  output ni_events_t                events_o
);

  // Live sequence numbers must never alias within one lifetime
  if ((1 << (SeqW - 1)) < WindowDepth + (1 << TimeoutW) - 1) begin : g_seq_width_check
    $error("SeqW too small for the largest timeout");
  end

  // CONTROL
  // Settings and the instance strap are taken one cycle late, so no input of
  // the port times into the NI's arithmetic
  ni_ctrl_t         ctrl;
  logic [InstW-1:0] instance_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl <= '0;
      instance_id <= '0;
    end else begin
      ctrl <= ctrl_i;
      instance_id <= instance_id_i;
    end
  end

  // TICK
  logic [TickW-1:0] tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tick_q <= '0;
    else tick_q <= tick_q + 1'b1;
  end

  // ENDPOINT RESET
  // Results of an endpoint in reset are dropped, and new requests wait until
  // every slot is free again.
  logic flush_q;
  logic flush;
  logic all_free;

  assign flush = ep_reset_i || flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_q <= 1'b0;
    else if (ep_reset_i) flush_q <= 1'b1;
    else if (all_free) flush_q <= 1'b0;
  end

  // SIGNALS BETWEEN THE PARTS
  logic                          rd_pick_valid;
  logic [SlotW-1:0]              rd_pick;
  logic                          wr_pick_valid;
  logic [SlotW-1:0]              wr_pick;
  logic                          rd_wants;
  logic                          rd_valid;
  logic [NumTiles-1:0]           rd_hit;
  logic                          rd_held;
  logic [NumTiles-1:0]           rd_hit_held;
  logic [NumTiles-1:0]           rd_hit_port;
  piece_t                        rd_piece;
  logic [7:0]                    rd_len_last;
  logic [7:0]                    rd_len_more;
  logic                          rd_lock_last;
  release_info_t                 rd_info;
  logic                          rd_take;
  logic                          rd_send;
  logic                          rd_fail;
  send_event_t                   rd_send_event;
  logic                          split_rd_error;
  logic [1:0]                    split_rd_error_resp;
  release_info_t                 split_rd_error_info;
  logic                          wr_alloc;
  piece_t                        wr_piece;
  release_info_t                 wr_info;
  logic                          wr_error;
  logic [1:0]                    wr_error_resp;
  wdata_order_t                  wr_order;
  logic                          wr_order_ready;
  logic                          split_decerr;
  logic [AddrW-1:0]              split_decerr_addr;
  logic                          filled;
  logic [SlotW-1:0]              filled_slot;
  logic [31:0]                   filled_crc;
  logic                          filled_discard;
  logic                          retain_write;
  logic [RamAddrW-1:0]           retain_write_addr;
  logic [RetainW-1:0]            retain_write_data;
  logic                          retain_read;
  logic [RamAddrW-1:0]           retain_read_addr;
  logic [RetainW-1:0]            retain_read_data;
  logic                          wr_cand_valid;
  send_cand_t                    wr_cand;
  logic                          wr_take;
  logic                          rs_cand_valid;
  logic                          rs_cand_held;
  send_cand_t                    rs_cand;
  logic                          rs_take;
  logic                          send_valid;
  send_event_t                   send;
  logic                          fail_valid;
  logic [SlotW-1:0]              fail_slot;
  logic                          noroute_valid;
  logic [SlotW-1:0]              noroute_slot;
  logic [1:0]                    noroute_plan;
  logic  [1:0]                   fresh;
  logic  [1:0][NumTiles-1:0]     fresh_at;
  logic  [1:0]                   switch_alg;
  alg_e  [1:0]                   switch_to;
  logic  [NumTiles-1:0]          idle_switch;
  logic                          reopen;
  tile_t                         reopen_dst;
  logic [SeqW-1:0]               reopen_seq;
  logic [NumTiles-1:0][SeqW-1:0] next_seq;
  logic [NumTiles-1:0][SeqW-1:0] oldest_live;
  logic [NumTiles-1:0][SeqW-1:0] oldest_open;
  logic [NumTiles-1:0]           span_ok;
  logic [NumTiles-1:0][BaseW-1:0] fresh_base;
  alg_e [NumTiles-1:0]           cur_alg;
  logic [NumTiles-1:0][1:0]      health;
  logic [NumTiles-1:0][1:0]      health_set;
  logic [NumTiles-1:0]           live_at;
  logic [NumTiles-1:0]           open_at;
  logic [NumTiles-1:0][1:0]      out_any;
  logic                          rsp_valid;
  rsp_offer_t                    rsp;
  logic                          rsp_accept;
  logic [RowW-1:0]               rsp_first_row;
  logic [RowW-1:0]               rsp_row_mask;
  logic [NumSlots-1:0]           done;
  logic [NumSlots-1:0][1:0]      resp;
  logic [NumSlots-1:0]           has_seq;
  logic                          rd_release;
  logic [SlotW-1:0]              rd_release_slot;
  logic                          wr_release;
  logic [SlotW-1:0]              wr_release_slot;
  logic                          sender_busy;
  logic [SlotW-1:0]              sender_slot;
  logic                          qos_valid;
  logic                          qos_write;
  logic [2:0]                    qos_flits;
  logic                          qos_allow;
  logic                          qos_read_room;
  logic                          qos_write_room;
  logic                          qos_read_allow;
  logic                          qos_inject;
  // The splitter maps AxQOS itself, because the AR and AW paths need it at once
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QosW-1:0]               qos_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          resend_event;
  logic                          inject_slverr;
  logic                          slots_timeout;
  logic [SlotW:0]                slots_slverr;
  logic                          slots_nack;
  logic                          slots_unreachable;
  logic                          slots_stale;
  logic                          slots_dup;
  logic [SeqW-1:0]               slots_seq;
  logic [AddrW-1:0]              slots_addr;
  logic                          crc_drop;
  logic                          ejected_drop;
  logic                          rd_error;
  logic [1:0]                    rd_error_resp;
  logic [NumTiles-1:0]           cap_ok;
  logic [NumTiles-1:0]           cap_want;
  logic                          sync_valid;
  tile_t                         sync_dst;
  logic [SeqW-1:0]               sync_seq;
  logic                          sync_take;
  logic                          slot_rsp_valid;

  // SPLIT
  tmw_ini_split #(
    .Cfg(Cfg)
  ) u_split (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .accept_i        (!flush),
    .flush_i         (flush),
    .local_dead_i    (local_dead_i),
    .ctrl_i          (ctrl),
    .ar_i            (axi_req_i.ar),
    .ar_valid_i      (axi_req_i.ar_valid),
    .ar_ready_o      (axi_rsp_o.ar_ready),
    .aw_i            (axi_req_i.aw),
    .aw_valid_i      (axi_req_i.aw_valid),
    .aw_ready_o      (axi_rsp_o.aw_ready),
    .rd_pick_valid_i (rd_pick_valid),
    .rd_pick_i       (rd_pick),
    .wr_pick_valid_i (wr_pick_valid),
    .wr_pick_i       (wr_pick),
    .rd_wants_o      (rd_wants),
    .rd_valid_o      (rd_valid),
    .rd_hit_o        (rd_hit),
    .rd_held_o       (rd_held),
    .rd_hit_held_o   (rd_hit_held),
    .rd_hit_port_o   (rd_hit_port),
    .rd_piece_o      (rd_piece),
    .rd_len_last_o   (rd_len_last),
    .rd_len_more_o   (rd_len_more),
    .rd_lock_last_o  (rd_lock_last),
    .rd_info_o       (rd_info),
    .rd_take_i       (rd_take),
    .rd_error_o      (split_rd_error),
    .rd_error_resp_o (split_rd_error_resp),
    .rd_error_info_o (split_rd_error_info),
    .wr_alloc_o      (wr_alloc),
    .wr_piece_o      (wr_piece),
    .wr_info_o       (wr_info),
    .wr_error_o      (wr_error),
    .wr_error_resp_o (wr_error_resp),
    .wr_order_o      (wr_order),
    .wr_order_ready_i(wr_order_ready),
    .decerr_o        (split_decerr),
    .decerr_addr_o   (split_decerr_addr)
  );

  assign rd_error = split_rd_error || rd_fail;
  assign rd_error_resp = split_rd_error ? split_rd_error_resp : RespSlvErr;

  // WRITE DATA
  tmw_ini_wdata u_wdata (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush_i         (flush),
    .order_valid_i   (wr_alloc),
    .order_i         (wr_order),
    .order_ready_o   (wr_order_ready),
    .w_i             (axi_req_i.w),
    .w_valid_i       (axi_req_i.w_valid),
    .w_ready_o       (axi_rsp_o.w_ready),
    .ram_write_o     (retain_write),
    .ram_addr_o      (retain_write_addr),
    .ram_data_o      (retain_write_data),
    .filled_o        (filled),
    .filled_slot_o   (filled_slot),
    .filled_crc_o    (filled_crc),
    .filled_discard_o(filled_discard)
  );

  tmw_ram_1r1w #(
    .Depth(RamDepth),
    .Width(RetainW)
  ) u_retain_ram (
    .clk_i       (clk_i),
    .write_i     (retain_write),
    .write_addr_i(retain_write_addr),
    .write_data_i(retain_write_data),
    .read_i      (retain_read),
    .read_addr_i (retain_read_addr),
    .read_data_o (retain_read_data)
  );

  // SLOTS
  tmw_ini_slots u_slots (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tick_i           (tick_q),
    .timeout_i        (ctrl.timeout),
    .local_dead_i     (local_dead_i),
    .flush_i          (flush),
    .rd_wants_i       (rd_wants),
    .rd_pick_valid_o  (rd_pick_valid),
    .rd_pick_o        (rd_pick),
    .wr_pick_valid_o  (wr_pick_valid),
    .wr_pick_o        (wr_pick),
    .all_free_o       (all_free),
    .rd_alloc_i       (rd_send),
    .rd_send_i        (rd_send_event),
    .rd_valid_i       (rd_valid),
    .rd_error_i       (rd_error),
    .rd_error_resp_i  (rd_error_resp),
    .rd_piece_i       (rd_piece),
    .wr_alloc_i       (wr_alloc),
    .wr_error_i       (wr_error),
    .wr_error_resp_i  (wr_error_resp),
    .wr_piece_i       (wr_piece),
    .filled_i         (filled),
    .filled_slot_i    (filled_slot),
    .filled_crc_i     (filled_crc),
    .filled_discard_i (filled_discard),
    .wr_cand_valid_o  (wr_cand_valid),
    .wr_cand_o        (wr_cand),
    .wr_take_i        (wr_take),
    .rs_cand_valid_o  (rs_cand_valid),
    .rs_cand_held_o   (rs_cand_held),
    .rs_cand_o        (rs_cand),
    .rs_take_i        (rs_take),
    .send_valid_i     (send_valid),
    .send_i           (send),
    .fail_valid_i     (fail_valid),
    .fail_slot_i      (fail_slot),
    .noroute_valid_i  (noroute_valid),
    .noroute_slot_i   (noroute_slot),
    .noroute_plan_i   (noroute_plan),
    .oldest_live_i    (oldest_live),
    .oldest_open_i    (oldest_open),
    .live_at_o        (live_at),
    .open_at_o        (open_at),
    .out_any_o        (out_any),
    .health_set_o     (health_set),
    .rsp_valid_i      (slot_rsp_valid),
    .rsp_i            (rsp),
    .rsp_accept_o     (rsp_accept),
    .rsp_first_row_o  (rsp_first_row),
    .rsp_row_mask_o   (rsp_row_mask),
    .rd_release_i     (rd_release),
    .rd_release_slot_i(rd_release_slot),
    .wr_release_i     (wr_release),
    .wr_release_slot_i(wr_release_slot),
    .done_o           (done),
    .resp_o           (resp),
    .has_seq_o        (has_seq),
    .timeout_o        (slots_timeout),
    .slverr_count_o   (slots_slverr),
    .nack_o           (slots_nack),
    .unreachable_o    (slots_unreachable),
    .stale_drop_o     (slots_stale),
    .dup_drop_o       (slots_dup),
    .event_seq_o      (slots_seq),
    .event_addr_o     (slots_addr)
  );

  // Sync acknowledges end in the confirmation, the slot table takes the rest
  assign slot_rsp_valid = rsp_valid && rsp.head.opcode != OpSyncAck;

  // DESTINATIONS
  tmw_ini_dest #(
    .Cap(ConfirmCap)
  ) u_dest (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .restore_i    (restore_i),
    .tick_i       (tick_q),
    .timeout_i    (ctrl.timeout),
    .fresh_i      (fresh),
    .fresh_at_i   (fresh_at),
    .switch_i     (switch_alg),
    .switch_alg_i (switch_to),
    .idle_switch_i(idle_switch),
    .reopen_i     (reopen),
    .reopen_dst_i (reopen_dst),
    .reopen_seq_i (reopen_seq),
    .live_at_i    (live_at),
    .open_at_i    (open_at),
    .health_set_i (health_set),
    .rsp_valid_i  (rsp_valid),
    .rsp_head_i   (rsp.head),
    .want_i       (cap_want),
    .sync_valid_o (sync_valid),
    .sync_dst_o   (sync_dst),
    .sync_seq_o   (sync_seq),
    .sync_take_i  (sync_take),
    .next_seq_o   (next_seq),
    .oldest_live_o(oldest_live),
    .oldest_open_o(oldest_open),
    .span_ok_o    (span_ok),
    .cap_ok_o     (cap_ok),
    .fresh_base_o (fresh_base),
    .cur_alg_o    (cur_alg),
    .health_o     (health)
  );

  // QOS GATE
  // Completions reach the outstanding counters a cycle late, which only holds
  // a new piece back for that cycle
  logic complete_q;
  logic complete_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= 1'b0;
      complete_write_q <= 1'b0;
    end else begin
      complete_q <= (rd_release && has_seq[rd_release_slot]) || (wr_release && has_seq[wr_release_slot]);
      complete_write_q <= wr_release;
    end
  end

  tmw_qos_reg u_qos (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctrl_i          (ctrl),
    .axqos_i         (axi_req_i.ar.qos),
    .level_o         (qos_level),
    .req_valid_i     (qos_valid),
    .req_write_i     (qos_write),
    .req_flits_i     (qos_flits),
    .allow_o         (qos_allow),
    .read_room_o     (qos_read_room),
    .write_room_o    (qos_write_room),
    .read_allow_o    (qos_read_allow),
    .inject_i        (qos_inject),
    .complete_i      (complete_q),
    .complete_write_i(complete_write_q)
  );

  // INJECTION
  tmw_ini_inject #(
    .Cfg (Cfg),
    .Tile(Tile)
  ) u_inject (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tick_i         (tick_q),
    .timeout_i      (ctrl.timeout),
    .instance_id_i  (instance_id),
    .dr_i           (dr_i),
    .local_dead_i   (local_dead_i),
    .rd_wants_i     (rd_wants),
    .rd_valid_i     (rd_valid),
    .rd_piece_i     (rd_piece),
    .rd_hit_i       (rd_hit),
    .rd_held_i      (rd_held),
    .rd_hit_held_i  (rd_hit_held),
    .rd_hit_port_i  (rd_hit_port),
    .rd_len_last_i  (rd_len_last),
    .rd_len_more_i  (rd_len_more),
    .rd_lock_last_i (rd_lock_last),
    .rd_last_i      (rd_info.last),
    .rd_pick_valid_i(rd_pick_valid),
    .rd_pick_i      (rd_pick),
    .rd_take_o      (rd_take),
    .rd_send_o      (rd_send),
    .rd_fail_o      (rd_fail),
    .rd_send_event_o(rd_send_event),
    .wr_cand_valid_i(wr_cand_valid),
    .wr_cand_i      (wr_cand),
    .wr_take_o      (wr_take),
    .rs_cand_valid_i(rs_cand_valid),
    .rs_cand_held_i (rs_cand_held),
    .rs_cand_i      (rs_cand),
    .rs_take_o      (rs_take),
    .next_seq_i     (next_seq),
    .oldest_open_i  (oldest_open),
    .span_ok_i      (span_ok),
    .cap_ok_i       (cap_ok),
    .cap_want_o     (cap_want),
    .sync_valid_i   (sync_valid),
    .sync_dst_i     (sync_dst),
    .sync_seq_i     (sync_seq),
    .sync_take_o    (sync_take),
    .cur_alg_i      (cur_alg),
    .health_i       (health),
    .out_any_i      (out_any),
    .fresh_base_i   (fresh_base),
    .qos_valid_o    (qos_valid),
    .qos_write_o    (qos_write),
    .qos_flits_o    (qos_flits),
    .qos_allow_i    (qos_allow),
    .qos_read_room_i (qos_read_room),
    .qos_write_room_i(qos_write_room),
    .qos_read_allow_i(qos_read_allow),
    .qos_inject_o   (qos_inject),
    .send_valid_o   (send_valid),
    .send_o         (send),
    .fail_valid_o   (fail_valid),
    .fail_slot_o    (fail_slot),
    .noroute_valid_o(noroute_valid),
    .noroute_slot_o (noroute_slot),
    .noroute_plan_o (noroute_plan),
    .fresh_o        (fresh),
    .fresh_at_o     (fresh_at),
    .switch_o       (switch_alg),
    .switch_alg_o   (switch_to),
    .idle_switch_o  (idle_switch),
    .reopen_o       (reopen),
    .reopen_dst_o   (reopen_dst),
    .reopen_seq_o   (reopen_seq),
    .resend_event_o (resend_event),
    .slverr_event_o (inject_slverr),
    .inj_o          (inj_o),
    .inj_ready_i    (inj_ready_i),
    .inj_credit_i   (inj_credit_i),
    .ram_read_o     (retain_read),
    .ram_addr_o     (retain_read_addr),
    .ram_data_i     (retain_read_data),
    .sender_busy_o  (sender_busy),
    .sender_slot_o  (sender_slot)
  );

  // REORDER AND RELEASE
  tmw_reorder #(
    .Tile(Tile)
  ) u_reorder (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .instance_id_i    (instance_id),
    .tick_i           (tick_q),
    .timeout_i        (ctrl.timeout),
    .flush_i          (flush),
    .local_dead_i     (local_dead_i),
    .ej_i             (ej_i),
    .ej_credit_o      (ej_credit_o),
    .rsp_valid_o      (rsp_valid),
    .rsp_o            (rsp),
    .rsp_accept_i     (rsp_accept),
    .rsp_first_row_i  (rsp_first_row),
    .rsp_row_mask_i   (rsp_row_mask),
    .done_i           (done),
    .resp_i           (resp),
    .rd_offer_i       ((rd_valid || rd_error) && rd_pick_valid),
    .rd_append_i      (rd_send || rd_error),
    .rd_append_slot_i (rd_pick),
    .rd_append_info_i (split_rd_error ? split_rd_error_info : rd_info),
    .wr_append_i      (wr_alloc),
    .wr_append_slot_i (wr_pick),
    .wr_append_info_i (wr_info),
    .sender_busy_i    (sender_busy),
    .sender_slot_i    (sender_slot),
    .rd_release_o     (rd_release),
    .rd_release_slot_o(rd_release_slot),
    .wr_release_o     (wr_release),
    .wr_release_slot_o(wr_release_slot),
    .r_o              (axi_rsp_o.r),
    .r_valid_o        (axi_rsp_o.r_valid),
    .r_ready_i        (axi_req_i.r_ready),
    .b_o              (axi_rsp_o.b),
    .b_valid_o        (axi_rsp_o.b_valid),
    .b_ready_i        (axi_req_i.b_ready),
    .crc_drop_o       (crc_drop),
    .ejected_drop_o   (ejected_drop)
  );

  // EVENTS
  // Every event is registered before it is counted and again at the port,
  // so the port is driven from flops. The slot table registers its own. A
  // read or write burst that ends at once takes a slot without a sequence
  // number and reports its address. The report follows the event with the
  // lowest code, as the error record does.
  typedef logic [NiSlverrMoreW:0] slverr_count_t;

  logic             resend_q;
  logic             crc_drop_q;
  logic             ejected_drop_q;
  logic             decerr_q;
  logic [AddrW-1:0] decerr_addr_q;
  logic             read_slverr_q;    // a read burst ended at once with SLVERR
  logic [AddrW-1:0] read_addr_q;
  logic             write_slverr_q;   // the same for a write burst
  logic [AddrW-1:0] write_addr_q;
  slverr_count_t    slverr_count;
  ni_events_t       events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_q <= 1'b0;
      crc_drop_q <= 1'b0;
      ejected_drop_q <= 1'b0;
      decerr_q <= 1'b0;
      read_slverr_q <= 1'b0;
      write_slverr_q <= 1'b0;
    end else begin
      resend_q <= resend_event;
      crc_drop_q <= crc_drop;
      ejected_drop_q <= ejected_drop;
      decerr_q <= split_decerr;
      read_slverr_q <= inject_slverr || (split_rd_error && split_rd_error_resp == RespSlvErr);
      write_slverr_q <= wr_alloc && wr_error && wr_error_resp == RespSlvErr;
    end
  end

  always_ff @(posedge clk_i) begin
    decerr_addr_q <= split_decerr_addr;
    read_addr_q <= rd_piece.addr;
    write_addr_q <= wr_piece.addr;
  end

  // A DECERR is no error of the fabric, so a fault of the same cycle keeps
  // the report
  logic other_fault;

  assign other_fault = slots_stale || slots_unreachable || crc_drop_q || ejected_drop_q;

  assign slverr_count = slverr_count_t'(slots_slverr) + slverr_count_t'(read_slverr_q)
      + slverr_count_t'(write_slverr_q);

  always_comb begin
    events = '0;
    events.timeout = slots_timeout;
    events.resend = resend_q;
    events.slverr = slverr_count != '0;
    events.slverr_more = (slverr_count != '0) ? NiSlverrMoreW'(slverr_count - 1'b1) : '0;
    events.decerr = decerr_q;
    events.nack = slots_nack;
    events.crc_drop = crc_drop_q;
    events.stale_drop = slots_stale;
    events.dup_drop = slots_dup;
    events.unreachable = slots_unreachable || ejected_drop_q;
    events.second[NiUnreachable] = slots_unreachable && ejected_drop_q;
    events.seq = slots_seq;
    events.addr = slots_addr;
    if (!slots_timeout && slots_slverr == '0) begin
      if (read_slverr_q) begin
        events.seq = '0;
        events.addr = read_addr_q;
      end else if (write_slverr_q) begin
        events.seq = '0;
        events.addr = write_addr_q;
      end else if (decerr_q && !other_fault) begin
        events.addr = decerr_addr_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) events_o <= '0;
    else events_o <= events;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_accept_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush |-> !(axi_req_i.ar_valid && axi_rsp_o.ar_ready) && !(axi_req_i.aw_valid && axi_rsp_o.aw_ready));
  a_no_response_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush |-> !axi_rsp_o.r_valid && !axi_rsp_o.b_valid);
  // The pulses are always known, and a timeout or DECERR reports a known
  // sequence number and address
  logic [9:0] event_flags;

  assign event_flags = {events_o.timeout, events_o.resend, events_o.slverr, events_o.decerr, events_o.nack,
                        events_o.crc_drop, events_o.stale_drop, events_o.dup_drop, events_o.unreachable,
                        events_o.non_idempotent};

  a_events_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({event_flags, events_o.second, events_o.slverr_more})
    && (!(events_o.timeout || events_o.decerr || events_o.slverr) || !$isunknown({events_o.seq, events_o.addr})));
  // The slot table and the two bursts never count more than a slot each
  a_slverr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slverr_count <= slverr_count_t'(NumSlots));
  a_read_slot_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_send && rd_error));
`endif

endmodule
