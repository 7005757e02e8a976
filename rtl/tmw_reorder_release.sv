// Per-ID slot lists and the release of finished slots onto the AXI R and B channels in ID order.
module tmw_reorder_release
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter int unsigned RFifoDepth = 3,
  parameter int unsigned BFifoDepth = 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,        // endpoint in reset: results are dropped

  // Appends in allocation order. The offered read's release data is written
  // into the free slot it would take every cycle, taken or not.
  input  logic                       rd_offer_i,
  input  logic                       rd_append_i,
  input  logic [SlotW-1:0]           rd_append_slot_i,
  input  release_info_t              rd_append_info_i,
  input  logic                       wr_append_i,
  input  logic [SlotW-1:0]           wr_append_slot_i,
  input  release_info_t              wr_append_info_i,

  // Slot results
  input  logic [NumSlots-1:0]        done_i,
  input  logic [NumSlots-1:0][1:0]   resp_i,
  input  logic [NumSlots-1:0]        filling_i,
  input  logic [NumSlots-1:0]        data_valid_i,
  input  logic                       sender_busy_i,
  input  logic [SlotW-1:0]           sender_slot_i,

  output logic                       rd_release_o,
  output logic [SlotW-1:0]           rd_release_slot_o,
  output logic                       wr_release_o,
  output logic [SlotW-1:0]           wr_release_slot_o,

  // Response RAM read port
  output logic                       ram_read_o,
  output logic [RamAddrW-1:0]        ram_addr_o,
  input  logic [PayloadW-1:0]        ram_data_i,

  // AXI
  output tmw_axi_pkg::ini128_r_t     r_o,
  output logic                       r_valid_o,
  input  logic                       r_ready_i,
  output tmw_axi_pkg::ini128_b_t     b_o,
  output logic                       b_valid_o,
  input  logic                       b_ready_i
);

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned RPtrW = $clog2(RFifoDepth);
  localparam int unsigned BPtrW = $clog2(BFifoDepth);

  // SLOT LISTS
  release_info_t [NumSlots-1:0]          info_q;
  logic          [NumSlots-1:0][SlotW-1:0] next_q;
  logic          [NumIds-1:0][SlotW-1:0] rd_head_q;
  logic          [NumIds-1:0][SlotW-1:0] rd_tail_q;
  logic          [NumIds-1:0]            rd_busy_q;     // list not empty
  logic          [NumIds-1:0][SlotW-1:0] wr_head_q;
  logic          [NumIds-1:0][SlotW-1:0] wr_tail_q;
  logic          [NumIds-1:0]            wr_busy_q;
  logic                                  rd_pop;
  logic          [IdW-1:0]               rd_pop_id;
  logic                                  wr_pop;
  logic          [IdW-1:0]               wr_pop_id;
  logic          [IdW-1:0]               rd_append_id;
  logic          [IdW-1:0]               wr_append_id;

  assign wr_append_id = wr_append_info_i.axi_id;

  // The offered read's release data is written a cycle later, which nothing
  // reads before the slot's release. A write append to the same free slot in
  // the cycle after the offer comes after it and wins. A write append in the
  // cycle of the offer never takes the offered slot, because the slot table
  // keeps the last free slot for a waiting read. The read's append to its ID
  // list follows a cycle late too, so the late decision to send the read only
  // reaches a register here.
  logic             offer_q;
  logic             append_q;
  logic [SlotW-1:0] offer_slot_q;
  release_info_t    offer_info_q;
  logic             rd_append;
  logic [SlotW-1:0] rd_append_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      append_q <= 1'b0;
    end else begin
      offer_q <= rd_offer_i;
      append_q <= rd_append_i;
    end
  end

  assign rd_append = append_q;
  assign rd_append_slot = offer_slot_q;
  assign rd_append_id = offer_info_q.axi_id;

  always_ff @(posedge clk_i) begin
    if (rd_offer_i) begin
      offer_slot_q <= rd_append_slot_i;
      offer_info_q <= rd_append_info_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_q) info_q[offer_slot_q] <= offer_info_q;
    if (rd_append && rd_busy_q[rd_append_id]) next_q[rd_tail_q[rd_append_id]] <= rd_append_slot;
    if (wr_append_i) begin
      info_q[wr_append_slot_i] <= wr_append_info_i;
      if (wr_busy_q[wr_append_id]) next_q[wr_tail_q[wr_append_id]] <= wr_append_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_head_q <= '0;
      rd_tail_q <= '0;
      rd_busy_q <= '0;
      wr_head_q <= '0;
      wr_tail_q <= '0;
      wr_busy_q <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        logic rd_single;
        logic wr_single;
        rd_single = rd_head_q[i] == rd_tail_q[i];
        wr_single = wr_head_q[i] == wr_tail_q[i];

        // Read lists
        if (rd_pop && rd_pop_id == IdW'(i)) begin
          if (rd_single) begin
            rd_busy_q[i] <= rd_append && rd_append_id == IdW'(i);
            rd_head_q[i] <= rd_append_slot;
          end else begin
            rd_head_q[i] <= next_q[rd_head_q[i]];
          end
        end else if (rd_append && rd_append_id == IdW'(i) && !rd_busy_q[i]) begin
          rd_busy_q[i] <= 1'b1;
          rd_head_q[i] <= rd_append_slot;
        end
        if (rd_append && rd_append_id == IdW'(i)) rd_tail_q[i] <= rd_append_slot;

        // Write lists
        if (wr_pop && wr_pop_id == IdW'(i)) begin
          if (wr_single) begin
            wr_busy_q[i] <= wr_append_i && wr_append_id == IdW'(i);
            wr_head_q[i] <= wr_append_slot_i;
          end else begin
            wr_head_q[i] <= next_q[wr_head_q[i]];
          end
        end else if (wr_append_i && wr_append_id == IdW'(i) && !wr_busy_q[i]) begin
          wr_busy_q[i] <= 1'b1;
          wr_head_q[i] <= wr_append_slot_i;
        end
        if (wr_append_i && wr_append_id == IdW'(i)) wr_tail_q[i] <= wr_append_slot_i;
      end
    end
  end

  // READ RELEASE
  // A burst keeps the R channel while its next piece is ready. When that piece
  // is still outstanding, another ID takes R at the piece boundary. Holding R
  // instead would deadlock: the missing piece may wait for a slot or for span
  // room that only a finished read of another ID can free.
  typedef enum logic {
    RdIdle   = 1'b0,
    RdStream = 1'b1
  } rd_state_e;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic [1:0]     resp;
    logic           last;
    logic           zero;
    logic           drop;   // released while the endpoint was in reset
  } beat_meta_t;

  typedef struct packed {
    tmw_axi_pkg::ini128_r_t beat;
    logic                   drop;
  } r_entry_t;

  typedef struct packed {
    tmw_axi_pkg::ini128_b_t rsp;
    logic                   drop;
  } b_entry_t;

  rd_state_e          rd_state_q;
  logic [IdW-1:0]     rd_id_q;
  logic [SlotW-1:0]   rd_slot_q;
  /* verilator lint_off UNUSEDSIGNAL */
  release_info_t      rd_info_q;  // the ID is kept in rd_id_q
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0]         rd_beat_q;
  logic [OffsetW-1:0] rd_offset_q;
  logic [1:0]         rd_resp_q;
  logic               rd_data_q;
  logic [IdW-1:0]     rd_last_id_q;
  logic [NumIds-1:0]  rd_ready;
  logic [NumIds-1:0]  rd_cand;
  logic [NumIds-1:0]  rd_after_last;  // IDs above the last one picked
  logic [NumIds-1:0]  rd_pick_one;    // one-hot pick
  logic [IdW-1:0]     rd_pick;
  logic [SlotW-1:0]   rd_pick_slot;
  release_info_t      rd_pick_info;
  logic [1:0]         rd_pick_resp;
  logic               rd_pick_data;
  release_info_t [NumIds-1:0] rd_head_info_q;  // release data of each list's head slot
  logic [NumIds-1:0][1:0]     rd_head_resp;
  logic [NumIds-1:0]          rd_head_data;
  release_info_t      rd_load_info;
  logic [1:0]         rd_load_resp;
  logic               rd_load_data;
  logic               rd_pick_valid;
  logic               rd_more;
  logic [SlotW-1:0]   rd_next_slot;
  logic [SlotW-1:0]   rd_next_q;       // the link of the stream's slot
  logic [NumIds-1:0][SlotW-1:0] rd_head_next;  // the link of each list's head
  logic [NumIds-1:0]  rd_head_linked;  // an append links the head of the list at this edge
  logic [SlotW-1:0]   rd_pick_next;
  logic               rd_pick_linked;
  logic               rd_cont_linked;  // an append links the slot behind the stream's
  logic               rd_slot_linked;  // an append links the stream's slot
  logic [SlotW-1:0]   rd_load_next;
  logic               rd_next_ready;
  logic               rd_cont;
  logic               rd_new;
  logic               rd_load;
  logic [IdW-1:0]     rd_load_id;
  logic [SlotW-1:0]   rd_load_slot;
  logic               rd_emit;
  logic               rd_space;
  logic [OffsetW-1:0] rd_step_mask;
  logic [RowW-1:0]    rd_row;
  logic               rd_piece_end;

  // Round robin from the ID after the last one picked. The pick is one-hot,
  // the lowest ready ID above the last one or else the lowest ready ID, and
  // it selects the head slot and its release data by an AND-OR, because they
  // are loaded in the same cycle. Each list keeps its head's release data in
  // a register, and the result and data flags of every head are selected
  // beside the pick, so no select of the picked slot follows the pick.
  // Each bit looks at all lower bits at once, which gives a tree instead of a
  // chain through the IDs.
  function automatic logic [NumIds-1:0] lowest_one(logic [NumIds-1:0] ids);
    logic [NumIds-1:0] lowest;
    for (int i = 0; i < NumIds; i++) lowest[i] = ids[i] && (ids & NumIds'((1 << i) - 1)) == '0;
    return lowest;
  endfunction

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      rd_ready[i] = rd_busy_q[i] && done_i[rd_head_q[i]] && !filling_i[rd_head_q[i]]
          && !(offer_q && offer_slot_q == rd_head_q[i]);
      rd_cand[i] = rd_ready[i] && !(rd_state_q == RdStream && IdW'(i) == rd_id_q);
      rd_after_last[i] = IdW'(i) > rd_last_id_q;
    end
    rd_pick_one = (|(rd_cand & rd_after_last)) ? lowest_one(rd_cand & rd_after_last) : lowest_one(rd_cand);
    rd_pick_valid = |rd_cand;
    rd_pick = '0;
    rd_pick_slot = '0;
    rd_pick_info = '0;
    rd_pick_resp = '0;
    rd_pick_data = 1'b0;
    rd_pick_next = '0;
    rd_pick_linked = 1'b0;
    for (int i = 0; i < NumIds; i++) begin
      rd_head_resp[i] = resp_i[rd_head_q[i]];
      rd_head_data[i] = data_valid_i[rd_head_q[i]];
      rd_head_next[i] = next_q[rd_head_q[i]];
      rd_head_linked[i] = rd_append && rd_append_id == IdW'(i) && rd_busy_q[i]
          && rd_head_q[i] == rd_tail_q[i];
      if (rd_pick_one[i]) begin
        rd_pick |= IdW'(i);
        rd_pick_slot |= rd_head_q[i];
        rd_pick_info |= rd_head_info_q[i];
        rd_pick_resp |= rd_head_resp[i];
        rd_pick_data |= rd_head_data[i];
        rd_pick_next |= rd_head_next[i];
        rd_pick_linked |= rd_head_linked[i];
      end
    end
  end

  // The next piece loads in the cycle the last beat of the current one leaves.
  // The link of the stream's slot is kept in a register, loaded with the link
  // of the slot that a stream takes, or with the append that links that slot
  // at the same edge, so a continuing stream reads no link in its load.
  assign rd_more = rd_tail_q[rd_id_q] != rd_slot_q;
  assign rd_next_slot = rd_next_q;
  assign rd_cont_linked = rd_append && rd_append_id == rd_id_q && rd_tail_q[rd_id_q] == rd_next_q;
  assign rd_slot_linked = rd_append && rd_append_id == rd_id_q && rd_busy_q[rd_id_q]
      && rd_tail_q[rd_id_q] == rd_slot_q;
  assign rd_load_next = rd_cont ? (rd_cont_linked ? rd_append_slot : next_q[rd_next_q])
      : (rd_pick_linked ? rd_append_slot : rd_pick_next);
  assign rd_next_ready = rd_more && done_i[rd_next_slot] && !filling_i[rd_next_slot]
      && !(offer_q && offer_slot_q == rd_next_slot);
  assign rd_cont = rd_piece_end && !rd_info_q.last && rd_next_ready;
  assign rd_new = (rd_state_q == RdIdle || rd_piece_end) && !rd_cont && rd_pick_valid;
  assign rd_load = rd_cont || rd_new;
  assign rd_load_id = rd_cont ? rd_id_q : rd_pick;
  assign rd_load_slot = rd_cont ? rd_next_slot : rd_pick_slot;
  assign rd_load_info = rd_cont ? info_q[rd_next_slot] : rd_pick_info;
  assign rd_load_resp = rd_cont ? resp_i[rd_next_slot] : rd_pick_resp;
  assign rd_load_data = rd_cont ? data_valid_i[rd_next_slot] : rd_pick_data;

  // A pop of a list of two or more makes the slot behind the stream's the head
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumIds; i++) begin
      if (rd_pop && rd_pop_id == IdW'(i)) begin
        rd_head_info_q[i] <= (rd_head_q[i] == rd_tail_q[i]) ? offer_info_q : info_q[rd_next_slot];
      end else if (rd_append && rd_append_id == IdW'(i) && !rd_busy_q[i]) begin
        rd_head_info_q[i] <= offer_info_q;
      end
    end
  end
  assign rd_step_mask = step_mask(rd_info_q.wrap, rd_info_q.beats_m1, rd_info_q.size);
  assign rd_row = rd_info_q.fixed ? RowW'(rd_beat_q) : rd_offset_q[OffsetW-1:OffsetW-RowW];
  // A read and a write slot are never freed in the same cycle, so every free
  // is seen alone. The two take turns when both are due.
  logic rd_end_due;
  logic wr_due;
  logic turn_write_q;

  assign rd_end_due = rd_state_q == RdStream && rd_space && rd_beat_q == rd_info_q.beats_m1;
  assign rd_emit = rd_state_q == RdStream && rd_space && !(rd_end_due && wr_due && turn_write_q);
  assign rd_piece_end = rd_emit && rd_beat_q == rd_info_q.beats_m1;
  assign rd_pop = rd_piece_end;
  assign rd_pop_id = rd_id_q;
  assign rd_release_o = rd_piece_end;
  assign rd_release_slot_o = rd_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_id_q <= '0;
      rd_slot_q <= '0;
      rd_next_q <= '0;
      rd_info_q <= '0;
      rd_beat_q <= '0;
      rd_offset_q <= '0;
      rd_resp_q <= '0;
      rd_data_q <= 1'b0;
      rd_last_id_q <= '0;
    end else begin
      if (rd_load) begin
        rd_state_q <= RdStream;
        rd_id_q <= rd_load_id;
        rd_slot_q <= rd_load_slot;
        rd_next_q <= rd_load_next;
        rd_info_q <= rd_load_info;
        rd_beat_q <= '0;
        rd_offset_q <= rd_load_info.offset;
        rd_resp_q <= rd_load_resp;
        rd_data_q <= rd_load_data;
        if (rd_new) rd_last_id_q <= rd_pick;
      end else begin
        if (rd_piece_end) rd_state_q <= RdIdle;
        if (rd_slot_linked) rd_next_q <= rd_append_slot;
      end
      if (rd_emit) begin
        if (!rd_load) rd_beat_q <= rd_beat_q + 1'b1;
        if (!rd_load) rd_offset_q <= rd_info_q.fixed ? rd_offset_q
            : next_offset(rd_offset_q, rd_info_q.size, rd_step_mask);
      end
    end
  end

  // R PIPELINE
  // The RAM read takes one cycle, the beat enters the output queue in the next.
  r_entry_t [RFifoDepth-1:0] r_fifo_q;
  r_entry_t          r_front;
  logic [RPtrW-1:0]  r_head_q;
  logic [RPtrW-1:0]  r_tail_q;
  logic [RPtrW:0]    r_count_q;
  logic              meta_valid_q;
  beat_meta_t        meta_q;
  logic              r_pop;
  r_entry_t          r_push;

  function automatic logic [RPtrW-1:0] r_advance(logic [RPtrW-1:0] ptr);
    return (ptr == RPtrW'(RFifoDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign rd_space = r_count_q + (RPtrW + 1)'(meta_valid_q) < (RPtrW + 1)'(RFifoDepth);
  assign ram_read_o = rd_emit && rd_data_q;
  assign ram_addr_o = ram_row(rd_slot_q, rd_row);

  assign r_push.beat.id = meta_q.id;
  assign r_push.beat.data = meta_q.zero ? '0 : ram_data_i;
  assign r_push.beat.resp = meta_q.resp;
  assign r_push.beat.last = meta_q.last;
  assign r_push.drop = meta_q.drop;

  // Results of an endpoint in reset are taken and dropped, also when they
  // reach the head of the queue after the reset
  always_comb begin
    r_front = '0;
    for (int i = 0; i < RFifoDepth; i++) begin
      if (r_head_q == RPtrW'(i)) r_front = r_fifo_q[i];
    end
  end
  assign r_o = r_front.beat;
  assign r_valid_o = r_count_q != '0 && !flush_i && !r_front.drop;
  assign r_pop = r_count_q != '0 && (r_ready_i || flush_i || r_front.drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
      meta_q <= '0;
      r_head_q <= '0;
      r_tail_q <= '0;
      r_count_q <= '0;
    end else begin
      meta_valid_q <= rd_emit;
      if (rd_emit) begin
        meta_q.id <= rd_id_q;
        meta_q.resp <= rd_resp_q;
        meta_q.last <= rd_info_q.last && rd_beat_q == rd_info_q.beats_m1;
        meta_q.zero <= !rd_data_q;
        meta_q.drop <= flush_i;
      end
      if (meta_valid_q) r_tail_q <= r_advance(r_tail_q);
      if (r_pop) r_head_q <= r_advance(r_head_q);
      r_count_q <= r_count_q + (RPtrW + 1)'(meta_valid_q) - (RPtrW + 1)'(r_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_valid_q) r_fifo_q[r_tail_q] <= r_push;
  end

  // WRITE RELEASE
  // One slot a cycle. A burst's response is the worst of its pieces, and B
  // leaves with its last piece.
  logic [NumIds-1:0]      wr_ready;
  logic [NumIds-1:0]      wr_after_last;  // IDs above the last one picked
  logic [NumIds-1:0]      wr_pick_one;    // one-hot pick
  logic [NumIds-1:0][1:0] wr_worst_q;
  logic [IdW-1:0]         wr_pick;
  logic                   wr_pick_valid;
  logic [IdW-1:0]         wr_last_id_q;
  logic [SlotW-1:0]       wr_slot;
  logic [1:0]             wr_resp;
  logic [1:0]             wr_worst;
  logic                   wr_space;
  logic                   b_push;

  b_entry_t [BFifoDepth-1:0] b_fifo_q;
  b_entry_t               b_front;
  logic [BPtrW-1:0]       b_head_q;
  logic [BPtrW-1:0]       b_tail_q;
  logic [BPtrW:0]         b_count_q;
  logic                   b_pop;

  function automatic logic [BPtrW-1:0] b_advance(logic [BPtrW-1:0] ptr);
    return (ptr == BPtrW'(BFifoDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The sender may still read a write's data, so its slot waits for it. The
  // round robin is the read's, and whether any write is due does not wait for
  // the pick, because it holds back the read's free in the same cycle.
  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      wr_ready[i] = wr_busy_q[i] && done_i[wr_head_q[i]]
          && !(sender_busy_i && sender_slot_i == wr_head_q[i]);
      wr_after_last[i] = IdW'(i) > wr_last_id_q;
    end
    wr_pick_one = (|(wr_ready & wr_after_last)) ? lowest_one(wr_ready & wr_after_last)
        : lowest_one(wr_ready);
    wr_pick_valid = |wr_ready;
    wr_pick = '0;
    wr_slot = '0;
    for (int i = 0; i < NumIds; i++) begin
      if (wr_pick_one[i]) begin
        wr_pick |= IdW'(i);
        wr_slot |= wr_head_q[i];
      end
    end
  end

  assign wr_space = b_count_q != (BPtrW + 1)'(BFifoDepth);
  assign wr_due = wr_pick_valid && wr_space;
  assign wr_pop = wr_due && !rd_piece_end;
  assign wr_pop_id = wr_pick;
  assign wr_resp = resp_i[wr_slot];
  assign wr_worst = (wr_resp > wr_worst_q[wr_pick]) ? wr_resp : wr_worst_q[wr_pick];
  assign b_push = wr_pop && info_q[wr_slot].last;
  assign wr_release_o = wr_pop;
  assign wr_release_slot_o = wr_slot;

  always_comb begin
    b_front = '0;
    for (int i = 0; i < BFifoDepth; i++) begin
      if (b_head_q == BPtrW'(i)) b_front = b_fifo_q[i];
    end
  end
  assign b_o = b_front.rsp;
  assign b_valid_o = b_count_q != '0 && !flush_i && !b_front.drop;
  assign b_pop = b_count_q != '0 && (b_ready_i || flush_i || b_front.drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_worst_q <= '0;
      wr_last_id_q <= '0;
      turn_write_q <= 1'b0;
      b_head_q <= '0;
      b_tail_q <= '0;
      b_count_q <= '0;
    end else begin
      if (flush_i) begin
        wr_worst_q <= '0;
      end else if (wr_pop) begin
        wr_worst_q[wr_pick] <= b_push ? 2'b00 : wr_worst;
      end
      if (wr_pop) wr_last_id_q <= wr_pick;
      if (rd_end_due && wr_due) turn_write_q <= !turn_write_q;
      if (b_push) b_tail_q <= b_advance(b_tail_q);
      if (b_pop) b_head_q <= b_advance(b_head_q);
      b_count_q <= b_count_q + (BPtrW + 1)'(b_push) - (BPtrW + 1)'(b_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_push) begin
      b_fifo_q[b_tail_q].rsp.id <= wr_pick;
      b_fifo_q[b_tail_q].rsp.resp <= wr_worst;
      b_fifo_q[b_tail_q].drop <= flush_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_r_pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(r_head_q) < RFifoDepth && 32'(r_tail_q) < RFifoDepth);
  a_r_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_count_q <= (RPtrW + 1)'(RFifoDepth));
  a_r_fifo_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meta_valid_q |-> r_count_q != (RPtrW + 1)'(RFifoDepth) || r_pop);
  a_b_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_count_q <= (BPtrW + 1)'(BFifoDepth));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o));
  a_release_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_release_o |-> done_i[rd_release_slot_o]);
  // Round robin as a search from the ID after the last one picked
  logic [IdW-1:0] rd_pick_search;

  always_comb begin
    rd_pick_search = '0;
    for (int i = NumIds; i >= 1; i--) begin
      logic [IdW-1:0] id;
      id = rd_last_id_q + IdW'(i);
      if (rd_cand[id]) rd_pick_search = id;
    end
  end

  a_pick_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_pick_valid |-> $onehot(rd_pick_one) && rd_pick == rd_pick_search);

  logic [IdW-1:0] wr_pick_search;

  always_comb begin
    wr_pick_search = '0;
    for (int i = NumIds; i >= 1; i--) begin
      logic [IdW-1:0] id;
      id = wr_last_id_q + IdW'(i);
      if (wr_ready[id]) wr_pick_search = id;
    end
  end

  a_wr_pick_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_pick_valid |-> $onehot(wr_pick_one) && wr_pick == wr_pick_search && wr_slot == wr_head_q[wr_pick]);
  a_stream_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_state_q == RdStream |-> rd_busy_q[rd_id_q] && rd_head_q[rd_id_q] == rd_slot_q);
  a_stream_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_state_q == RdStream && rd_more |-> rd_next_q == next_q[rd_slot_q]);
  for (genvar i = 0; i < NumIds; i++) begin : g_head_info
    a_head_info :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_busy_q[i] |-> rd_head_info_q[i] == info_q[rd_head_q[i]]);
  end
  a_one_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_release_o && wr_release_o));
  a_append_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_append_i |-> rd_offer_i);
  a_offer_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_offer_i && wr_append_i |-> rd_append_slot_i != wr_append_slot_i);
  a_append_new_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_append && wr_append_i |-> rd_append_slot != wr_append_slot_i);
`endif

endmodule
