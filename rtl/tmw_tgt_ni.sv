// Target network interface: request check and window filter, AXI master port, response injection.
module tmw_tgt_ni
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
#(
  parameter tmw_pkg::tmw_cfg_t Cfg  = tmw_pkg::TmwCfgDefault,
  parameter tmw_pkg::tile_t    Tile = 0
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [InstW-1:0] instance_id_i,

  // AXI master port, fabric side of the crossing
  output tmw_axi_pkg::tgt128_req_t axi_req_o,
  input  tmw_axi_pkg::tgt128_rsp_t axi_rsp_i,
  input  logic                     b_stray_i,  // the B matched no request at the slave
  input  logic                     r_stray_i,  // the R beat matched no request at the slave
  input  logic                     slave_reset_i,

  // Router local port
  output flit_bus_t       inj_o,
  input  logic            inj_ready_i,
  input  logic      [1:0] inj_credit_i,
  input  flit_bus_t       ej_i,
  output logic      [1:0] ej_credit_o,

  input  dr_set_t    dr_i,
  input  logic       local_dead_i,
  // Only the lifetime and the answer allowance concern the target side
  /* verilator lint_off UNUSEDSIGNAL */
  input  ni_ctrl_t   ctrl_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output ni_events_t events_o
);

  // TICK
  // Every NI counts the same tick from the fabric reset
  logic [TickW-1:0] tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tick_q <= '0;
    else tick_q <= tick_q + 1'b1;
  end

  // SETTINGS
  // The lifetime and the answer span are taken through registers, because
  // they meet the age of every copy late in stage F. A new setting applies
  // one cycle later.
  logic [TimeoutW-1:0] lifetime_q;
  logic [TimeoutW-1:0] answer_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lifetime_q <= '0;
      answer_span_q <= '0;
    end else begin
      lifetime_q <= ctrl_i.timeout;
      answer_span_q <= ctrl_i.timeout - ctrl_i.allowance;
    end
  end

  // REQUEST BUFFERS
  logic     [NumReqVcs-1:0] front_valid;
  req_pkt_t [NumReqVcs-1:0] front;
  logic                     single_valid;
  logic                     single_vc;
  req_pkt_t                 single;
  logic     [NumReqVcs-1:0] pkt_take;
  logic     [NumReqVcs-1:0] input_discard;

  tmw_tgt_input u_input (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (local_dead_i),
    .ej_i          (ej_i),
    .ej_credit_o   (ej_credit_o),
    .front_valid_o (front_valid),
    .front_o       (front),
    .single_valid_o(single_valid),
    .single_vc_o   (single_vc),
    .single_o      (single),
    .take_i        (pkt_take),
    .discard_o     (input_discard)
  );

  // FILTER
  logic                                 free_valid;
  logic                    [EntryW-1:0] free_entry;
  logic                                 alloc;
  logic                    [EntryW-1:0] alloc_entry;
  entry_ctx_t                           alloc_ctx;
  logic                                 park;
  logic                    [EntryW-1:0] park_entry;
  logic                    [ TickW-1:0] park_tick;
  alg_e                                 park_alg;
  logic                                 cpl_valid;
  logic                                 cpl_backlog;
  logic                    [EntryW-1:0] cpl_entry;
  tile_t                                cpl_src;
  logic                    [  SeqW-1:0] cpl_seq;
  logic                                 cpl_take;
  logic                    [EntryW-1:0] view_entry;
  entry_view_t                          view;
  logic                                 retire;
  logic                    [EntryW-1:0] retire_entry;
  logic                                 ar_room;
  logic                                 ar_push;
  tmw_axi_pkg::tgt128_ax_t              ar;
  logic                                 wr_room;
  logic                                 wr_push;
  write_job_t                           wr_job;
  logic                                 rsp_room;
  logic                                 rsp_spare;
  logic                                 rsp_push;
  rsp_desc_t                            rsp;
  /* verilator lint_off UNUSEDSIGNAL */
  ni_events_t                           f_events;  // F raises its two drop fields only
  /* verilator lint_on UNUSEDSIGNAL */
  ni_events_t                           w_events;

  tmw_tgt_filter #(
    .Cfg (Cfg),
    .Tile(Tile)
  ) u_filter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tick_i        (tick_q),
    .instance_id_i (instance_id_i),
    .lifetime_i    (lifetime_q),
    .answer_span_i (answer_span_q),
    .slave_reset_i (slave_reset_i),
    .front_valid_i (front_valid),
    .front_i       (front),
    .single_valid_i(single_valid),
    .single_vc_i   (single_vc),
    .single_i      (single),
    .take_o        (pkt_take),
    .free_valid_i  (free_valid),
    .free_entry_i  (free_entry),
    .alloc_o       (alloc),
    .alloc_entry_o (alloc_entry),
    .alloc_ctx_o   (alloc_ctx),
    .park_o        (park),
    .park_entry_o  (park_entry),
    .park_tick_o   (park_tick),
    .park_alg_o    (park_alg),
    .cpl_valid_i   (cpl_valid),
    .cpl_backlog_i (cpl_backlog),
    .cpl_entry_i   (cpl_entry),
    .cpl_src_i     (cpl_src),
    .cpl_seq_i     (cpl_seq),
    .cpl_take_o    (cpl_take),
    .view_entry_o  (view_entry),
    .view_i        (view),
    .retire_o      (retire),
    .retire_entry_o(retire_entry),
    .ar_room_i     (ar_room),
    .ar_push_o     (ar_push),
    .ar_o          (ar),
    .wr_room_i     (wr_room),
    .wr_push_o     (wr_push),
    .wr_o          (wr_job),
    .rsp_room_i    (rsp_room),
    .rsp_spare_i   (rsp_spare),
    .rsp_push_o    (rsp_push),
    .rsp_o         (rsp),
    .f_events_o    (f_events),
    .w_events_o    (w_events)
  );

  // OUTSTANDING TABLE
  logic                        b_valid;
  logic                        b_stray;
  logic       [  SlaveIdW-1:0] b_id;
  logic       [           1:0] b_resp;
  logic                        r_valid;
  logic                        r_stray;
  logic       [  SlaveIdW-1:0] r_id;
  logic       [  SlaveIdW-1:0] r_id_next;
  logic                        r_last;
  logic                        b_found;
  logic                        r_found;
  logic       [    EntryW-1:0] r_entry;
  logic       [NumEntries-1:0] r_hit;
  entry_ctx_t                  r_ctx;
  logic                        r_done;
  logic       [    EntryW-1:0] r_done_entry;
  logic       [           1:0] r_done_resp;
  logic                        release_valid;
  logic       [    EntryW-1:0] release_entry;

  tmw_tgt_table u_table (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slave_reset_i  (slave_reset_i),
    .free_valid_o   (free_valid),
    .free_entry_o   (free_entry),
    .alloc_i        (alloc),
    .alloc_entry_i  (alloc_entry),
    .alloc_ctx_i    (alloc_ctx),
    .park_i         (park),
    .park_entry_i   (park_entry),
    .park_tick_i    (park_tick),
    .park_alg_i     (park_alg),
    .cpl_valid_o    (cpl_valid),
    .cpl_backlog_o  (cpl_backlog),
    .cpl_entry_o    (cpl_entry),
    .cpl_src_o      (cpl_src),
    .cpl_seq_o      (cpl_seq),
    .cpl_take_i     (cpl_take),
    .view_entry_i   (view_entry),
    .view_o         (view),
    .retire_i       (retire),
    .retire_entry_i (retire_entry),
    .release_i      (release_valid),
    .release_entry_i(release_entry),
    .b_valid_i      (b_valid),
    .b_id_i         (b_id),
    .b_resp_i       (b_resp),
    .r_valid_i      (r_valid),
    .r_id_i         (r_id),
    .r_id_next_i    (r_id_next),
    .r_last_i       (r_last),
    .b_found_o      (b_found),
    .r_found_o      (r_found),
    .r_entry_o      (r_entry),
    .r_hit_o        (r_hit),
    .r_ctx_o        (r_ctx),
    .r_done_i       (r_done),
    .r_done_entry_i (r_done_entry),
    .r_done_resp_i  (r_done_resp)
  );

  // AXI MASTER SIDE
  logic                fill_read;
  logic [AsmAddrW-1:0] fill_addr;
  logic                fill_grant;
  logic [PayloadW-1:0] fill_data;

  tmw_tgt_issue u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slave_reset_i (slave_reset_i),
    .ar_room_o     (ar_room),
    .ar_push_i     (ar_push),
    .ar_i          (ar),
    .wr_room_o     (wr_room),
    .wr_push_i     (wr_push),
    .wr_i          (wr_job),
    .alloc_i       (alloc),
    .alloc_entry_i (alloc_entry),
    .alloc_offset_i(alloc_ctx.addr[OffsetW-1:0]),
    .axi_req_o     (axi_req_o),
    .axi_rsp_i     (axi_rsp_i),
    .b_stray_i     (b_stray_i),
    .r_stray_i     (r_stray_i),
    .b_valid_o     (b_valid),
    .b_stray_o     (b_stray),
    .b_id_o        (b_id),
    .b_resp_o      (b_resp),
    .r_valid_o     (r_valid),
    .r_stray_o     (r_stray),
    .r_id_o        (r_id),
    .r_id_next_o   (r_id_next),
    .r_last_o      (r_last),
    .r_found_i     (r_found),
    .r_entry_i     (r_entry),
    .r_hit_i       (r_hit),
    .r_ctx_i       (r_ctx),
    .r_done_o      (r_done),
    .r_done_entry_o(r_done_entry),
    .r_done_resp_o (r_done_resp),
    .fill_read_i   (fill_read),
    .fill_addr_i   (fill_addr),
    .fill_grant_o  (fill_grant),
    .fill_data_o   (fill_data)
  );

  // RESPONSE INJECTION
  logic             rsp_drop;
  logic [ SeqW-1:0] rsp_drop_seq;
  logic [AddrW-1:0] rsp_drop_addr;

  tmw_tgt_resp #(
    .Cfg (Cfg),
    .Tile(Tile)
  ) u_resp (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .local_dead_i   (local_dead_i),
    .dr_i           (dr_i),
    .rsp_room_o     (rsp_room),
    .rsp_spare_o    (rsp_spare),
    .rsp_push_i     (rsp_push),
    .rsp_i          (rsp),
    .fill_read_o    (fill_read),
    .fill_addr_o    (fill_addr),
    .fill_grant_i   (fill_grant),
    .fill_data_i    (fill_data),
    .release_o      (release_valid),
    .release_entry_o(release_entry),
    .inj_o          (inj_o),
    .inj_ready_i    (inj_ready_i),
    .inj_credit_i   (inj_credit_i),
    .drop_o         (rsp_drop),
    .drop_seq_o     (rsp_drop_seq),
    .drop_addr_o    (rsp_drop_addr)
  );

  // EVENTS
  // Two sources can raise one kind in the same cycle: CRC drops by F and by
  // the request buffers, stale and late drops by F and W, unreachable by W and
  // the injector. Both are reported in that cycle, the second in its bit of
  // the second field.
  logic unexpected_b;
  logic unexpected_r;

  // A B or R beat that nothing waits for is dropped by the match, never placed, and one
  // that the crossing flagged is counted without a match
  assign unexpected_b = (b_valid && !b_found) || b_stray;
  assign unexpected_r = (r_valid && !r_found) || r_stray;

  logic w_any;
  logic f_any;

  assign w_any = w_events.stale_drop || w_events.late_drop || w_events.dup_drop
      || w_events.slverr || w_events.nack || w_events.unreachable;
  assign f_any = f_events.crc_drop || f_events.stale_drop || f_events.late_drop;

  // CRC DROP COUNT
  // F and both request buffers can each drop in one cycle (a dead local
  // router flushes both buffers at once), and the report carries two a
  // cycle. A third drop is owed and reported in a later cycle.
  localparam int unsigned CrcOwedW = 2;
  localparam int unsigned CrcSumW = 3;

  logic [CrcOwedW-1:0] crc_owed_q;
  logic [ CrcSumW-1:0] crc_sum;
  logic [ CrcSumW-1:0] crc_report;

  assign crc_sum = CrcSumW'(f_events.crc_drop) + CrcSumW'(input_discard[0])
      + CrcSumW'(input_discard[1]) + CrcSumW'(crc_owed_q);
  assign crc_report = (crc_sum > CrcSumW'(2)) ? CrcSumW'(2) : crc_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) crc_owed_q <= '0;
    else crc_owed_q <= CrcOwedW'(crc_sum - crc_report);
  end

  ni_events_t events;

  always_comb begin
    events = w_events;
    events.crc_drop = crc_report != '0;
    events.stale_drop = f_events.stale_drop || w_events.stale_drop;
    events.late_drop = f_events.late_drop || w_events.late_drop;
    events.unreachable = w_events.unreachable || rsp_drop;
    events.unexpected_rsp = unexpected_b || unexpected_r;
    events.second = '0;
    events.second[NiCrcDrop] = crc_report == CrcSumW'(2);
    events.second[NiStaleDrop] = f_events.stale_drop && w_events.stale_drop;
    events.second[NiLateDrop] = f_events.late_drop && w_events.late_drop;
    events.second[NiUnreachable] = w_events.unreachable && rsp_drop;
    events.second[NiUnexpectedRsp] = unexpected_b && unexpected_r;
    if (!w_any && f_any) begin
      events.seq  = f_events.seq;
      events.addr = f_events.addr;
    end else if (!w_any && rsp_drop) begin
      events.seq  = rsp_drop_seq;
      events.addr = rsp_drop_addr;
    end else if (!w_any && !f_any && (unexpected_b || unexpected_r)) begin
      // The record of an unexpected response holds its AXI ID in place of a
      // sequence number
      events.seq  = SeqW'(unexpected_b ? b_id : r_id);
      events.addr = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) events_o <= '0;
    else events_o <= events;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  // Lint takes the reset in disable iff for a synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  a_no_initiator_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !events_o.timeout && !events_o.resend && !events_o.decerr);
  a_crc_owed_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    crc_sum - crc_report <= CrcSumW'((1 << CrcOwedW) - 1));
  a_allowance_below_lifetime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.allowance < ctrl_i.timeout);
  a_response_vc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inj_o.ctrl.valid |-> inj_o.ctrl.vc == VcRsp0);
  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
