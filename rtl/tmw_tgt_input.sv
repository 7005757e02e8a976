// Request buffers of the two request VCs, with the packet CRC checked as the flits arrive.
module tmw_tgt_input
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
#(
  parameter int unsigned Depth = VcDepth
) (
  input logic clk_i,
  input logic rst_ni,
  input logic flush_i, // local router dead

  input  flit_bus_t                 ej_i,
  output logic      [NumReqVcs-1:0] ej_credit_o,

  // Complete packets at the front of the buffers, from registers alone
  output logic     [NumReqVcs-1:0] front_valid_o,
  output req_pkt_t [NumReqVcs-1:0] front_o,

  // Single-flit packet arriving at an empty buffer, offered in its arrival cycle
  output logic                     single_valid_o,
  output logic                     single_vc_o,
  output req_pkt_t                 single_o,

  // Taken: the front packet of the VC, or the single packet when the VC has none
  input logic [NumReqVcs-1:0] take_i,

  output logic [NumReqVcs-1:0] discard_o  // flit or packet thrown away here, per VC
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned FlitsW = $clog2(MaxDataFlits + 2);

  if (Depth < MaxDataFlits + 1) begin : g_bad_depth
    $error("a request VC buffer must hold a whole write packet");
  end

  typedef struct packed {
    logic              complete;
    pkt_status_e       status;
    alg_e              alg;
    logic              unreachable;
    logic [FlitsW-1:0] flits;        // data flits stored behind the head
  } meta_t;

  function automatic logic [PtrW-1:0] wrap_add(logic [PtrW-1:0] ptr, int unsigned n);
    int unsigned sum;
    sum = int'(ptr) + n;
    if (sum >= Depth) sum -= Depth;
    return PtrW'(sum);
  endfunction

  // ARRIVING FLIT
  logic                  request;
  logic                  arrive;
  logic                  arrive_vc;
  logic                  arrive_head;
  logic                  arrive_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                 arrive_hdr;  // the piece fields and the opcode are read here
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [         31:0] crc_head;
  logic  [         31:0] crc_data;
  logic  [         31:0] crc_prev;
  logic                  head_shape_ok;
  logic  [RowCountW-1:0] head_rows;
  logic                  single_good;

  assign request = ej_i.ctrl.valid && (ej_i.ctrl.vc == VcReq0 || ej_i.ctrl.vc == VcReq1);
  assign arrive = request && !flush_i;
  assign arrive_vc = ej_i.ctrl.vc == VcReq1;
  assign arrive_head = ej_i.ctrl.ftype == FlitHead || ej_i.ctrl.ftype == FlitHeadTail;
  assign arrive_tail = ej_i.ctrl.ftype == FlitTail || ej_i.ctrl.ftype == FlitHeadTail;
  assign arrive_hdr = head_t'(ej_i.flit.payload);

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_crc_head (
    .crc_i (32'hFFFF_FFFF),
    .data_i(ej_i.flit.payload),
    .crc_o (crc_head)
  );

  tmw_crc32 #(
    .Bytes((PayloadW + StrbW) / 8)
  ) u_crc_data (
    .crc_i (crc_prev),
    .data_i({ej_i.flit.check[StrbW-1:0], ej_i.flit.payload}),
    .crc_o (crc_data)
  );

  // A sync carries no piece
  assign head_shape_ok = arrive_hdr.opcode == OpSync || piece_legal(
      arrive_hdr.addr[OffsetW-1:0], arrive_hdr.len, arrive_hdr.size, arrive_hdr.burst
  );
  assign head_rows = (arrive_hdr.opcode == OpWrite) ? piece_rows(
      arrive_hdr.addr[OffsetW-1:0], arrive_hdr.len, arrive_hdr.size, arrive_hdr.burst
  ) : '0;
  // A legal write piece always has a data flit, so the opcode alone tells a
  // packet that must end at its head
  assign single_good = !ej_i.ctrl.poison && ~crc_head == ej_i.flit.check && head_shape_ok
      && arrive_hdr.opcode != OpWrite;

  // PER VC
  logic [NumReqVcs-1:0][31:0] crc_vc;
  logic [NumReqVcs-1:0]       vc_discard;
  logic [NumReqVcs-1:0]       bypass_vc;

  assign crc_prev = crc_vc[arrive_vc];

  for (genvar v = 0; v < NumReqVcs; v++) begin : g_vc
    flit_t       [    Depth-1:0] flit_q;
    meta_t       [    Depth-1:0] meta_q;
    logic        [     PtrW-1:0] rd_ptr_q;
    logic        [    Depth-1:0] rd_hot_q;  // rd_ptr_q one-hot
    logic        [     PtrW-1:0] wr_ptr_q;
    logic        [   CountW-1:0] count_q;
    logic        [   CountW-1:0] owed_q;  // freed slots not yet returned as credits
    logic        [         31:0] crc_q;

    // Packet being received
    logic                        open_q;
    logic                        drop_rest_q;  // rest of an overlong packet
    logic        [     PtrW-1:0] head_ptr_q;
    logic        [   CheckW-1:0] check_q;
    logic        [RowCountW-1:0] rows_q;
    logic                        shape_ok_q;
    logic                        head_poison_q;
    logic                        data_poison_q;
    logic        [   FlitsW-1:0] flits_q;

    logic                        here;
    logic                        bypass;
    logic                        store;
    logic                        push;
    logic                        drop;
    logic                        close;
    logic                        close_old;
    logic                        overlong;
    logic                        data_poison;
    logic        [   FlitsW-1:0] flits_now;
    pkt_status_e                 close_status;
    logic        [   CountW-1:0] popped;
    logic        [   CountW-1:0] front_size;  // flits of the front packet
    logic        [   CountW-1:0] count_kept;  // the count without a take
    logic        [   CountW-1:0] owed_kept;
    logic        [     PtrW-1:0] rd_ptr_next;
    logic                        credit;
    meta_t                       front;

    assign here = arrive && arrive_vc == 1'(v);
    assign crc_vc[v] = crc_q;

    // A single-flit packet that finds the buffer empty goes to the filter in
    // its arrival cycle, which keeps a read at one cycle from head to AR.
    assign bypass = here && arrive_head && arrive_tail && count_q == '0 && !open_q;

    // Data flits outside a packet, and the rest of an overlong one, are dropped
    // Every flit that is kept is written into the slot at the write pointer.
    // A bypassed packet that the filter takes leaves its slot uncounted,
    // which keeps the take off the slot enables.
    assign drop = here && !arrive_head && (drop_rest_q || !open_q);
    assign store = here && !drop;
    assign push = store && !(bypass && take_i[v]);

    assign flits_now = flits_q + 1'b1;
    assign overlong = here && !arrive_head && open_q && flits_q == FlitsW'(MaxDataFlits);
    assign data_poison = data_poison_q || ej_i.ctrl.poison;
    assign close = here && !arrive_head && open_q && (arrive_tail || overlong);
    assign close_old = here && arrive_head && open_q;

    always_comb begin
      if (head_poison_q || !shape_ok_q || overlong) begin
        close_status = PktBad;
      end else if (data_poison) begin
        close_status = PktPoisoned;
      end else if (~crc_data == check_q && flits_now == FlitsW'(rows_q)) begin
        close_status = PktGood;
      end else begin
        close_status = PktBad;
      end
    end

    // FRONT PACKET
    // A one-hot copy of the read pointer selects the slots, so the front
    // header that the filter classifies passes no pointer decode.
    flit_t                         front_head;
    data_flit_t [MaxDataFlits-1:0] front_data;

    always_comb begin
      front = '0;
      front_head = '0;
      front_data = '0;
      for (int i = 0; i < Depth; i++) begin
        if (rd_hot_q[i]) begin
          front |= meta_q[i];
          front_head |= flit_q[i];
          for (int k = 0; k < MaxDataFlits; k++) begin
            front_data[k].strb |= flit_q[(i+k+1)%Depth].check[StrbW-1:0];
            front_data[k].data |= flit_q[(i+k+1)%Depth].payload;
          end
        end
      end
    end

    always_comb begin
      front_o[v].head = front_head;
      front_o[v].alg = front.alg;
      front_o[v].unreachable = front.unreachable;
      front_o[v].status = front.status;
      front_o[v].data = front_data;
    end

    assign front_valid_o[v] = count_q != '0 && front.complete;
    assign bypass_vc[v] = bypass;

    // The take is the last input of the pointer and count updates
    assign front_size = CountW'(front.flits) + 1'b1;
    assign popped = (!take_i[v] || bypass) ? '0 : front_size;
    assign count_kept = count_q + CountW'(store);
    assign rd_ptr_next = wrap_add(rd_ptr_q, int'(front_size));

    // BUFFER
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
        rd_hot_q <= Depth'(1);
        wr_ptr_q <= '0;
        count_q <= '0;
        open_q <= 1'b0;
        drop_rest_q <= 1'b0;
        head_ptr_q <= '0;
        check_q <= '0;
        rows_q <= '0;
        shape_ok_q <= 1'b0;
        head_poison_q <= 1'b0;
        data_poison_q <= 1'b0;
        flits_q <= '0;
        crc_q <= '0;
        meta_q <= '0;
      end else if (flush_i) begin
        rd_ptr_q <= '0;
        rd_hot_q <= Depth'(1);
        wr_ptr_q <= '0;
        count_q <= '0;
        open_q <= 1'b0;
        drop_rest_q <= 1'b0;
        meta_q <= '0;
      end else begin
        if (push) wr_ptr_q <= wrap_add(wr_ptr_q, 1);
        if (take_i[v] && !bypass) begin
          rd_ptr_q <= rd_ptr_next;
          rd_hot_q <= Depth'(1) << rd_ptr_next;
        end
        if (!take_i[v]) count_q <= count_kept;
        else if (!bypass) count_q <= count_kept - front_size;

        if (here && arrive_head) begin
          drop_rest_q <= 1'b0;
          if (close_old) begin
            meta_q[head_ptr_q].complete <= 1'b1;
            meta_q[head_ptr_q].status <= PktBad;
            meta_q[head_ptr_q].flits <= flits_q;
          end
          if (store) begin
            meta_q[wr_ptr_q].alg <= ej_i.ctrl.alg;
            meta_q[wr_ptr_q].unreachable <= ej_i.ctrl.unreachable;
            meta_q[wr_ptr_q].complete <= arrive_tail;
            meta_q[wr_ptr_q].status <= single_good ? PktGood : PktBad;
            meta_q[wr_ptr_q].flits <= '0;
          end
          open_q <= !arrive_tail;
          head_ptr_q <= wr_ptr_q;
          crc_q <= crc_head;
          check_q <= ej_i.flit.check;
          rows_q <= head_rows;
          shape_ok_q <= head_shape_ok;
          head_poison_q <= ej_i.ctrl.poison;
          data_poison_q <= 1'b0;
          flits_q <= '0;
        end else if (here && !drop) begin
          crc_q <= crc_data;
          data_poison_q <= data_poison;
          flits_q <= flits_now;
          if (close) begin
            open_q <= 1'b0;
            drop_rest_q <= !arrive_tail;
            meta_q[head_ptr_q].complete <= 1'b1;
            meta_q[head_ptr_q].status <= close_status;
            meta_q[head_ptr_q].flits <= flits_now;
          end
        end else if (here && drop && arrive_tail) begin
          drop_rest_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (store) flit_q[wr_ptr_q] <= ej_i.flit;
    end

    // CREDITS
    // Freed slots are returned one a cycle from a register, so a packet taken
    // in one piece pays its credits back over the following cycles. The
    // router counts its credits through a kill, so the slots that a flush
    // empties and a flit that arrives during it are owed as well.
    logic lost;  // a flit of this VC that arrives while the buffer is flushed

    assign lost = flush_i && request && arrive_vc == 1'(v);
    assign credit = owed_q != '0;
    assign ej_credit_o[v] = credit;
    assign owed_kept = owed_q + CountW'(drop) - CountW'(credit);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q <= '0;
      end else if (flush_i) begin
        owed_q <= owed_q - CountW'(credit) + count_q + CountW'(lost);
      end else begin
        if (!take_i[v]) owed_q <= owed_kept;
        else if (bypass) owed_q <= owed_kept + 1'b1;
        else owed_q <= owed_kept + front_size;
      end
    end

    // Orphan flits and buffers lost to a dead router; bad packets are counted by the filter
    assign vc_discard[v] = (drop && !drop_rest_q) || (flush_i && (count_q != '0 || open_q));

    // ASSERTIONS
`ifndef SYNTHESIS
    // verilog_format: off
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      push |-> count_q != CountW'(Depth) || popped != '0);
    a_take_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      take_i[v] |-> front_valid_o[v] || bypass);
    a_pop_within :
    assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) popped <= count_q);
    a_read_one_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_hot_q == Depth'(1) << rd_ptr_q);
    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(owed_q) + int'(count_q) + int'(lost) <= Depth);
    // verilog_format: on
`endif
  end

  assign discard_o = vc_discard;

  // SINGLE-FLIT PACKET
  assign single_valid_o = |bypass_vc;
  assign single_vc_o = arrive_vc;

  always_comb begin
    single_o = '0;
    single_o.head = ej_i.flit;
    single_o.alg = ej_i.ctrl.alg;
    single_o.unreachable = ej_i.ctrl.unreachable;
    single_o.status = single_good ? PktGood : PktBad;
  end

endmodule
