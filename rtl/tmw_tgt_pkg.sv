// Types and piece arithmetic shared by the parts of the target network interface.
package tmw_tgt_pkg;
  import tmw_pkg::*;

  // SIZES
  localparam int unsigned NumEntries = WindowDepth;  // the window's info field holds an entry index
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned InfoW = 5;
  localparam int unsigned NumReqVcs = 2;
  localparam int unsigned RowW = $clog2(MaxDataFlits);
  localparam int unsigned RowCountW = $clog2(MaxDataFlits + 1);
  localparam int unsigned OffsetW = $clog2(PieceBytes);
  localparam int unsigned WindowIndexW = $clog2(WindowDepth);
  localparam int unsigned WindowAddrW = TileW + WindowIndexW;
  localparam int unsigned AsmDepth = NumEntries * MaxDataFlits;
  localparam int unsigned AsmAddrW = $clog2(AsmDepth);
  localparam int unsigned MaxSize = $clog2(StrbW);  // AxSIZE of a full 128-bit beat

  // AXI ENCODINGS
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // PACKETS
  typedef enum logic [1:0] {
    PktGood     = 2'd0,
    PktPoisoned = 2'd1,  // head clean, a data flit hit by a double error
    PktBad      = 2'd2
  } pkt_status_e;

  // Write data flit as it is carried by the CRC: payload bytes first, then strobes
  typedef struct packed {
    logic [StrbW-1:0]    strb;
    logic [PayloadW-1:0] data;
  } data_flit_t;

  typedef struct packed {
    flit_t                         head;
    alg_e                          alg;
    logic                          unreachable;
    pkt_status_e                   status;
    data_flit_t [MaxDataFlits-1:0] data;
  } req_pkt_t;

  // WINDOW AND OUTSTANDING TABLE
  typedef struct packed {
    logic [SeqW-1:0]  seq;
    logic             pending;
    logic             write;
    logic [InfoW-1:0] info;     // pending: entry index, done write: cached response
  } window_entry_t;

  typedef struct packed {
    tile_t            src;
    logic [SlotW-1:0] tag;
    logic [SeqW-1:0]  seq;
    logic [QosW-1:0]  qos;
    logic [IdW-1:0]   axi_id;
    logic [AddrW-1:0] addr;
    logic [7:0]       len;
    logic [2:0]       size;
    logic [1:0]       burst;
    logic             lock;
    logic [3:0]       cache;
    logic [2:0]       prot;
    logic             critical;
    logic             write;
    alg_e             alg;       // executed copy
    logic [TickW-1:0] tick;      // echoed in the response
    logic             reexec;
  } entry_ctx_t;

  typedef struct packed {
    entry_ctx_t       ctx;
    logic             parked;
    logic [TickW-1:0] parked_tick;
    alg_e             parked_alg;
    logic [1:0]       resp;
    logic             nodata;       // answered without read data
    logic             swept;        // ended by a slave reset
  } entry_view_t;

  // Write job: the AW attributes and every data flit of the piece
  typedef struct packed {
    tmw_axi_pkg::tgt128_ax_t       ax;
    data_flit_t [MaxDataFlits-1:0] data;
  } write_job_t;

  // Response or NACK waiting for injection
  typedef struct packed {
    head_t                head;
    logic                 dual;   // one copy on each algorithm
    logic [RowCountW-1:0] rows;   // data flits from the assembly buffer
    logic [EntryW-1:0]    entry;
  } rsp_desc_t;

  // PIECE ARITHMETIC
  // A piece is at most one 64-byte window. INCR and WRAP pieces carry the
  // window rows they touch, in the order the burst visits them, and FIXED
  // pieces one beat per data flit.
  function automatic logic [12:0] piece_bytes(logic [7:0] len, logic [2:0] size);
    return 13'({5'd0, len} + 13'd1) << size;
  endfunction

  function automatic logic piece_legal(logic [OffsetW-1:0] offset, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst);
    logic [12:0] bytes;
    logic [12:0] aligned;
    logic        legal;
    bytes   = piece_bytes(len, size);
    aligned = 13'(offset) & ~((13'd1 << size) - 13'd1);
    legal   = size <= 3'(MaxSize);
    unique case (burst)
      BurstFixed: legal = legal && len < 8'(MaxDataFlits);
      BurstIncr: legal = legal && aligned + bytes <= 13'(PieceBytes);
      BurstWrap: begin
        legal = legal && (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)
            && bytes <= 13'(PieceBytes) && 13'(offset) == aligned;
      end
      default: legal = 1'b0;
    endcase
    return legal;
  endfunction

  // Rows of the window that a wrapping burst cycles through, minus one
  function automatic logic [RowW-1:0] wrap_rows_m1(logic [7:0] len, logic [2:0] size);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [12:0] last;  // only its row bits count
    /* verilator lint_on UNUSEDSIGNAL */
    last = piece_bytes(len, size) - 13'd1;
    return last[OffsetW-1:OffsetW-RowW];
  endfunction

  function automatic logic [RowCountW-1:0] piece_rows(logic [OffsetW-1:0] offset, logic [7:0] len,
                                                      logic [2:0] size, logic [1:0] burst);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [12:0] last;  // only its row bits count
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RowW-1:0] first_row;
    first_row = offset[OffsetW-1:OffsetW-RowW];
    last = (13'(offset) & ~((13'd1 << size) - 13'd1)) + piece_bytes(len, size) - 13'd1;
    unique case (burst)
      BurstFixed: return RowCountW'(len) + 1'b1;
      BurstWrap:  return RowCountW'(wrap_rows_m1(len, size)) + 1'b1;
      default:    return RowCountW'(last[OffsetW-1:OffsetW-RowW] - first_row) + 1'b1;
    endcase
  endfunction

  // Window offset of the beat after the one at offset
  function automatic logic [OffsetW-1:0] next_offset(logic [OffsetW-1:0] offset, logic [7:0] len,
                                                     logic [2:0] size, logic [1:0] burst);
    logic [OffsetW-1:0] step;
    logic [OffsetW-1:0] mask;
    logic [OffsetW-1:0] aligned;
    logic [OffsetW-1:0] wrap_mask;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       12:0] bytes_m1;  // a wrapping piece fits the window
    /* verilator lint_on UNUSEDSIGNAL */
    step = OffsetW'(1) << size;
    mask = step - 1'b1;
    aligned = offset & ~mask;
    bytes_m1 = piece_bytes(len, size) - 13'd1;
    wrap_mask = bytes_m1[OffsetW-1:0];
    unique case (burst)
      BurstFixed: return offset;
      BurstWrap:  return (offset & ~wrap_mask) | ((aligned + step) & wrap_mask);
      default:    return aligned + step;
    endcase
  endfunction

  // Data flit of the piece that holds the beat in window row row
  function automatic logic [RowW-1:0] flit_of(logic [RowW-1:0] row, logic [RowW-1:0] first_row,
                                              logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                              logic [RowW-1:0] beat);
    logic [RowW-1:0] rows_mask;
    rows_mask = (burst == BurstWrap) ? wrap_rows_m1(len, size) : '1;
    if (burst == BurstFixed) return beat;
    return (row - first_row) & rows_mask;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row_of(logic [OffsetW-1:0] offset);  // lane bits unused
    return offset[OffsetW-1:OffsetW-RowW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte lanes of a beat on the 128-bit bus
  function automatic logic [StrbW-1:0] lane_mask(logic [3:0] offset, logic [2:0] size);
    logic [StrbW-1:0] ones;
    logic [3:0] aligned;
    ones = StrbW'((32'd1 << (32'd1 << size)) - 32'd1);
    aligned = offset & ~4'((32'd1 << size) - 32'd1);
    return ones << aligned;
  endfunction

  // Byte lanes a read beat carries: those of its AxSIZE container from the
  // beat address on, so an unaligned first beat leaves out the bytes below it
  function automatic logic [StrbW-1:0] carried_lanes(logic [3:0] offset, logic [2:0] size);
    return lane_mask(offset, size) & ~((StrbW'(1) << offset) - 1'b1);
  endfunction

  function automatic logic [PayloadW-1:0] byte_mask(logic [StrbW-1:0] strb);
    logic [PayloadW-1:0] mask;
    for (int i = 0; i < StrbW; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  function automatic alg_e other_alg(alg_e alg);
    return (alg == AlgXy) ? AlgYx : AlgXy;
  endfunction

endpackage
