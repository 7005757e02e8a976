// Address decode and burst split of the AR and AW channels into 64-byte pieces.
module tmw_ini_split
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    accept_i,       // new bursts may start
  input  logic                    flush_i,        // endpoint side in reset
  input  logic                    local_dead_i,
  // Timeout and bucket fields belong to other parts
  /* verilator lint_off UNUSEDSIGNAL */
  input  ni_ctrl_t                ctrl_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // AR channel
  input  tmw_axi_pkg::ini128_ax_t ar_i,
  input  logic                    ar_valid_i,
  output logic                    ar_ready_o,

  // AW channel
  input  tmw_axi_pkg::ini128_ax_t aw_i,
  input  logic                    aw_valid_i,
  output logic                    aw_ready_o,

  // Free slots
  input  logic                    rd_pick_valid_i,
  input  logic [SlotW-1:0]        rd_pick_i,
  input  logic                    wr_pick_valid_i,
  input  logic [SlotW-1:0]        wr_pick_i,

  // Read piece toward the injection point
  output logic                    rd_wants_o,     // the read side may take a slot this cycle
  output logic                    rd_valid_o,
  output logic [NumTiles-1:0]     rd_hit_o,       // one-hot destination of the read piece, zero if unmapped
  output logic                    rd_held_o,      // the piece comes from the AR register
  output logic [NumTiles-1:0]     rd_hit_held_o,  // decode of the AR register
  output logic [NumTiles-1:0]     rd_hit_port_o,  // decode of the arriving AR
  output piece_t                  rd_piece_o,
  output logic [7:0]              rd_len_last_o,   // length and lock of the piece either way, ahead
  output logic [7:0]              rd_len_more_o,   // of the comparison that picks one
  output logic                    rd_lock_last_o,
  output release_info_t           rd_info_o,
  input  logic                    rd_take_i,

  // Read burst ended at once with an error
  output logic                    rd_error_o,
  output logic [1:0]              rd_error_resp_o,
  output release_info_t           rd_error_info_o,

  // Write piece or error burst takes a slot
  output logic                    wr_alloc_o,
  output piece_t                  wr_piece_o,
  output release_info_t           wr_info_o,
  output logic                    wr_error_o,
  output logic [1:0]              wr_error_resp_o,
  output wdata_order_t            wr_order_o,
  input  logic                    wr_order_ready_i,
  output logic                    decerr_o,
  output logic [AddrW-1:0]        decerr_addr_o
);

  localparam int unsigned PageW = 12;  // a burst never crosses 4 KB

  typedef struct packed {
    piece_t        piece;
    release_info_t info;
    logic [PageW-1:0] next_addr;
    logic [BeatsW-1:0] left_next;
    logic [7:0]        len_last;    // piece length when it is the burst's last piece
    logic [7:0]        len_more;    // piece length when more pieces follow
    logic [BeatsW-1:0] beats;
    logic          last;
    logic          mapped;
  } split_t;

  // ADDRESS DECODE
  // The read decision selects its destination's state with the one-hot hits,
  // which equals the encoded destination only while no two windows overlap
  function automatic logic [NumTiles-1:0] decode(logic [AddrW-1:0] addr);
    logic [NumTiles-1:0] hit;
    for (int t = 0; t < NumTiles; t++) begin
      hit[t] = (addr & Cfg.tgt_mask[t]) == Cfg.tgt_base[t];
    end
    return hit;
  endfunction

  function automatic bit windows_overlap();
    for (int a = 0; a < NumTiles; a++) begin
      for (int b = a + 1; b < NumTiles; b++) begin
        if (((Cfg.tgt_base[a] ^ Cfg.tgt_base[b]) & Cfg.tgt_mask[a] & Cfg.tgt_mask[b]) == '0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  if (windows_overlap()) begin : g_window_check
    $error("target windows overlap");
  end

  // PIECE OF A BURST
  // A piece never holds more than one 64-byte window. Its beats are the room
  // to the window end, capped by what the burst still owes, and a WRAP burst
  // whose container fits a window is one WRAP piece. Both are compared as
  // beats minus one, so AxLEN goes straight into the comparison. The caller
  // gives the address of the piece (current) and the beats the burst still
  // owes, minus one (left_m1).
  function automatic split_t split_piece(tmw_axi_pkg::ini128_ax_t ax, logic busy,
                                         logic [PageW-1:0] current, logic [BeatsW-1:0] left_m1,
                                         logic [NumTiles-1:0] hit, logic write, logic force_critical,
                                         logic [AxQosLevels-1:0][QosW-1:0] qos_map);
    split_t            result;
    logic [PageW-1:0]  wrap_bytes;
    logic [PageW-1:0]  wrap_mask;   // wrap bytes minus one
    logic              wrap_small;  // the wrap fits one window
    logic [OffsetW-1:0] to_end;     // bytes to the window end, minus one
    logic [BeatsW-1:0] room_m1;     // beats that fit, minus one
    logic [BeatsW-1:0] beats_m1;
    logic [BeatsW-1:0] beats;
    logic [PageW-1:0]  finish;
    logic [PageW-1:0]  wrap_base;

    // Room to the window end, or the whole of a wrap that fits a window. In
    // beats minus one, the window's room is the inverted offset shifted by
    // the size.
    wrap_bytes = PageW'({1'b0, ax.len} + 9'd1) << ax.size;
    wrap_mask = wrap_bytes - 1'b1;
    wrap_small = ax.burst == BurstWrap && ax.len <= 8'((PieceBytes - 1) >> ax.size);
    to_end = ~current[OffsetW-1:0];
    room_m1 = BeatsW'(to_end >> ax.size);
    if (wrap_small) room_m1 = BeatsW'(ax.len);
    if (ax.burst == BurstFixed) room_m1 = BeatsW'(MaxDataFlits - 1);
    beats_m1 = (left_m1 < room_m1) ? left_m1 : room_m1;
    beats = beats_m1 + 1'b1;
    result.beats = beats;
    result.last = left_m1 <= room_m1;
    // Beats a piece that is not the last leaves owed, without waiting for the minimum
    result.left_next = left_m1 - room_m1;
    result.len_last = 8'(left_m1);
    result.len_more = 8'(room_m1);

    // A piece that is not the last ends on the window end, so the next one
    // starts on the following window, or on the wrap base at the top of a
    // wrap over several windows
    finish = {current[PageW-1:OffsetW], OffsetW'(0)} + PageW'(PieceBytes);
    wrap_base = current & ~wrap_mask;
    if (ax.burst == BurstFixed) begin
      result.next_addr = current;
    end else if (ax.burst == BurstWrap && (finish & wrap_mask) == '0) begin
      result.next_addr = wrap_base;
    end else begin
      result.next_addr = finish;
    end

    // Destination from the one-hot decode
    result.mapped = |hit;
    result.piece.dst = '0;
    for (int t = 0; t < NumTiles; t++) begin
      if (hit[t]) result.piece.dst = tile_t'(t);
    end

    result.piece.axi_id = ax.id;
    result.piece.addr = {ax.addr[AddrW-1:PageW], current};
    result.piece.len = 8'(beats_m1);
    result.piece.size = ax.size;
    result.piece.burst = (ax.burst == BurstWrap && !wrap_small) ? BurstIncr : ax.burst;
    // An exclusive access that needs more than one piece goes as a normal access
    result.piece.lock = ax.lock && !busy && result.last;
    result.piece.cache = ax.cache;
    result.piece.prot = ax.prot;
    result.piece.qos = qos_map[ax.qos];
    result.piece.critical = ax.user || force_critical;
    result.piece.write = write;
    result.piece.first_row = (ax.burst == BurstFixed) ? '0 : current[OffsetW-1:OffsetW-RowW];
    // Read rows are worked out again when the answer comes, so the slot does
    // not wait for them. A write piece that is not the last of its burst runs
    // to the window end, and a WRAP piece within a window is its whole burst,
    // so the row count needs the beats owed but not their minimum with the
    // room, and its adder runs beside the comparison.
    if (!write) begin
      result.piece.rows = '0;
    end else if (ax.burst == BurstFixed) begin
      result.piece.rows = result.last ? RowCountW'(left_m1) + 1'b1 : RowCountW'(MaxDataFlits);
    end else if (wrap_small) begin
      result.piece.rows = piece_rows(current[OffsetW-1:0], ax.len, ax.size, BurstWrap);
    end else if (result.last) begin
      result.piece.rows = piece_rows(current[OffsetW-1:0], 8'(left_m1), ax.size, BurstIncr);
    end else begin
      result.piece.rows = RowCountW'(MaxDataFlits) - RowCountW'(current[OffsetW-1:OffsetW-RowW]);
    end

    result.info.axi_id = ax.id;
    result.info.beats_m1 = 8'(beats_m1);
    result.info.offset = current[OffsetW-1:0];
    result.info.size = ax.size;
    result.info.fixed = ax.burst == BurstFixed;
    result.info.wrap = wrap_small;
    result.info.last = result.last;
    return result;
  endfunction

  // READ CHANNEL
  // AR is taken whenever its register is free, so ARREADY comes from flops.
  // A read that can go at once leaves in the cycle of its handshake; one that
  // waits, and the rest of a burst, are split from the register.
  // The decode of the arriving AR is selected after the compare, and the
  // register keeps its own decode, so the port does not pass the register's
  // address select on its way to the read decision.
  logic                    ar_full_q;   // ar_q holds a burst
  logic                    ar_first_q;  // no piece of it was taken yet
  tmw_axi_pkg::ini128_ax_t ar_q;
  tmw_axi_pkg::ini128_ax_t ar;
  logic [NumTiles-1:0]     ar_hit_q;
  logic [NumTiles-1:0]     ar_hit_port;
  logic [NumTiles-1:0]     ar_hit;
  logic                    ar_mapped_q;  // the decode of the register hit a window
  logic                    ar_mapped;
  logic                    ar_moved_q;      // a piece was taken in the cycle before
  logic [PageW-1:0]        ar_addr_next_q;  // progress after the piece of the cycle before
  logic [PageW-1:0]        ar_addr_kept_q;  // progress ahead of that piece
  logic [BeatsW-1:0]       ar_left_next_q;
  logic [BeatsW-1:0]       ar_left_kept_q;
  logic [PageW-1:0]        ar_addr;         // progress of a burst in the register
  logic [BeatsW-1:0]       ar_left;
  logic                    ar_take;
  // The beat count of a read piece travels in its length field
  /* verilator lint_off UNUSEDSIGNAL */
  split_t                  ar_split;
  split_t                  ar_split_port;  // the arriving AR's first piece
  split_t                  ar_split_held;  // a piece of the burst in the register
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    ar_busy;     // later pieces come from the progress registers
  logic                    ar_active;
  logic                    ar_error;
  logic                    ar_error_take;
  logic                    ar_piece_take;
  logic                    ar_done;

  assign ar_ready_o = !ar_full_q && !flush_i && accept_i;
  assign ar_take = ar_valid_i && ar_ready_o;
  assign ar = ar_full_q ? ar_q : ar_i;
  assign ar_busy = ar_full_q && !ar_first_q;
  assign ar_hit_port = decode(ar_i.addr);
  assign ar_hit = ar_full_q ? ar_hit_q : ar_hit_port;
  // The arriving AR is split on its own and the register's burst apart, and
  // the register selects between the results, so the port's fields reach the
  // split arithmetic without the select and its load
  assign ar_split_port = split_piece(ar_i, 1'b0, ar_i.addr[PageW-1:0], BeatsW'(ar_i.len), ar_hit_port,
                                     1'b0, ctrl_i.force_critical, ctrl_i.qos_map);
  assign ar_split_held = split_piece(ar_q, !ar_first_q, ar_first_q ? ar_q.addr[PageW-1:0] : ar_addr,
                                     ar_first_q ? BeatsW'(ar_q.len) : ar_left - 1'b1, ar_hit_q, 1'b0,
                                     ctrl_i.force_critical, ctrl_i.qos_map);
  assign ar_split = ar_full_q ? ar_split_held : ar_split_port;
  assign ar_active = !flush_i && (ar_full_q || ar_take);
  // Taken from its own register, so it does not share the wide load of the
  // selected decode
  assign ar_mapped = ar_full_q ? ar_mapped_q : |ar_hit_port;
  assign ar_error = !ar_mapped || local_dead_i;
  assign ar_error_take = ar_active && ar_error && rd_pick_valid_i;
  assign ar_piece_take = rd_take_i;
  assign ar_done = ar_error_take || (ar_piece_take && ar_split.last);

  assign rd_wants_o = ar_active;
  assign rd_valid_o = ar_active && !ar_error;
  assign rd_hit_o = ar_hit;
  assign rd_held_o = ar_full_q;
  assign rd_hit_held_o = ar_hit_q;
  assign rd_hit_port_o = ar_hit_port;
  assign rd_piece_o = ar_split.piece;
  assign rd_len_last_o = ar_split.len_last;
  assign rd_len_more_o = ar_split.len_more;
  assign rd_lock_last_o = ar.lock && !ar_busy;
  assign rd_info_o = ar_split.info;

  // The error slot stands for every beat still owed
  assign rd_error_o = ar_error_take;
  assign rd_error_resp_o = !ar_mapped ? RespDecErr : RespSlvErr;
  always_comb begin
    rd_error_info_o = ar_split.info;
    rd_error_info_o.beats_m1 = 8'((ar_busy ? ar_left : BeatsW'(ar.len) + 1'b1) - 1'b1);
    rd_error_info_o.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      ar_first_q <= 1'b0;
      ar_q <= '0;
      ar_hit_q <= '0;
      ar_mapped_q <= 1'b0;
    end else if (flush_i) begin
      ar_full_q <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_q <= ar_i;
        ar_hit_q <= ar_hit_port;
        ar_mapped_q <= |ar_hit_port;
      end
      if (ar_done) begin
        ar_full_q <= 1'b0;
      end else if (ar_piece_take) begin
        ar_full_q <= 1'b1;
        ar_first_q <= 1'b0;
      end else if (ar_take) begin
        ar_full_q <= 1'b1;
        ar_first_q <= 1'b1;
      end
    end
  end

  // The progress of a burst is registered every cycle both ways, after the
  // piece on offer and ahead of it, and only a flop records whether the piece
  // was taken, so the late decision loads one bit here
  assign ar_addr = ar_moved_q ? ar_addr_next_q : ar_addr_kept_q;
  assign ar_left = ar_moved_q ? ar_left_next_q : ar_left_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_moved_q <= 1'b0;
      ar_addr_next_q <= '0;
      ar_addr_kept_q <= '0;
      ar_left_next_q <= '0;
      ar_left_kept_q <= '0;
    end else begin
      ar_moved_q <= ar_piece_take;
      ar_addr_next_q <= ar_split.next_addr;
      ar_addr_kept_q <= ar_addr;
      ar_left_next_q <= ar_split.left_next;
      ar_left_kept_q <= ar_left;
    end
  end

  // WRITE CHANNEL
  // AW is registered first, because writes wait for their data anyway. The
  // piece on offer is split ahead into a register, from the crossing's AW
  // while the register is empty and from the piece before on every piece
  // taken. The slot table then takes a piece from flops, and no split
  // arithmetic lies in front of its 32 piece registers. The QoS level and the
  // critical flag follow the control registers as they are when the piece is
  // taken, so they are applied after the register.
  logic                    aw_full_q;   // aw_q holds a burst
  logic                    aw_first_q;  // no piece of it was taken yet
  tmw_axi_pkg::ini128_ax_t aw_q;
  logic [NumTiles-1:0]     aw_hit_q;
  logic [BeatsW-1:0]       aw_left_m1_q;  // beats still owed, minus one
  logic [BeatsW-1:0]       aw_left_m1_next;
  // A write piece needs neither of the two lengths ahead of the comparison
  /* verilator lint_off UNUSEDSIGNAL */
  split_t                  aw_split_q;     // the piece on offer
  split_t                  aw_split_port;  // the arriving AW's first piece
  split_t                  aw_split_held;  // the piece after the one on offer
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumTiles-1:0]     aw_hit_port;
  logic                    aw_error;
  logic [BeatsW-1:0]       aw_owed;
  logic                    aw_take;

  assign aw_ready_o = !aw_full_q && !flush_i && accept_i;
  assign aw_take = aw_valid_i && aw_ready_o;
  assign aw_hit_port = decode(aw_i.addr);
  assign aw_left_m1_next = aw_split_q.left_next - 1'b1;
  assign aw_split_port = split_piece(aw_i, 1'b0, aw_i.addr[PageW-1:0], BeatsW'(aw_i.len), aw_hit_port, 1'b1,
                                     1'b0, '0);
  assign aw_split_held = split_piece(aw_q, 1'b1, aw_split_q.next_addr, aw_left_m1_next, aw_hit_q, 1'b1,
                                     1'b0, '0);
  assign aw_error = !aw_split_q.mapped || local_dead_i;
  assign aw_owed = aw_left_m1_q + 1'b1;
  assign wr_alloc_o = aw_full_q && !flush_i && wr_pick_valid_i && wr_order_ready_i;
  assign wr_error_o = aw_error;
  assign wr_error_resp_o = !aw_split_q.mapped ? RespDecErr : RespSlvErr;

  always_comb begin
    wr_piece_o = aw_split_q.piece;
    wr_piece_o.qos = ctrl_i.qos_map[aw_q.qos];
    wr_piece_o.critical = aw_q.user || ctrl_i.force_critical;
  end

  always_comb begin
    wr_info_o = aw_split_q.info;
    wr_order_o.slot = wr_pick_i;
    wr_order_o.offset = aw_split_q.piece.addr[OffsetW-1:0];
    wr_order_o.size = aw_q.size;
    wr_order_o.fixed = aw_q.burst == BurstFixed;
    wr_order_o.mask = step_mask(aw_split_q.info.wrap, aw_q.len, aw_q.size);
    wr_order_o.first_late = aw_split_q.info.wrap && wr_order_o.mask[OffsetW-RowW] && aw_q.addr[3:0] != '0;
    wr_order_o.discard = aw_error;
    if (aw_error) begin
      wr_info_o.last = 1'b1;
      wr_order_o.beats = aw_owed;
      wr_order_o.burst_last = 1'b1;
    end else begin
      wr_order_o.beats = aw_split_q.beats;
      wr_order_o.burst_last = aw_split_q.last;
    end
  end

  assign decerr_o = (ar_error_take && !ar_mapped) || (wr_alloc_o && !aw_split_q.mapped);
  assign decerr_addr_o = ar_error_take ? ar.addr : aw_q.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_first_q <= 1'b0;
      aw_q <= '0;
      aw_hit_q <= '0;
      aw_left_m1_q <= '0;
    end else if (flush_i) begin
      aw_full_q <= 1'b0;
    end else if (aw_take) begin
      aw_full_q <= 1'b1;
      aw_first_q <= 1'b1;
      aw_q <= aw_i;
      aw_hit_q <= aw_hit_port;
      aw_left_m1_q <= BeatsW'(aw_i.len);
    end else if (wr_alloc_o) begin
      if (aw_error || aw_split_q.last) aw_full_q <= 1'b0;
      aw_first_q <= 1'b0;
      aw_left_m1_q <= aw_left_m1_next;
    end
  end

  // The split register follows the port while the burst register is empty,
  // so the handshake stays off its enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_split_q <= '0;
    end else if (!aw_full_q) begin
      aw_split_q <= aw_split_port;
    end else if (wr_alloc_o) begin
      aw_split_q <= aw_split_held;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_needs_piece :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take_i |-> rd_valid_o && rd_pick_valid_i);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i));
  a_ar_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ready_o |-> !ar_full_q);
  a_aw_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ready_o |-> !aw_full_q);
  a_order_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_alloc_o |-> wr_order_ready_i && wr_pick_valid_i);
  a_aw_split_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_take |-> !wr_alloc_o);
  a_ar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i |-> ar_i.size <= 3'd4);
  a_aw_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i |-> aw_i.size <= 3'd4);
  a_aw_piece_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_alloc_o && !aw_error |-> wr_piece_o.rows != '0 && wr_piece_o.rows <= RowCountW'(MaxDataFlits));
  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i |-> ar_i.burst != 2'b11);
  a_aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i |-> aw_i.burst != 2'b11);
  a_piece_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o |-> piece_rows(rd_piece_o.addr[OffsetW-1:0], rd_piece_o.len, rd_piece_o.size,
                              rd_piece_o.burst) inside {[1 : MaxDataFlits]});
  a_one_slot_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_error_take || rd_take_i) && wr_alloc_o |-> rd_pick_i != wr_pick_i);
  a_ar_hit_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_full_q |-> ar_hit_q == decode(ar_q.addr) && ar_mapped_q == |ar_hit_q);
  a_aw_progress_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_full_q && aw_first_q |-> aw_split_q.piece.addr[PageW-1:0] == aw_q.addr[PageW-1:0]
                                && aw_left_m1_q == BeatsW'(aw_q.len));
  a_aw_hit_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_full_q |-> aw_hit_q == decode(aw_q.addr));
  a_aw_split_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_full_q |-> aw_split_q == split_piece(aw_q, !aw_first_q, aw_split_q.piece.addr[PageW-1:0], aw_left_m1_q,
                                            aw_hit_q, 1'b1, 1'b0, '0));
  a_aw_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_alloc_o && !aw_error |-> wr_piece_o.rows == piece_rows(wr_piece_o.addr[OffsetW-1:0], wr_piece_o.len,
                                                              wr_piece_o.size, wr_piece_o.burst));
  a_aw_piece_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    wr_alloc_o && !aw_error && !aw_split_q.last
    |=> aw_split_q.piece.addr[PageW-1:0] == $past(aw_split_q.next_addr));
  a_ar_split_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_active |-> ar_split == split_piece(ar, ar_busy, ar_busy ? ar_addr : ar.addr[PageW-1:0],
                                          ar_busy ? ar_left - 1'b1 : BeatsW'(ar.len), ar_hit, 1'b0,
                                          ctrl_i.force_critical, ctrl_i.qos_map));
  a_ar_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_active |-> ar_mapped == ar_split.mapped);
  a_rd_hit_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o |-> rd_hit_o == NumTiles'(1) << rd_piece_o.dst);
`endif

endmodule
