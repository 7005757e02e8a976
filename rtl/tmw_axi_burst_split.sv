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

  logic [AddrW-1:0] start;
  logic [7:0] len;
  logic [2:0] size;
  logic [1:0] burst;
  logic       lock;

  assign start = busy_q ? start_q : in_addr_i;
  assign len   = busy_q ? len_q : in_len_i;
  assign size  = busy_q ? size_q : in_size_i;
  assign burst = busy_q ? burst_q : in_burst_i;
  assign lock  = busy_q ? lock_q : in_lock_i;

  // PIECE
  page_addr_t cur;
  logic [RatioW-1:0] ratio_log;  // size minus the narrow size, at most the wide size's
  logic       split;
  page_addr_t container;
  page_addr_t mask;
  page_addr_t wide_step;
  beats_t     first_m1;     // narrow beats in the first wide beat of the piece, minus one
  beats_t     left_m1;
  beats_t     step_m1;
  beats_t     piece_m1;     // wide beats of the piece, minus one
  beats_t     left_next;    // wide beats left after such a piece
  logic [7:0] cur_beat;     // beat index of the piece's address in the burst's size
  logic [7:0] wrap_below;   // beats of a wrapping burst below its start
  logic [7:0] wrap_above;   // beats of a wrapping burst above its start
  beats_t     narrow_beats;
  logic       wrap_whole;
  logic       incr_full;    // an INCR piece of the most narrow beats, more pieces follow
  page_addr_t next;
  logic [7:0] pieces_m1;

  always_comb begin
    cur = busy_q ? addr_q : start[PageW-1:0];
    split = int'(size) > NarrowSize;
    ratio_log = split ? RatioW'(size - 3'(NarrowSize)) : '0;
    wide_step = page_addr_t'(1) << size;
    container = wide_step - page_addr_t'(1);
    mask = wrap_mask(len, size);

    // Narrow beats in the first wide beat of the piece, fewer when its address is unaligned.
    // Counts minus one are kept, so they come from masks instead of adders.
    first_m1 = beats_t'((container >> NarrowSize) & ~(cur >> NarrowSize));
    left_m1 = busy_q ? left_q - beats_t'(1) : beats_t'(len);
    // A wrapping burst has a power of two beats, so the wrap top lies len minus the start
    // beat away, and the beats below the start are len AND the start beat
    cur_beat = 8'(cur >> size);
    wrap_below = len & cur_beat;
    wrap_above = len & ~cur_beat;
    wrap_whole = int'(ratio_log) <= 4 && (len >> (3'd4 - 3'(ratio_log))) == '0;
    incr_full = (left_m1 >> (4'd8 - 4'(ratio_log))) != '0;

    // The next address and count matter only when more pieces follow, so they are taken for
    // a full piece and need no comparison with what is left. A full INCR piece ends on a
    // wide container boundary, a full WRAP piece at the top of the wrap. The piece length
    // reaches the port in the same cycle as the address, so it is built without a comparator
    // or an adder: an INCR piece saturates at the most beats, the first piece of a split WRAP
    // ends at the wrap top and the second takes the rest, and the narrow beats of a partial
    // first wide beat fill the low bits that the shift leaves free.
    step_m1 = left_m1;
    piece_m1 = left_m1;
    left_next = '0;
    next = cur;
    pieces_m1 = '0;
    case (burst)
      BurstFixed: begin
        step_m1 = '0;
        piece_m1 = '0;
        left_next = left_m1;
        next = start[PageW-1:0];
        pieces_m1 = len;
      end
      BurstWrap: begin
        if (!wrap_whole) begin
          step_m1 = beats_t'(wrap_above);
          piece_m1 = busy_q ? left_m1 : beats_t'(wrap_above);
          left_next = beats_t'(wrap_below);
          next = cur & ~mask;
          pieces_m1 = 8'((start[PageW-1:0] & mask) != '0);
        end
      end
      default: begin
        step_m1 = beats_t'(255) >> ratio_log;
        piece_m1 = incr_full ? step_m1 : left_m1;
        // Beats left minus one piece, from the count minus one, so a first piece from the
        // port takes one subtraction
        left_next = left_m1 - (beats_t'(255) >> ratio_log);
        next = (cur & ~container) + page_addr_t'(IncrPieceBytes);
        // A piece holds 2**(8 - ratio_log) wide beats, so the count needs no adder from the port
        pieces_m1 = len >> (4'd8 - 4'(ratio_log));
      end
    endcase
    narrow_beats = first_m1 + (piece_m1 << ratio_log) + beats_t'(1);
  end

  // OUTPUT
  // A locked burst that needs several pieces can no longer be exclusive. With DropCutLock set
  // it leaves as its first piece alone, flagged, so the user can end it as a failed exclusive.
  logic cut_lock;

  // The same test as pieces > 1, without the division of the INCR count
  always_comb begin
    case (burst)
      BurstFixed: cut_lock = len != '0;
      BurstWrap:  cut_lock = !wrap_whole && (start[PageW-1:0] & mask) != '0;
      default:    cut_lock = (len >> (4'd8 - 4'(ratio_log))) != '0;
    endcase
    cut_lock = cut_lock && split && lock;
  end

  always_comb begin
    out_valid_o = busy_q || in_valid_i;
    out_addr_o  = {start[AddrW-1:PageW], cur};
    out_first_o = !busy_q;
    out_cut_lock_o = cut_lock;
    if (!split) begin
      out_len_o       = len;
      out_size_o      = size;
      out_burst_o     = burst;
      out_lock_o      = lock;
      out_last_o      = 1'b1;
      out_pieces_m1_o = '0;
    end else begin
      out_len_o       = 8'((piece_m1 << ratio_log) | first_m1);
      out_size_o      = 3'(NarrowSize);
      out_burst_o     = (burst == BurstWrap && wrap_whole) ? BurstWrap : BurstIncr;
      out_lock_o      = lock && !cut_lock;
      out_last_o      = (burst == BurstWrap && (wrap_whole || busy_q || wrap_above == len))
          || (burst == BurstFixed && left_m1 == '0)
          || (burst != BurstFixed && burst != BurstWrap && !incr_full)
          || (DropCutLock && cut_lock);
      out_pieces_m1_o = pieces_m1;
    end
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
        addr_q <= next;
        left_q <= left_next;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> int'(size) <= WideSize);
  a_piece_within_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && split |-> piece_m1 == ((left_m1 < step_m1) ? left_m1 : step_m1));
  a_cut_lock_is_pieces :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && split && lock |-> cut_lock == (pieces_m1 != '0));
  a_pieces_cover_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && split && !busy_q && burst != BurstFixed && burst != BurstWrap |->
      (32'(pieces_m1) << (8 - ratio_log)) <= 32'(len)
      && ((32'(pieces_m1) + 32'd1) << (8 - ratio_log)) > 32'(len));
  a_narrow_len_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && split |-> narrow_beats <= beats_t'(256) && narrow_beats != '0);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable({out_addr_o, out_len_o, out_size_o, out_burst_o}));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
