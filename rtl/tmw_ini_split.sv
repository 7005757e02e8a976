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
  output piece_t                  rd_piece_o,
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
    logic [BeatsW-1:0] beats;
    logic          last;
    logic          mapped;
  } split_t;

  // PIECE OF A BURST
  function automatic split_t split_piece(tmw_axi_pkg::ini128_ax_t ax, logic busy,
                                         logic [PageW-1:0] addr_q, logic [BeatsW-1:0] left_q,
                                         logic write, logic force_critical,
                                         logic [AxQosLevels-1:0][QosW-1:0] qos_map);
    split_t           result;
    logic [PageW-1:0] current;
    logic [BeatsW-1:0] left;
    logic [PageW-1:0] step;
    logic [PageW-1:0] aligned;
    logic [PageW-1:0] wrap_size;
    logic [PageW-1:0] wrap_base;
    logic [PageW:0]   wrap_end;   // one bit more, a window can end on the page end
    logic [PageW:0]   limit;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PageW:0]   room;       // at most one window of beats
    logic [OffsetW:0] last_byte;  // only its row is used
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BeatsW-1:0] fit;
    logic [PageW-1:0] bytes;
    logic [PageW:0]   finish;
    logic [NumTiles-1:0] hit;

    current = busy ? addr_q : ax.addr[PageW-1:0];
    left = busy ? left_q : BeatsW'(ax.len) + 1'b1;
    step = PageW'(1) << ax.size;
    aligned = current & ~(step - 1'b1);
    wrap_size = PageW'({1'b0, ax.len} + 9'd1) << ax.size;
    wrap_base = ax.addr[PageW-1:0] & ~(wrap_size - 1'b1);
    wrap_end = {1'b0, wrap_base} + {1'b0, wrap_size};

    // Beats up to the window end, or up to the wrap point
    limit = {1'b0, current[PageW-1:OffsetW], OffsetW'(0)} + (PageW + 1)'(PieceBytes);
    if (ax.burst == BurstWrap && wrap_end < limit) limit = wrap_end;
    room = (limit - {1'b0, aligned}) >> ax.size;
    if (ax.burst == BurstFixed) room = (PageW + 1)'(MaxDataFlits);
    fit = (BeatsW'(room) < left) ? BeatsW'(room) : left;
    bytes = PageW'(fit) << ax.size;
    finish = {1'b0, aligned} + {1'b0, bytes};
    if (ax.burst == BurstFixed) begin
      result.next_addr = current;
    end else if (ax.burst == BurstWrap && finish == wrap_end) begin
      result.next_addr = wrap_base;
    end else begin
      result.next_addr = finish[PageW-1:0];
    end
    result.beats = fit;
    result.last = fit == left;

    // Decode
    for (int t = 0; t < NumTiles; t++) begin
      hit[t] = (ax.addr & Cfg.tgt_mask[t]) == Cfg.tgt_base[t];
    end
    result.mapped = |hit;
    result.piece.dst = '0;
    for (int t = 0; t < NumTiles; t++) begin
      if (hit[t]) result.piece.dst = tile_t'(t);
    end

    result.piece.axi_id = ax.id;
    result.piece.addr = {ax.addr[AddrW-1:PageW], current};
    result.piece.len = 8'(fit - 1'b1);
    result.piece.size = ax.size;
    result.piece.burst = (ax.burst == BurstFixed) ? BurstFixed : BurstIncr;
    // An exclusive access that needs more than one piece goes as a normal access
    result.piece.lock = ax.lock && !busy && result.last;
    result.piece.cache = ax.cache;
    result.piece.prot = ax.prot;
    result.piece.qos = qos_map[ax.qos];
    result.piece.critical = ax.user || force_critical;
    result.piece.write = write;
    if (ax.burst == BurstFixed) begin
      result.piece.first_row = '0;
      result.piece.rows = RowCountW'(fit);
    end else begin
      last_byte = (OffsetW + 1)'(aligned[OffsetW-1:0]) + (OffsetW + 1)'(bytes) - 1'b1;
      result.piece.first_row = current[OffsetW-1:OffsetW-RowW];
      result.piece.rows = RowCountW'(last_byte[OffsetW-1:OffsetW-RowW] - current[OffsetW-1:OffsetW-RowW])
          + 1'b1;
    end

    result.info.axi_id = ax.id;
    result.info.beats_m1 = 8'(fit - 1'b1);
    result.info.offset = current[OffsetW-1:0];
    result.info.size = ax.size;
    result.info.fixed = ax.burst == BurstFixed;
    result.info.last = result.last;
    return result;
  endfunction

  // READ CHANNEL
  // AR is taken with the first piece, so no R beat can precede its handshake.
  // The rest of the burst is split from a copy of the request.
  logic                    ar_busy_q;
  tmw_axi_pkg::ini128_ax_t ar_q;
  tmw_axi_pkg::ini128_ax_t ar;
  logic [PageW-1:0]        ar_addr_q;
  logic [BeatsW-1:0]       ar_left_q;
  split_t                  ar_split;
  logic                    ar_active;
  logic                    ar_error;
  logic                    ar_error_take;
  logic                    ar_piece_take;

  assign ar = ar_busy_q ? ar_q : ar_i;
  assign ar_split = split_piece(ar, ar_busy_q, ar_addr_q, ar_left_q, 1'b0,
                                ctrl_i.force_critical, ctrl_i.qos_map);
  assign ar_active = !flush_i && (ar_busy_q || (ar_valid_i && accept_i));
  assign ar_error = !ar_split.mapped || local_dead_i;
  assign ar_error_take = ar_active && ar_error && rd_pick_valid_i;
  assign ar_piece_take = rd_take_i;

  assign rd_wants_o = ar_active;
  assign rd_valid_o = ar_active && !ar_error;
  assign rd_piece_o = ar_split.piece;
  assign rd_info_o = ar_split.info;

  // The error slot stands for every beat still owed
  assign rd_error_o = ar_error_take;
  assign rd_error_resp_o = !ar_split.mapped ? RespDecErr : RespSlvErr;
  always_comb begin
    rd_error_info_o = ar_split.info;
    rd_error_info_o.beats_m1 = 8'((ar_busy_q ? ar_left_q : BeatsW'(ar.len) + 1'b1) - 1'b1);
    rd_error_info_o.last = 1'b1;
  end

  assign ar_ready_o = !ar_busy_q && (ar_error_take || ar_piece_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_busy_q <= 1'b0;
      ar_q <= '0;
      ar_addr_q <= '0;
      ar_left_q <= '0;
    end else if (flush_i || ar_error_take || (ar_piece_take && ar_split.last)) begin
      ar_busy_q <= 1'b0;
    end else if (ar_piece_take) begin
      ar_busy_q <= 1'b1;
      if (!ar_busy_q) ar_q <= ar_i;
      ar_addr_q <= ar_split.next_addr;
      ar_left_q <= (ar_busy_q ? ar_left_q : BeatsW'(ar.len) + 1'b1) - ar_split.beats;
    end
  end

  // WRITE CHANNEL
  logic                    aw_busy_q;
  tmw_axi_pkg::ini128_ax_t aw_q;
  tmw_axi_pkg::ini128_ax_t aw;
  logic [PageW-1:0]        aw_addr_q;
  logic [BeatsW-1:0]       aw_left_q;
  split_t                  aw_split;
  logic                    aw_active;
  logic                    aw_error;
  logic [BeatsW-1:0]       aw_owed;

  assign aw = aw_busy_q ? aw_q : aw_i;
  assign aw_split = split_piece(aw, aw_busy_q, aw_addr_q, aw_left_q, 1'b1,
                                ctrl_i.force_critical, ctrl_i.qos_map);
  assign aw_active = !flush_i && (aw_busy_q || (aw_valid_i && accept_i));
  assign aw_error = !aw_split.mapped || local_dead_i;
  assign aw_owed = aw_busy_q ? aw_left_q : BeatsW'(aw.len) + 1'b1;
  assign wr_alloc_o = aw_active && wr_pick_valid_i && wr_order_ready_i;
  assign wr_error_o = aw_error;
  assign wr_error_resp_o = !aw_split.mapped ? RespDecErr : RespSlvErr;
  assign wr_piece_o = aw_split.piece;

  always_comb begin
    wr_info_o = aw_split.info;
    wr_order_o.slot = wr_pick_i;
    wr_order_o.offset = aw_split.piece.addr[OffsetW-1:0];
    wr_order_o.size = aw.size;
    wr_order_o.fixed = aw.burst == BurstFixed;
    wr_order_o.discard = aw_error;
    if (aw_error) begin
      wr_info_o.last = 1'b1;
      wr_order_o.beats = aw_owed;
      wr_order_o.burst_last = 1'b1;
    end else begin
      wr_order_o.beats = aw_split.beats;
      wr_order_o.burst_last = aw_split.last;
    end
  end

  assign aw_ready_o = wr_alloc_o && !aw_busy_q;
  assign decerr_o = (ar_error_take && !ar_split.mapped) || (wr_alloc_o && !aw_split.mapped);
  assign decerr_addr_o = ar_error_take ? ar.addr : aw.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_busy_q <= 1'b0;
      aw_q <= '0;
      aw_addr_q <= '0;
      aw_left_q <= '0;
    end else if (flush_i || (wr_alloc_o && (aw_error || aw_split.last))) begin
      aw_busy_q <= 1'b0;
    end else if (wr_alloc_o) begin
      aw_busy_q <= 1'b1;
      if (!aw_busy_q) aw_q <= aw_i;
      aw_addr_q <= aw_split.next_addr;
      aw_left_q <= aw_owed - aw_split.beats;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ready_o |-> !ar_busy_q);
  a_aw_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ready_o |-> !aw_busy_q);
  a_ar_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i |-> ar_i.size <= 3'd4);
  a_aw_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i |-> aw_i.size <= 3'd4);
  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i |-> ar_i.burst != 2'b11);
  a_aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i |-> aw_i.burst != 2'b11);
  a_piece_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o |-> rd_piece_o.rows != '0 && rd_piece_o.rows <= RowCountW'(MaxDataFlits));
  a_one_slot_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_error_take || rd_take_i) && wr_alloc_o |-> rd_pick_i != wr_pick_i);
`endif

endmodule
