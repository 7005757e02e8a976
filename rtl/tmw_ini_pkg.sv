// Types shared by the parts of the initiator network interface and the reorder unit.
package tmw_ini_pkg;
  import tmw_pkg::*;

  // SIZES
  localparam int unsigned RowW = $clog2(MaxDataFlits);  // data flit row inside a 64-byte window
  localparam int unsigned RowCountW = $clog2(MaxDataFlits + 1);
  localparam int unsigned RamDepth = NumSlots * MaxDataFlits;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned OffsetW = $clog2(PieceBytes);
  localparam int unsigned BeatsW = 9;  // up to 256 beats of one AXI burst
  localparam int unsigned RetainW = PayloadW + StrbW;

  // AXI ENCODINGS
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // One request piece: the attributes a packet carries and the layout of its data flits
  typedef struct packed {
    tile_t           dst;
    logic [IdW-1:0]  axi_id;
    logic [AddrW-1:0] addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic            lock;
    logic [3:0]      cache;
    logic [2:0]      prot;
    logic [QosW-1:0] qos;
    logic            critical;
    logic            write;
    logic [RowW-1:0] first_row;
    logic [RowCountW-1:0] rows;  // data flits of the write request or of the read response
  } piece_t;

  // What the release needs to put one slot back on the AXI port
  typedef struct packed {
    logic [IdW-1:0]   axi_id;
    logic [7:0]       beats_m1;
    logic [OffsetW-1:0] offset;
    logic [2:0]       size;
    logic             fixed;
    logic             wrap;
    logic             last;      // last slot of its AXI burst
  } release_info_t;

  // Work order of the write data path, one per slot in AW order
  typedef struct packed {
    logic [SlotW-1:0]   slot;
    logic [BeatsW-1:0]  beats;
    logic [OffsetW-1:0] offset;
    logic [2:0]         size;
    logic               fixed;
    logic [OffsetW-1:0] mask;       // offsets the beats step through
    logic               first_late; // a WRAP from inside a row ends in its first row
    logic               discard;    // error burst, beats are taken and dropped
    logic               burst_last; // the burst's last beat belongs to this order
  } wdata_order_t;

  // Re-send kinds offered by the slot table
  typedef struct packed {
    logic              resend;   // after the first failure
    logic              repeat_rd;  // younger read repeated after a re-executed one
    logic [1:0]        early;    // early copies, index alg_e
  } resend_kind_t;

  // Candidate for a send out of the slot table: a held write or a re-send
  typedef struct packed {
    logic [SlotW-1:0] slot;
    piece_t           piece;
    logic [31:0]      data_crc;  // CRC register over the data flits from a zero start
    logic [SeqW-1:0]  seq;
    resend_kind_t     kind;
    logic             attempt;
    alg_e             last_alg;
  } send_cand_t;

  // Send event from the injection point to the slot table
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic             fresh;
    logic             early;     // re-send of early copies, an outstanding copy keeps its state
    logic [1:0]       plan;      // copies put out, index alg_e
    logic             attempt;
    logic             floor;     // move the acceptance floor to this send
    logic [TickW-1:0] tick;
    logic [SeqW-1:0]  seq;
  } send_event_t;

  // Response or NACK head offered by the reorder unit to the slot table
  typedef struct packed {
    head_t               head;
    alg_e                copy_alg;  // algorithm of the request copy answered
    logic [RowCountW-1:0] data_flits;
    logic                young;     // younger than the lifetime in the cycle of the offer
  } rsp_offer_t;

  // HELPERS
  function automatic logic [StrbW-1:0] lane_mask(logic [3:0] offset, logic [2:0] size);
    logic [StrbW-1:0] ones;
    logic [3:0] aligned;
    ones = StrbW'((32'd1 << (32'd1 << size)) - 32'd1);
    aligned = offset & ~4'((32'd1 << size) - 32'd1);
    return ones << aligned;
  endfunction

  function automatic logic [PayloadW-1:0] byte_mask(logic [StrbW-1:0] strb);
    logic [PayloadW-1:0] mask;
    for (int i = 0; i < StrbW; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  // Window offsets a piece's beats step through, minus one: the wrap container
  // of a WRAP piece, else the whole window. A wrapping length is one less than
  // a power of two, so the container needs no adder.
  function automatic logic [OffsetW-1:0] step_mask(logic wrap, logic [7:0] len, logic [2:0] size);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OffsetW+7:0] bytes_m1;  // a WRAP piece fits the window
    /* verilator lint_on UNUSEDSIGNAL */
    bytes_m1 = ((OffsetW + 8)'(len) << size) | (OffsetW + 8)'((32'd1 << size) - 32'd1);
    return wrap ? bytes_m1[OffsetW-1:0] : '1;
  endfunction

  // Offset of the beat after the one at offset
  function automatic logic [OffsetW-1:0] next_offset(logic [OffsetW-1:0] offset, logic [2:0] size,
                                                     logic [OffsetW-1:0] mask);
    logic [OffsetW-1:0] step;
    step = OffsetW'(1) << size;
    return (offset & ~mask) | (((offset & ~(step - 1'b1)) + step) & mask);
  endfunction

  // Data flits of a piece: one a beat for FIXED, the rows of the container for
  // WRAP, else the rows its bytes touch
  function automatic logic [RowCountW-1:0] piece_rows(logic [OffsetW-1:0] offset, logic [7:0] len,
                                                      logic [2:0] size, logic [1:0] burst);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OffsetW+8:0] last_byte;  // its row alone counts
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OffsetW-1:0] aligned;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OffsetW-1:0] container;  // its row bits alone count
    /* verilator lint_on UNUSEDSIGNAL */
    aligned = offset & ~OffsetW'((32'd1 << size) - 32'd1);
    last_byte = (OffsetW + 9)'(aligned) + ((OffsetW + 9)'(len) << size) + (OffsetW + 9)'((32'd1 << size) - 32'd1);
    container = step_mask(1'b1, len, size);
    if (burst == BurstFixed) return RowCountW'(len) + 1'b1;
    if (burst == BurstWrap) return RowCountW'(container[OffsetW-1:OffsetW-RowW]) + 1'b1;
    return RowCountW'(last_byte[OffsetW-1:OffsetW-RowW]) - RowCountW'(offset[OffsetW-1:OffsetW-RowW]) + 1'b1;
  endfunction

  // Rows a WRAP piece cycles through, minus one, else all ones. The data flits
  // of a piece visit the window rows from its first row up, and those of a
  // WRAP piece go back to the container's base row after its top.
  function automatic logic [RowW-1:0] row_mask(logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OffsetW-1:0] container;  // its row bits alone count
    /* verilator lint_on UNUSEDSIGNAL */
    container = step_mask(burst == BurstWrap, len, size);
    return container[OffsetW-1:OffsetW-RowW];
  endfunction

  function automatic logic [RamAddrW-1:0] ram_row(logic [SlotW-1:0] slot, logic [RowW-1:0] row);
    return {slot, row};
  endfunction

  // Signed distance of two sequence numbers of one destination, both live
  function automatic logic seq_before(logic [SeqW-1:0] a, logic [SeqW-1:0] b);
    logic [SeqW-1:0] diff;
    diff = a - b;
    return diff[SeqW-1];
  endfunction

endpackage
