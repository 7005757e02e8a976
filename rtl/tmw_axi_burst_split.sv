// Splits one wide burst into the narrow bursts that carry the same bytes in the same order.
module tmw_axi_burst_split #(
  parameter int unsigned AddrW = tmw_pkg::AddrW,
  parameter int unsigned NarrowSize = 3,  // log2 of the narrow port's bytes
  parameter int unsigned WideSize = 7,    // log2 of the wide port's bytes
  parameter bit DropCutLock = 1'b0       // a locked burst that needs pieces leaves as one, flagged
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // WIDE BURST
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [AddrW-1:0] in_addr_i,
  input  logic [7:0]       in_len_i,
  input  logic [2:0]       in_size_i,
  input  logic [1:0]       in_burst_i,
  input  logic             in_lock_i,
  // NARROW PIECES
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [AddrW-1:0] out_addr_o,
  output logic [7:0]       out_len_o,
  output logic [2:0]       out_size_o,
  output logic [1:0]       out_burst_o,
  output logic             out_lock_o,
  output logic             out_first_o,      // first piece of its burst
  output logic             out_last_o,       // last piece of its burst
  output logic [7:0]       out_pieces_m1_o,  // pieces of the burst minus one, valid on the first
  output logic             out_cut_lock_o    // locked burst that needs pieces, valid on the first
);

  import tmw_conv_pkg::*;

  localparam int unsigned BeatsW = 9;  // up to 256 beats
  localparam int unsigned RatioW =
      (WideSize > NarrowSize) ? $clog2(WideSize - NarrowSize + 1) : 1;
  localparam int unsigned IncrPieceBytes = 256 << NarrowSize;

  typedef logic [BeatsW-1:0] beats_t;

  // STATE OF A BURST IN PIECES
  // The burst is taken with its first piece and held here, so the master sees the address
  // accepted before the later pieces and can send the data they wait for.
  logic       busy_q;
  page_addr_t addr_q;
  beats_t     left_q;
  logic [AddrW-1:0] start_q;
  logic [7:0] len_q;
  logic [2:0] size_q;
  logic [1:0] burst_q;
  logic       lock_q;

  // PIECE
  // The piece is worked out twice, from the port for the first piece of a burst and from the
  // registers for the later ones, and busy_q picks the result. The fields of the port then
  // reach the arithmetic without the select and its load, because the port has least time.
  typedef struct packed {
    logic              split;
    logic [RatioW-1:0] ratio_log;   // size minus the narrow size, at most the wide size's
    page_addr_t        mask;
    beats_t            first_m1;    // narrow beats in the first wide beat of the piece, minus one
    beats_t            left_m1;
    beats_t            step_m1;
    beats_t            piece_m1;    // wide beats of the piece, minus one
    beats_t            left_next;   // wide beats left after such a piece
    logic [7:0]        wrap_above;  // beats of a wrapping burst above its start
    logic              wrap_whole;
    logic              incr_full;   // an INCR piece of the most narrow beats, more pieces follow
    page_addr_t        next;
    logic [7:0]        pieces_m1;
    beats_t            narrow_beats;
    logic              cut_lock;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic              last;
  } piece_t;

  function automatic piece_t piece_of(page_addr_t cur, page_addr_t start, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock, logic busy,
                                      beats_t left);
    piece_t     piece;
    page_addr_t container;
    page_addr_t wide_step;
    logic [7:0] cur_beat;     // beat index of the piece's address in the burst's size
    logic [7:0] wrap_below;   // beats of a wrapping burst below its start

    piece.split = int'(size) > NarrowSize;
    piece.ratio_log = piece.split ? RatioW'(size - 3'(NarrowSize)) : '0;
    wide_step = page_addr_t'(1) << size;
    container = wide_step - page_addr_t'(1);
    piece.mask = wrap_mask(len, size);

    // Narrow beats in the first wide beat of the piece, fewer when its address is unaligned.
    // Counts minus one are kept, so they come from masks instead of adders.
    piece.first_m1 = beats_t'((container >> NarrowSize) & ~(cur >> NarrowSize));
    piece.left_m1 = busy ? left - beats_t'(1) : beats_t'(len);
    // A wrapping burst has a power of two beats, so the wrap top lies len minus the start
    // beat away, and the beats below the start are len AND the start beat
    cur_beat = 8'(cur >> size);
    wrap_below = len & cur_beat;
    piece.wrap_above = len & ~cur_beat;
    piece.wrap_whole = int'(piece.ratio_log) <= 4 && (len >> (3'd4 - 3'(piece.ratio_log))) == '0;
    piece.incr_full = (piece.left_m1 >> (4'd8 - 4'(piece.ratio_log))) != '0;

    // The next address and count matter only when more pieces follow, so they are taken for
    // a full piece and need no comparison with what is left. A full INCR piece ends on a
    // wide container boundary, a full WRAP piece at the top of the wrap. The piece length
    // reaches the port in the same cycle as the address, so it is built without a comparator
    // or an adder: an INCR piece saturates at the most beats, the first piece of a split WRAP
    // ends at the wrap top and the second takes the rest, and the narrow beats of a partial
    // first wide beat fill the low bits that the shift leaves free.
    piece.step_m1 = piece.left_m1;
    piece.piece_m1 = piece.left_m1;
    piece.left_next = '0;
    piece.next = cur;
    piece.pieces_m1 = '0;
    case (burst)
      BurstFixed: begin
        piece.step_m1 = '0;
        piece.piece_m1 = '0;
        piece.left_next = piece.left_m1;
        piece.next = start;
        piece.pieces_m1 = len;
      end
      BurstWrap: begin
        if (!piece.wrap_whole) begin
          piece.step_m1 = beats_t'(piece.wrap_above);
          piece.piece_m1 = busy ? piece.left_m1 : beats_t'(piece.wrap_above);
          piece.left_next = beats_t'(wrap_below);
          piece.next = cur & ~piece.mask;
          piece.pieces_m1 = 8'((start & piece.mask) != '0);
        end
      end
      default: begin
        piece.step_m1 = beats_t'(255) >> piece.ratio_log;
        piece.piece_m1 = piece.incr_full ? piece.step_m1 : piece.left_m1;
        // Beats left minus one piece, from the count minus one, so a first piece from the
        // port takes one subtraction
        piece.left_next = piece.left_m1 - (beats_t'(255) >> piece.ratio_log);
        piece.next = (cur & ~container) + page_addr_t'(IncrPieceBytes);
        // A piece holds 2**(8 - ratio_log) wide beats, so the count needs no adder from the port
        piece.pieces_m1 = len >> (4'd8 - 4'(piece.ratio_log));
      end
    endcase
    piece.narrow_beats = piece.first_m1 + (piece.piece_m1 << piece.ratio_log) + beats_t'(1);

    // A locked burst that needs several pieces can no longer be exclusive. With DropCutLock
    // set it leaves as its first piece alone, flagged, so the user can end it as a failed
    // exclusive. The test is the same as pieces > 1, without the division of the INCR count.
    case (burst)
      BurstFixed: piece.cut_lock = len != '0;
      BurstWrap:  piece.cut_lock = !piece.wrap_whole && (start & piece.mask) != '0;
      default:    piece.cut_lock = (len >> (4'd8 - 4'(piece.ratio_log))) != '0;
    endcase
    piece.cut_lock = piece.cut_lock && piece.split && lock;

    if (!piece.split) begin
      piece.len       = len;
      piece.size      = size;
      piece.burst     = burst;
      piece.lock      = lock;
      piece.last      = 1'b1;
      piece.pieces_m1 = '0;
    end else begin
      piece.len   = 8'((piece.piece_m1 << piece.ratio_log) | piece.first_m1);
      piece.size  = 3'(NarrowSize);
      piece.burst = (burst == BurstWrap && piece.wrap_whole) ? BurstWrap : BurstIncr;
      piece.lock  = lock && !piece.cut_lock;
      piece.last  = (burst == BurstWrap && (piece.wrap_whole || busy || piece.wrap_above == len))
          || (burst == BurstFixed && piece.left_m1 == '0)
          || (burst != BurstFixed && burst != BurstWrap && !piece.incr_full)
          || (DropCutLock && piece.cut_lock);
    end
    return piece;
  endfunction

  // Fields of the piece that only the checks read
  /* verilator lint_off UNUSEDSIGNAL */
  piece_t piece_port;
  piece_t piece_held;
  piece_t piece;
  /* verilator lint_on UNUSEDSIGNAL */

  assign piece_port = piece_of(in_addr_i[PageW-1:0], in_addr_i[PageW-1:0], in_len_i, in_size_i, in_burst_i,
                               in_lock_i, 1'b0, left_q);
  assign piece_held = piece_of(addr_q, start_q[PageW-1:0], len_q, size_q, burst_q, lock_q, 1'b1, left_q);
  assign piece = busy_q ? piece_held : piece_port;

  // OUTPUT
  always_comb begin
    out_valid_o     = busy_q || in_valid_i;
    out_addr_o      = busy_q ? {start_q[AddrW-1:PageW], addr_q} : in_addr_i;
    out_first_o     = !busy_q;
    out_cut_lock_o  = piece.cut_lock;
    out_len_o       = piece.len;
    out_size_o      = piece.size;
    out_burst_o     = piece.burst;
    out_lock_o      = piece.lock;
    out_last_o      = piece.last;
    out_pieces_m1_o = piece.pieces_m1;
  end

  assign in_ready_o = !busy_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      addr_q  <= '0;
      left_q  <= '0;
      start_q <= '0;
      len_q   <= '0;
      size_q  <= '0;
      burst_q <= '0;
      lock_q  <= 1'b0;
    end else begin
      // Only busy_q waits for the valid of the port. The other registers are read only
      // while busy_q is set, so they load in every idle cycle and on every taken piece,
      // which keeps the port's valid off their enables.
      if (out_valid_o && out_ready_i) busy_q <= !out_last_o;
      if (!busy_q || out_ready_i) begin
        addr_q <= piece.next;
        left_q <= piece.left_next;
      end
      if (!busy_q) begin
        start_q <= in_addr_i;
        len_q   <= in_len_i;
        size_q  <= in_size_i;
        burst_q <= in_burst_i;
        lock_q  <= in_lock_i;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_size_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> 32'(busy_q ? size_q : in_size_i) <= WideSize);
  a_piece_within_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && piece.split |-> piece.piece_m1 == ((piece.left_m1 < piece.step_m1) ? piece.left_m1
                                                                                       : piece.step_m1));
  a_cut_lock_is_pieces :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && piece.split && (busy_q ? lock_q : in_lock_i) |-> piece.cut_lock == (piece.pieces_m1 != '0));
  a_pieces_cover_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && piece.split && !busy_q && in_burst_i != BurstFixed && in_burst_i != BurstWrap |->
      (32'(piece.pieces_m1) << (8 - piece.ratio_log)) <= 32'(in_len_i)
      && ((32'(piece.pieces_m1) + 32'd1) << (8 - piece.ratio_log)) > 32'(in_len_i));
  a_narrow_len_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && piece.split |-> piece.narrow_beats <= beats_t'(256) && piece.narrow_beats != '0);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable({out_addr_o, out_len_o, out_size_o, out_burst_o}));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
