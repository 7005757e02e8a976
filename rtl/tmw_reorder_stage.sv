// Staging buffer of one response VC with the CRC check of every packet as it arrives.
module tmw_reorder_stage
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter int unsigned Depth = VcDepth + 1 + MaxDataFlits  // a whole packet beyond the VC depth
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 cut_i,           // the local router is dead

  input  logic                 push_i,
  // Routing fields mean nothing once a packet is ejected
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctrl_t                push_ctrl_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  flit_t                push_flit_i,

  // Front of the buffer
  output logic                 front_valid_o,
  output logic [PayloadW-1:0]   front_data_o,
  output logic                 front_head_o,
  output logic                 front_tail_o,
  output logic                 packet_ready_o,  // the front is a head and its whole packet is here
  output logic                 packet_good_o,   // CRC checks and no flit was poisoned
  output logic                 packet_ejected_o, // ejected on the way, no route
  output logic [RowCountW-1:0] packet_flits_o,  // data flits behind the head
  input  logic                 pop_i,
  input  logic                 packet_pop_i,    // with the head's pop
  output logic                 credit_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CreditCountW = $clog2(VcDepth + 1);

  typedef struct packed {
    logic                 good;
    logic                 ejected;
    logic [RowCountW-1:0] flits;
  } verdict_t;

  // FLIT BUFFER
  logic  [Depth-1:0][PayloadW-1:0] data_q;
  logic  [Depth-1:0]       head_q;
  logic  [Depth-1:0]       tail_q;
  logic  [PtrW-1:0]        rd_ptr_q;
  logic  [PtrW-1:0]        wr_ptr_q;
  logic  [PtrW:0]          count_q;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PtrW-1:0] retreat(logic [PtrW-1:0] ptr);
    return (ptr == '0) ? PtrW'(Depth - 1) : ptr - 1'b1;
  endfunction

  logic close_old;  // the open packet ends at the flit last stored
  logic orphan;     // a flit outside a packet, dropped as it arrives
  logic store;

  assign store = push_i && !orphan;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (store) wr_ptr_q <= advance(wr_ptr_q);
      if (pop_i) rd_ptr_q <= advance(rd_ptr_q);
      count_q <= count_q + (PtrW + 1)'(store) - (PtrW + 1)'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      data_q[wr_ptr_q] <= push_flit_i.payload;
      head_q[wr_ptr_q] <= is_head(push_ctrl_i.ftype);
      tail_q[wr_ptr_q] <= is_tail(push_ctrl_i.ftype);
    end
    if (close_old) tail_q[retreat(wr_ptr_q)] <= 1'b1;
  end

  // Read muxes over the used entries only, the depth is no power of two
  always_comb begin
    front_data_o = '0;
    front_head_o = 1'b0;
    front_tail_o = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (rd_ptr_q == PtrW'(i)) begin
        front_data_o = data_q[i];
        front_head_o = head_q[i];
        front_tail_o = tail_q[i];
      end
    end
  end

  assign front_valid_o = count_q != '0;

  // CREDITS
  // The router may send VcDepth flits beyond the ones it holds credits for. A
  // credit goes back as soon as the buffer keeps room for all of them, so a
  // whole packet waits for its check while the next one streams in. The pulse
  // leaves from a flop, one cycle later.
  logic [CreditCountW-1:0] owed_q;   // flits taken and not yet credited
  logic [PtrW:0]           count_next;
  logic [CreditCountW-1:0] owed_now;
  logic                    credit;

  assign count_next = count_q + (PtrW + 1)'(store) - (PtrW + 1)'(pop_i);
  assign owed_now = owed_q + CreditCountW'(push_i);
  assign credit = owed_now != '0
      && 32'(count_next) + VcDepth + 1 <= Depth + 32'(owed_now);

  logic credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      credit_q <= 1'b0;
    end else begin
      owed_q <= owed_now - CreditCountW'(credit);
      credit_q <= credit;
    end
  end

  assign credit_o = credit_q;

  // CRC ON ARRIVAL
  logic [31:0]          crc_q;
  logic [CheckW-1:0]    check_q;
  logic                 poison_q;
  logic                 ejected_q;
  logic [RowCountW-1:0] flits_q;
  logic                 in_packet_q;
  logic [31:0]          crc_in;
  logic [31:0]          crc_next;
  logic                 arrive_head;
  logic                 arrive_tail;
  logic                 overlong;
  logic [CheckW-1:0]    check_now;
  logic                 poison_now;
  verdict_t             verdict_in;
  verdict_t             verdict_closed;
  logic                 close_cut;

  assign arrive_head = push_i && is_head(push_ctrl_i.ftype);
  assign orphan = push_i && !arrive_head && !in_packet_q;
  assign arrive_tail = push_i && is_tail(push_ctrl_i.ftype) && !orphan;
  assign crc_in = arrive_head ? 32'hFFFF_FFFF : crc_q;
  assign check_now = arrive_head ? push_flit_i.check : check_q;
  assign poison_now = push_ctrl_i.poison || (!arrive_head && poison_q);
  assign overlong = !arrive_head && flits_q == RowCountW'(MaxDataFlits);

  // CUT PACKETS
  // A packet still open when the local router dies has lost its tail, since
  // a dead router drives no flit on its local output. It is closed as bad at
  // the flit last stored. The first cycle of the dead flag can still bring a
  // flit, so the close waits for a cycle without a push. A head that finds
  // its VC's packet open closes that packet the same way, so two copies can
  // never share one verdict. The rest of a cut packet that the router still
  // holds arrives after the revival outside a packet, and it is dropped as it
  // arrives.
  assign close_cut = cut_i && in_packet_q && !push_i;
  assign close_old = close_cut || (arrive_head && in_packet_q);

  tmw_crc32 #(
    .Bytes(PayloadW / 8)
  ) u_crc (
    .crc_i (crc_in),
    .data_i(push_flit_i.payload),
    .crc_o (crc_next)
  );

  // A packet longer than four data flits can only come from a fault. It keeps
  // counting at four and is marked bad.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
      check_q <= '0;
      poison_q <= 1'b0;
      ejected_q <= 1'b0;
      flits_q <= '0;
      in_packet_q <= 1'b0;
    end else if (close_cut) begin
      in_packet_q <= 1'b0;
    end else if (push_i && !orphan) begin
      crc_q <= crc_next;
      check_q <= check_now;
      poison_q <= poison_now || overlong;
      in_packet_q <= !is_tail(push_ctrl_i.ftype);
      if (arrive_head) begin
        ejected_q <= push_ctrl_i.unreachable;
        flits_q <= '0;
      end else if (!overlong) begin
        flits_q <= flits_q + 1'b1;
      end
    end
  end

  always_comb begin
    verdict_in.good = ~crc_next == check_now && !poison_now && !overlong;
    verdict_in.ejected = arrive_head ? push_ctrl_i.unreachable : ejected_q;
    verdict_in.flits = arrive_head ? '0 : (overlong ? flits_q : flits_q + 1'b1);
    verdict_closed.good = 1'b0;
    verdict_closed.ejected = ejected_q;
    verdict_closed.flits = flits_q;
  end

  // VERDICT QUEUE
  // A closed packet and a single-flit packet behind it take two entries in one cycle
  verdict_t [Depth-1:0] verdict_q;
  logic [PtrW-1:0]      verdict_rd_q;
  logic [PtrW-1:0]      verdict_wr_q;
  logic [PtrW:0]        verdict_count_q;
  logic [PtrW-1:0]      verdict_wr_next_q;  // the entry after verdict_wr_q
  logic [PtrW-1:0]      verdict_wr_tail;

  assign verdict_wr_tail = close_old ? verdict_wr_next_q : verdict_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_rd_q <= '0;
      verdict_wr_q <= '0;
      verdict_wr_next_q <= PtrW'(1);
      verdict_count_q <= '0;
    end else begin
      if (arrive_tail && close_old) begin
        verdict_wr_q <= advance(verdict_wr_next_q);
        verdict_wr_next_q <= advance(advance(verdict_wr_next_q));
      end else if (arrive_tail || close_old) begin
        verdict_wr_q <= verdict_wr_next_q;
        verdict_wr_next_q <= advance(verdict_wr_next_q);
      end
      if (packet_pop_i) verdict_rd_q <= advance(verdict_rd_q);
      verdict_count_q <= verdict_count_q + (PtrW + 1)'(arrive_tail) + (PtrW + 1)'(close_old)
          - (PtrW + 1)'(packet_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_old) verdict_q[verdict_wr_q] <= verdict_closed;
    if (arrive_tail) verdict_q[verdict_wr_tail] <= verdict_in;
  end

  assign packet_ready_o = front_valid_o && front_head_o && verdict_count_q != '0;

  verdict_t verdict_front;

  always_comb begin
    verdict_front = '0;
    for (int i = 0; i < Depth; i++) begin
      if (verdict_rd_q == PtrW'(i)) verdict_front = verdict_q[i];
    end
  end

  assign packet_good_o = verdict_front.good;
  assign packet_ejected_o = verdict_front.ejected;
  assign packet_flits_o = verdict_front.flits;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_ptr_q) < Depth && 32'(wr_ptr_q) < Depth && 32'(verdict_rd_q) < Depth && 32'(verdict_wr_q) < Depth);
  a_room_for_credited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + VcDepth <= Depth + 32'(owed_q));
  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= CreditCountW'(VcDepth));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store |-> count_q != (PtrW + 1)'(Depth) || pop_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> front_valid_o);
  a_packet_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) packet_pop_i |-> pop_i && packet_ready_o);
  a_verdict_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_wr_next_q == advance(verdict_wr_q));
  a_verdicts_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_count_q <= count_q);
  // Flits outside a packet come only between a kill and the next head
  logic after_cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) after_cut_q <= 1'b0;
    else if (cut_i) after_cut_q <= 1'b1;
    else if (arrive_head) after_cut_q <= 1'b0;
  end

  a_orphan_after_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni) orphan |-> after_cut_q || cut_i);
  a_cut_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_i && !push_i |=> !in_packet_q);
`endif

endmodule
