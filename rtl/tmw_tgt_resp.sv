// Response injection: queue, staging with the packet CRC, path choice and the flit sender.
module tmw_tgt_resp
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
#(
  parameter tmw_cfg_t    Cfg      = TmwCfgDefault,
  parameter tile_t       Tile     = '0,
  parameter int unsigned RspDepth = 4
) (
  input logic    clk_i,
  input logic    rst_ni,
  input logic    local_dead_i,
  input dr_set_t dr_i,

  // Response queue
  output logic      rsp_room_o,
  output logic      rsp_spare_o,  // room for two
  input  logic      rsp_push_i,
  input  rsp_desc_t rsp_i,

  // Assembly buffer
  output logic                fill_read_o,
  output logic [AsmAddrW-1:0] fill_addr_o,
  input  logic                fill_grant_i,
  input  logic [PayloadW-1:0] fill_data_i,
  output logic                release_o,
  output logic [  EntryW-1:0] release_entry_o,

  // Router local input
  output flit_bus_t       inj_o,
  input  logic            inj_ready_i,
  input  logic      [1:0] inj_credit_i,

  output logic             drop_o,      // response dropped without a path
  output logic [ SeqW-1:0] drop_seq_o,
  output logic [AddrW-1:0] drop_addr_o
);

  localparam int unsigned PtrW = $clog2(RspDepth);
  localparam int unsigned CountW = $clog2(RspDepth + 1);
  localparam int unsigned NumStages = 2;

  // RESPONSE QUEUE
  rsp_desc_t [RspDepth-1:0] queue_q;
  logic      [    PtrW-1:0] queue_rd_q;
  logic      [    PtrW-1:0] queue_wr_q;
  logic      [  CountW-1:0] queue_count_q;
  logic                     queue_pop;
  rsp_desc_t                front;

  assign rsp_room_o = queue_count_q != CountW'(RspDepth);
  assign rsp_spare_o = queue_count_q < CountW'(RspDepth - 1);
  assign front = queue_q[queue_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q <= '0;
      queue_wr_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (rsp_push_i) queue_wr_q <= (queue_wr_q == PtrW'(RspDepth - 1)) ? '0 : queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= (queue_rd_q == PtrW'(RspDepth - 1)) ? '0 : queue_rd_q + 1'b1;
      queue_count_q <= queue_count_q + CountW'(rsp_push_i) - CountW'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_push_i) queue_q[queue_wr_q] <= rsp_i;
  end

  // STAGING
  // Two packet buffers: one fills from the assembly buffer while the other
  // is sent. The CRC runs over the head and then over each row as it is read.
  typedef struct packed {
    head_t                                 head;
    logic                                  dual;
    logic [RowCountW-1:0]                  rows;
    logic [31:0]                           crc;
    logic [MaxDataFlits-1:0][PayloadW-1:0] data;
  } stage_t;

  stage_t [NumStages-1:0] stage_q;
  logic   [NumStages-1:0] stage_full_q;
  logic                   fill_stage_q;
  logic                   send_stage_q;
  logic                   fill_busy_q;
  logic   [RowCountW-1:0] fill_asked_q;  // rows read so far
  logic   [RowCountW-1:0] fill_got_q;  // rows written into the stage
  logic                   fill_pending_q;  // a granted read returns data now
  logic   [   EntryW-1:0] fill_entry_q;
  logic   [         31:0] crc_head;
  logic   [         31:0] crc_row;
  logic                   fill_start;
  logic                   fill_finish;
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                 filling;  // its CRC and row count
  /* verilator lint_on UNUSEDSIGNAL */

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_crc_head (
    .crc_i (32'hFFFF_FFFF),
    .data_i(front.head),
    .crc_o (crc_head)
  );

  assign filling = stage_q[fill_stage_q];

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_crc_row (
    .crc_i (filling.crc),
    .data_i(fill_data_i),
    .crc_o (crc_row)
  );

  assign fill_start = queue_count_q != '0 && !fill_busy_q && !stage_full_q[fill_stage_q];
  assign queue_pop = fill_start;
  // The first row is asked for in the start cycle
  assign fill_read_o = fill_start ? front.rows != '0 : fill_busy_q && fill_asked_q != filling.rows;
  assign fill_addr_o = fill_start ? {front.entry, RowW'(0)} : {fill_entry_q, RowW'(fill_asked_q)};
  assign fill_finish = fill_busy_q && fill_pending_q && fill_got_q + 1'b1 == filling.rows;
  assign release_o = fill_finish;
  assign release_entry_o = fill_entry_q;

  // SENDER STATE
  localparam int unsigned CreditCountW = $clog2(VcDepth + 1);

  typedef struct packed {
    port_e        port;
    route_state_t state;
    logic         unreachable;
  } route_t;

  stage_t                       sending;
  route_t    [             1:0] route;
  logic      [             1:0] reachable;
  logic      [             1:0] plan;
  logic                         send_valid;
  logic                         active_q;  // a copy is under way
  alg_e                         copy_alg_q;
  logic                         second_q;  // the YX copy follows the XY one
  logic      [   RowCountW-1:0] flit_q;  // next flit of the copy, zero for the head
  ctrl_t                        copy_ctrl_q;  // head control of the copy under way
  flit_bus_t                    out_q;
  logic                         out_valid_q;
  logic      [CreditCountW-1:0] credit_q;
  logic                         in_packet_q;  // the router's VC holds our packet open
  logic                         debt_q;       // a place given up with no credit left
  logic                         credit_in;    // a returned credit that is not a payment
  logic                         out_free;
  logic                         start;
  logic                         skip;
  logic                         drop_now;
  logic                         load;
  logic                         copy_end;
  logic                         stage_done;
  alg_e                         load_alg;
  logic                         load_second;
  logic      [   RowCountW-1:0] load_flit;

  assign sending = stage_q[send_stage_q];
  assign send_valid = stage_full_q[send_stage_q];

  for (genvar a = 0; a < 2; a++) begin : g_route
    tmw_route_unit #(
      .Cfg(Cfg)
    ) u_route (
      .router_i     (tile_coord(Tile)),
      .dr_i         (dr_i),
      .in_port_i    (PortL),
      .dst_i        (tile_coord(sending.head.dst)),
      .alg_i        (alg_e'(a)),
      .state_i      (RouteStateInit),
      .out_port_o   (route[a].port),
      .state_o      (route[a].state),
      .unreachable_o(route[a].unreachable)
    );
    assign reachable[a] = !route[a].unreachable;
  end

  // A single copy goes back on the algorithm opposite to the request copy,
  // or on the request's own when this router rules the opposite one out
  always_comb begin
    plan = '0;
    if (sending.dual) begin
      plan = reachable;
    end else if (reachable[other_alg(sending.head.copy_alg)]) begin
      plan[other_alg(sending.head.copy_alg)] = 1'b1;
    end else if (reachable[sending.head.copy_alg]) begin
      plan[sending.head.copy_alg] = 1'b1;
    end
  end

  // The domain registers can change between the two copies, so the head of
  // the second one is checked again and the copy skipped when it has no path
  assign out_free = !out_valid_q || inj_ready_i;
  assign start = send_valid && !active_q && plan != '0 && !local_dead_i;
  assign skip = active_q && flit_q == '0 && !reachable[copy_alg_q];
  assign drop_now = send_valid && !active_q && (plan == '0 || local_dead_i);
  assign load_alg = active_q ? copy_alg_q : (plan[AlgXy] ? AlgXy : AlgYx);
  assign load_second = active_q ? second_q : plan == 2'b11;
  assign load_flit = active_q ? flit_q : '0;
  assign load = (start || (active_q && !skip)) && out_free && credit_q != '0 && !local_dead_i;
  assign credit_in = inj_credit_i[0] && !debt_q;
  assign copy_end = load && load_flit == sending.rows;
  assign stage_done = (copy_end && !load_second) || skip || drop_now;

  ctrl_t next_ctrl;
  flit_t next_flit;

  always_comb begin
    next_ctrl = '0;
    next_ctrl.valid = 1'b1;
    next_ctrl.vc = VcRsp0;
    next_ctrl.alg = load_alg;
    next_ctrl.out_port = route[load_alg].port;
    next_ctrl.route_state = route[load_alg].state;
    next_ctrl.ftype = (sending.rows == '0) ? FlitHeadTail : FlitHead;
    next_flit.payload = sending.head;
    next_flit.check = ~sending.crc;
    if (load_flit != '0) begin
      next_ctrl = copy_ctrl_q;
      next_ctrl.ftype = (load_flit == sending.rows) ? FlitTail : FlitBody;
      next_flit.payload = sending.data[RowW'(load_flit-1'b1)];
      next_flit.check = '0;
    end
  end

  // FILL AND SEND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_full_q <= '0;
      fill_stage_q <= 1'b0;
      send_stage_q <= 1'b0;
      fill_busy_q <= 1'b0;
      fill_asked_q <= '0;
      fill_got_q <= '0;
      fill_pending_q <= 1'b0;
      fill_entry_q <= '0;
      active_q <= 1'b0;
      second_q <= 1'b0;
      copy_alg_q <= AlgXy;
      copy_ctrl_q <= '0;
      flit_q <= '0;
      out_q <= '0;
      out_valid_q <= 1'b0;
      credit_q <= CreditCountW'(VcDepth);
      debt_q <= 1'b0;
    end else begin
      // Fill
      fill_pending_q <= fill_read_o && fill_grant_i;
      if (fill_read_o && fill_grant_i && !fill_start) fill_asked_q <= fill_asked_q + 1'b1;
      if (fill_start) begin
        fill_entry_q <= front.entry;
        fill_asked_q <= RowCountW'(fill_read_o && fill_grant_i);
        fill_got_q   <= '0;
        if (front.rows == '0) begin
          stage_full_q[fill_stage_q] <= 1'b1;
          fill_stage_q <= !fill_stage_q;
        end else begin
          fill_busy_q <= 1'b1;
        end
      end else if (fill_busy_q && fill_pending_q) begin
        fill_got_q <= fill_got_q + 1'b1;
        if (fill_finish) begin
          fill_busy_q <= 1'b0;
          stage_full_q[fill_stage_q] <= 1'b1;
          fill_stage_q <= !fill_stage_q;
        end
      end

      // Send
      if (stage_done) begin
        stage_full_q[send_stage_q] <= 1'b0;
        send_stage_q <= !send_stage_q;
      end
      if (local_dead_i) begin
        // A dead router takes nothing, so the flit on offer gets its credit
        // back. It closes our open packet with a tail of its own, whose place
        // is given up here, and it returns a credit for every flit, that tail
        // included. A place given up without a credit left is owed.
        active_q <= 1'b0;
        flit_q <= '0;
        out_valid_q <= 1'b0;
        if (in_packet_q && credit_q == '0 && !out_valid_q && !credit_in) begin
          debt_q <= 1'b1;
        end else begin
          debt_q <= debt_q && !inj_credit_i[0];
          credit_q <= credit_q + CreditCountW'(out_valid_q) + CreditCountW'(credit_in)
              - CreditCountW'(in_packet_q);
        end
      end else begin
        credit_q <= credit_q - CreditCountW'(load) + CreditCountW'(credit_in);
        debt_q <= debt_q && !inj_credit_i[0];
        if (load) begin
          out_q.ctrl  <= next_ctrl;
          out_q.flit  <= next_flit;
          out_valid_q <= 1'b1;
        end else if (inj_ready_i) begin
          out_valid_q <= 1'b0;
        end
        if (skip) begin
          active_q <= 1'b0;
        end else if (load) begin
          if (load_flit == '0) copy_ctrl_q <= next_ctrl;
          if (copy_end) begin
            active_q <= load_second;
            copy_alg_q <= AlgYx;
            second_q <= 1'b0;
            flit_q <= '0;
          end else begin
            active_q <= 1'b1;
            copy_alg_q <= load_alg;
            second_q <= load_second;
            flit_q <= load_flit + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_start) begin
      stage_q[fill_stage_q].head <= front.head;
      stage_q[fill_stage_q].dual <= front.dual;
      stage_q[fill_stage_q].rows <= front.rows;
      stage_q[fill_stage_q].crc  <= crc_head;
    end else if (fill_busy_q && fill_pending_q) begin
      stage_q[fill_stage_q].data[RowW'(fill_got_q)] <= fill_data_i;
      stage_q[fill_stage_q].crc <= crc_row;
    end
  end

  always_comb begin
    inj_o = out_q;
    inj_o.ctrl.valid = out_valid_q;
  end

  // A flit on offer in a live cycle is taken by the router
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (local_dead_i) begin
      in_packet_q <= 1'b0;
    end else if (out_valid_q && inj_ready_i) begin
      in_packet_q <= !is_tail(out_q.ctrl.ftype);
    end
  end

  assign drop_o = drop_now || skip;
  assign drop_seq_o = sending.head.seq;
  assign drop_addr_o = sending.head.addr;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push_i |-> rsp_room_o);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditCountW'(VcDepth));
  a_credit_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> credit_q != '0);
  a_no_credit_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inj_credit_i[0] |-> int'(credit_q) + int'(out_valid_q) < VcDepth);
  a_debt_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) debt_q |-> credit_q == '0 && !out_valid_q);
  a_response_vc_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !inj_credit_i[1]);
  a_hold_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || local_dead_i)
    out_valid_q && !inj_ready_i |=> out_valid_q && $stable(out_q));
  a_head_reachable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && load_flit == '0 |-> reachable[load_alg]);
  a_second_is_yx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_second |-> load_alg == AlgXy);
  a_fill_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_start |-> front.rows <= RowCountW'(MaxDataFlits));
  // An unknown byte would turn the CRC and the next router's link code unknown
  a_flit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_o.ctrl.valid |-> !$isunknown(inj_o));
  a_fill_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_pending_q |-> fill_busy_q);
  // verilog_format: on
`endif

endmodule
