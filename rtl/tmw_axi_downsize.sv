// AXI4 width converter from a wide master port to a narrow slave port.
module tmw_axi_downsize #(
  parameter int unsigned WideW = 256,
  parameter int unsigned NarrowW = 128,
  parameter int unsigned IdW = tmw_pkg::IdW,
  parameter int unsigned AddrW = tmw_pkg::AddrW,
  parameter int unsigned NumIdLanes = 8,  // IDs with reads or writes in flight at once
  parameter int unsigned MaxReads = 48,
  parameter int unsigned MaxWrites = 48,
  parameter int unsigned MaxPieces = 4,   // write pieces accepted ahead of their data
  parameter bit AwRegister = 1'b0,       // take the wide AW from a register, a cycle late
  parameter type wide_req_t = tmw_axi_pkg::ini256_req_t,
  parameter type wide_rsp_t = tmw_axi_pkg::ini256_rsp_t,
  parameter type narrow_req_t = tmw_axi_pkg::ini128_req_t,
  parameter type narrow_rsp_t = tmw_axi_pkg::ini128_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  wide_req_t   wide_req_i,
  output wide_rsp_t   wide_rsp_o,
  output narrow_req_t narrow_req_o,
  input  narrow_rsp_t narrow_rsp_i,
  // A burst is between its pieces: the address on offer, and more after it, continue it
  output logic        aw_cont_o,
  output logic        ar_cont_o,
  // The narrow side takes new transfers. A failed exclusive write, which ends here, and its
  // data are taken only while it does.
  input  logic        narrow_open_i
);

  import tmw_conv_pkg::*;

  localparam int unsigned NarrowBytes = NarrowW / 8;
  localparam int unsigned Ratio = WideW / NarrowW;
  localparam int unsigned NarrowSize = $clog2(NarrowBytes);
  localparam int unsigned WideOffW = $clog2(WideW / 8);
  localparam int unsigned GroupW = $clog2(Ratio);
  localparam int unsigned LaneW = (NumIdLanes > 1) ? $clog2(NumIdLanes) : 1;

  // One narrow piece of a write, for its data beats
  typedef struct packed {
    page_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;        // narrow size of the piece
    logic [1:0] burst;
    page_addr_t mask;
    logic [2:0] wide_size;   // size of the wide burst
    logic       last_piece;
  } wpiece_t;

  // One wide read, walked at the narrow size
  typedef struct packed {
    page_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    page_addr_t mask;
    logic       first_end;    // the first narrow beat ends a wide beat
    logic       first_final;  // and the burst
  } rwalk_t;

  typedef logic [GroupW-1:0] group_t;

  // Wide beat ends when the next narrow address leaves its container, which is when every
  // address bit of the container above the narrow size is set. The test needs no adder, so
  // it can follow the address arithmetic of the beat before.
  function automatic logic ends_container(page_addr_t addr, logic [2:0] wide_size);
    page_addr_t groups;
    groups = ((page_addr_t'(1) << wide_size) - page_addr_t'(1)) & ~page_addr_t'(NarrowBytes - 1);
    return (int'(wide_size) <= NarrowSize) || ((addr & groups) == groups);
  endfunction

  // WIDE WRITE ADDRESS REGISTER
  // With AwRegister set, the wide AW is taken from a copy registered one cycle after it is
  // offered, and AWREADY rises only from that cycle on. AWREADY then starts from registers
  // and the input budget of the port ends at the copy. A slice that took the address ahead
  // would break the reset rules of the port, because the crossing could not answer it.
  // Addresses follow at most every other cycle.
  wide_req_t wide_req;
  wide_rsp_t wide_rsp;

  if (AwRegister) begin : g_aw_register
    logic aw_seen_q;  // the offer was on the port in the last cycle and not taken
    logic [$bits(wide_req_i.aw)-1:0] aw_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_seen_q <= 1'b0;
      end else begin
        aw_seen_q <= wide_req_i.aw_valid && !wide_rsp_o.aw_ready;
      end
    end

    // The copy is taken on every edge and used only behind aw_seen_q
    always_ff @(posedge clk_i) begin
      aw_copy_q <= wide_req_i.aw;
    end

    always_comb begin
      wide_req            = wide_req_i;
      wide_req.aw_valid   = aw_seen_q;
      wide_req.aw         = aw_copy_q;
      wide_rsp_o          = wide_rsp;
      wide_rsp_o.aw_ready = aw_seen_q && wide_rsp.aw_ready;
    end
  end else begin : g_aw_direct
    assign wide_req   = wide_req_i;
    assign wide_rsp_o = wide_rsp;
  end

  narrow_req_t narrow_req;
  narrow_rsp_t narrow_rsp;

  assign narrow_req_o = narrow_req;
  assign narrow_rsp   = narrow_rsp_i;

  // WRITE ADDRESS
  logic [7:0] aw_len;
  logic [2:0] aw_size;
  logic [1:0] aw_burst;
  logic       aw_lock;
  logic [AddrW-1:0] aw_addr;
  logic       aw_valid;
  logic       aw_ready;
  logic       aw_first;
  logic       aw_last;
  logic [7:0] aw_pieces_m1;
  logic       bq_full;
  logic       wq_full;
  logic       wq_empty;
  logic       wq_pop;
  wpiece_t    wq_head;
  logic       aw_fire;
  logic       aw_cut_lock;
  logic       aw_drop;       // failed exclusive on offer, ended here
  logic       aw_drop_ready;
  logic       aw_drop_take;
  logic       aw_lock_wait;  // exclusive write on offer, its cut test not yet registered
  logic       aw_lock_seen_q;
  logic       aw_cut_lock_q;
  logic       drop_w_q;      // taking and dropping the data of a failed exclusive
  logic       drop_w_take;
  logic       drop_b_q;      // its OKAY is owed
  logic [IdW-1:0] drop_id_q;
  logic       bq_empty;
  // The piece count is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MaxPieces+1)-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tmw_axi_burst_split #(
    .AddrW      (AddrW),
    .NarrowSize (NarrowSize),
    .WideSize   (WideOffW),
    .DropCutLock(1'b1)
  ) u_aw_split (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (wide_req.aw_valid),
    .in_ready_o     (wide_rsp.aw_ready),
    .in_addr_i      (wide_req.aw.addr),
    .in_len_i       (wide_req.aw.len),
    .in_size_i      (wide_req.aw.size),
    .in_burst_i     (wide_req.aw.burst),
    .in_lock_i      (wide_req.aw.lock),
    .out_valid_o    (aw_valid),
    .out_ready_i    (aw_ready),
    .out_addr_o     (aw_addr),
    .out_len_o      (aw_len),
    .out_size_o     (aw_size),
    .out_burst_o    (aw_burst),
    .out_lock_o     (aw_lock),
    .out_first_o    (aw_first),
    .out_last_o     (aw_last),
    .out_pieces_m1_o(aw_pieces_m1),
    .out_cut_lock_o (aw_cut_lock)
  );

  // Fields that pass unchanged come from the held burst after its first piece
  logic [$bits(wide_req.aw)-1:0] aw_hold_q;
  logic [2:0] aw_wide_size_q;
  logic [2:0] aw_wide_size;
  page_addr_t aw_wide_mask_q;
  page_addr_t aw_wide_mask;

  always_ff @(posedge clk_i) begin
    if (aw_fire && aw_first) begin
      aw_hold_q      <= wide_req.aw;
      aw_wide_size_q <= wide_req.aw.size;
      aw_wide_mask_q <= aw_wide_mask;
    end
  end

  assign aw_wide_size = aw_first ? wide_req.aw.size : aw_wide_size_q;

  // A piece that wraps covers the same bytes as its wide burst, so it takes the wide wrap
  // mask, which does not wait for the piece length. INCR pieces do not use it.
  assign aw_wide_mask = aw_first ? wrap_mask(wide_req.aw.len, wide_req.aw.size)
      : aw_wide_mask_q;

  always_comb begin
    narrow_req.aw       = aw_first ? wide_req.aw : aw_hold_q;
    narrow_req.aw.addr  = aw_addr;
    narrow_req.aw.len   = aw_len;
    narrow_req.aw.size  = aw_size;
    narrow_req.aw.burst = aw_burst;
    narrow_req.aw.lock  = aw_lock;
  end

  // FAILED EXCLUSIVE WRITE
  // An exclusive write that must be cut is ended here and never reaches the slave, because
  // AXI forbids a failed exclusive write to change memory. It waits until every earlier write
  // has been answered, so its data is next on the W channel and its OKAY keeps the order of
  // its ID. Later writes wait until that OKAY has left.
  // The cut test is the split's length arithmetic on the address from the port, so an
  // exclusive write waits one cycle on offer and its test is taken from a register. This keeps
  // the arithmetic out of the valid and ready of every write. AXI holds the address stable
  // while it is on offer.
  assign aw_lock_wait = aw_first && wide_req.aw.lock && !aw_lock_seen_q;
  assign aw_drop = aw_first && aw_lock_seen_q && aw_cut_lock_q;
  // The drop's ready leaves AWVALID out, so the port has no path from AWVALID to AWREADY. An
  // offer whose test is registered is still on the port. The drop also keeps the reset rules
  // of the port, so neither the address nor its data is taken while the narrow side takes
  // nothing (a fabric reset behind an initiator port).
  assign aw_drop_ready = aw_drop && !drop_w_q && !drop_b_q && bq_empty && wq_empty
      && narrow_open_i;
  assign drop_w_take = drop_w_q && narrow_open_i && wide_req.w_valid;
  assign aw_drop_take = aw_valid && aw_drop_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lock_seen_q <= 1'b0;
      aw_cut_lock_q  <= 1'b0;
    end else begin
      aw_lock_seen_q <= aw_valid && aw_first && wide_req.aw.lock && !aw_fire && !aw_drop_take;
      aw_cut_lock_q  <= aw_cut_lock;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_w_q  <= 1'b0;
      drop_b_q  <= 1'b0;
      drop_id_q <= '0;
    end else begin
      if (aw_drop_take) begin
        drop_w_q  <= 1'b1;
        drop_id_q <= wide_req.aw.id;
      end else if (drop_w_take && wide_req.w.last) begin
        drop_w_q <= 1'b0;
        drop_b_q <= 1'b1;
      end
      if (drop_b_q && wide_req.b_ready) begin
        drop_b_q <= 1'b0;
      end
    end
  end

  assign narrow_req.aw_valid = aw_valid && !aw_lock_wait && !aw_drop && !drop_w_q && !drop_b_q
      && !wq_full && !(aw_first && bq_full);
  assign aw_cont_o = !aw_first;
  assign aw_ready = aw_drop ? aw_drop_ready
      : narrow_rsp.aw_ready && !aw_lock_wait && !drop_w_q && !drop_b_q && !wq_full
      && !(aw_first && bq_full);
  assign aw_fire  = narrow_req.aw_valid && narrow_rsp.aw_ready;

  tmw_sync_fifo #(
    .data_t(wpiece_t),
    .Depth (MaxPieces)
  ) u_wpiece (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .push_i     (aw_fire),
    .push_data_i('{
        addr: aw_addr[PageW-1:0],
        len: aw_len,
        size: aw_size,
        burst: aw_burst,
        mask: aw_wide_mask,
        wide_size: aw_wide_size,
        last_piece: aw_last
    }),
    .full_o     (wq_full),
    .pop_i      (wq_pop),
    .head_o     (wq_head),
    .empty_o    (wq_empty),
    .count_o    (wq_count)
  );

  // WRITE DATA
  logic       w_first_q;
  page_addr_t w_addr_q;
  logic [7:0] w_beat_q;
  page_addr_t w_addr;
  group_t     w_group;
  logic       w_piece_end;
  logic       w_wide_end;
  logic       w_fire;

  assign w_addr      = w_first_q ? wq_head.addr : w_addr_q;
  assign w_group     = w_addr[WideOffW-1:NarrowSize];
  assign w_piece_end = w_beat_q == wq_head.len;
  assign w_wide_end  = w_piece_end || ends_container(w_addr, wq_head.wide_size);

  assign narrow_req.w.data  = wide_req.w.data[w_group*NarrowW+:NarrowW];
  assign narrow_req.w.strb  = wide_req.w.strb[w_group*NarrowBytes+:NarrowBytes];
  assign narrow_req.w.last  = w_piece_end;
  assign narrow_req.w_valid = wide_req.w_valid && !wq_empty;
  assign wide_rsp.w_ready   = (drop_w_q && narrow_open_i)
      || (narrow_rsp.w_ready && !wq_empty && w_wide_end);
  assign w_fire = narrow_req.w_valid && narrow_rsp.w_ready;
  assign wq_pop = w_fire && w_piece_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
      w_addr_q  <= '0;
      w_beat_q  <= '0;
    end else if (w_fire) begin
      w_first_q <= w_piece_end;
      w_addr_q  <= next_addr(w_addr, wq_head.size, wq_head.burst, wq_head.mask);
      w_beat_q  <= w_piece_end ? '0 : w_beat_q + 1'b1;
    end
  end

  // WRITE RESPONSE
  // Responses of the pieces of one write are merged into one, in the order of their ID. The
  // merge starts from EXOKAY, which leaves the first response as it is, so a burst kept whole
  // keeps the EXOKAY of its slave.
  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [LaneW-1:0] lane;
    logic             known;  // a write of the ID is open
    logic [1:0]       resp;
  } b_t;

  b_t         b_in;
  b_t         b_slice;
  logic       b_slice_valid;
  logic       b_slice_ready;
  logic       bq_head_valid;
  logic [LaneW-1:0] bq_lane;
  logic [8:0] bq_head;       // pieces minus one, and whether there is one piece
  logic       b_final;
  logic       b_next_final;
  logic       b_fire;
  logic       b_take;        // a response of an open write left the slice
  logic [1:0] b_resp;
  logic [NumIdLanes-1:0][7:0] b_count_q;
  logic [NumIdLanes-1:0]      b_started_q;  // a response of the lane's head write was taken
  logic [NumIdLanes-1:0]      b_final_q;    // the next one is its last
  logic [NumIdLanes-1:0][1:0] b_resp_q;
  logic             b_pop_q;       // the last response of a write left, its entry leaves now
  logic [LaneW-1:0] b_pop_lane_q;
  logic             b_hold;        // the slice's lane has that pop still to take
  logic [LaneW-1:0] bq_lookup_lane;
  logic [LaneW-1:0] rq_lookup_lane;
  logic             bq_lookup_hit;
  logic             rq_lookup_hit;
  // Status outputs of the queues that this converter does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumIdLanes-1:0] bq_lane_valid;
  logic [NumIdLanes-1:0][IdW-1:0] bq_lane_id;
  logic [NumIdLanes-1:0][8:0] bq_lane_data;
  logic [NumIdLanes-1:0] rq_lane_valid;
  logic [NumIdLanes-1:0][IdW-1:0] rq_lane_id;
  logic rq_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // The lane of a response is looked up as it enters the slice, so the pop of the queue
  // behind the slice starts from a register. The lane of an ID stays put while it has a
  // write in flight. A response whose ID has no open write passes unchanged and leaves the
  // queue alone, so the target interface counts it and drops it.
  assign b_in.id    = narrow_rsp.b.id;
  assign b_in.lane  = bq_lookup_lane;
  assign b_in.known = bq_lookup_hit;
  assign b_in.resp  = narrow_rsp.b.resp;

  tmw_skid_buffer #(
    .data_t(b_t)
  ) u_b_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (narrow_rsp.b_valid),
    .in_ready_o (narrow_req.b_ready),
    .in_data_i  (b_in),
    .out_valid_o(b_slice_valid),
    .out_ready_i(b_slice_ready),
    .out_data_o (b_slice)
  );

  tmw_id_queue #(
    .IdW     (IdW),
    .NumLanes(NumIdLanes),
    .Depth   (MaxWrites),
    .data_t      (logic [8:0]),
    .PushRegister(1'b1),
    .HeadByLane  (1'b1),
    .PopByLane   (1'b1)
  ) u_write_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (aw_fire && aw_first),
    .push_id_i    (wide_req.aw.id),
    .push_data_i  ({aw_pieces_m1, aw_pieces_m1 == '0}),
    .full_o       (bq_full),
    .head_id_i    (b_slice.id),
    .head_lane_i  (b_slice.lane),
    .lookup_id_i  (narrow_rsp.b.id),
    .lookup_lane_o(bq_lookup_lane),
    .lookup_hit_o (bq_lookup_hit),
    .head_valid_o (bq_head_valid),
    .head_lane_o  (bq_lane),
    .head_data_o  (bq_head),
    .pop_i        (b_pop_q),
    .pop_lane_i   (b_pop_lane_q),
    .lane_valid_o (bq_lane_valid),
    .lane_id_o    (bq_lane_id),
    .lane_data_o  (bq_lane_data),
    .empty_o      (bq_empty)
  );

  // Whether a response is the last of its write is known a response ahead, so the pop of the
  // write queue does not wait for a count comparison
  assign b_final = b_started_q[bq_lane] ? b_final_q[bq_lane] : bq_head[0];
  assign b_next_final = b_count_q[bq_lane] + 8'd1 == bq_head[8:1];
  assign b_resp  = merge_resp(b_resp_q[bq_lane], b_slice.resp);
  // No write is open at the slave while the OKAY of a failed exclusive is owed
  assign wide_rsp.b.id    = drop_b_q ? drop_id_q : b_slice.id;
  assign wide_rsp.b.resp  = drop_b_q ? RespOkay : b_slice.known ? b_resp : b_slice.resp;
  assign wide_rsp.b_valid = drop_b_q || (b_slice_valid && (b_final || !b_slice.known) && !b_hold);
  assign b_slice_ready = !b_hold && (b_final || !b_slice.known ? wide_req.b_ready : 1'b1);
  assign b_fire = b_slice_valid && b_slice_ready;
  assign b_take = b_fire && b_slice.known;

  // The write queue pops a cycle after the last response of a write, so its pop starts from
  // a register. A response of the same lane waits that cycle for the next head, and an
  // unknown one waits while the OKAY of a failed exclusive is on offer.
  assign b_hold = b_slice.known ? b_pop_q && b_slice.lane == b_pop_lane_q : drop_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_pop_q      <= 1'b0;
      b_pop_lane_q <= '0;
    end else begin
      b_pop_q      <= b_take && b_final;
      b_pop_lane_q <= bq_lane;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_count_q <= '0;
      b_started_q <= '0;
      b_final_q <= '0;
      b_resp_q  <= {NumIdLanes{RespExOkay}};
    end else if (b_take) begin
      b_count_q[bq_lane] <= b_final ? '0 : b_count_q[bq_lane] + 1'b1;
      b_started_q[bq_lane] <= !b_final;
      b_final_q[bq_lane] <= b_next_final;
      b_resp_q[bq_lane]  <= b_final ? RespExOkay : b_resp;
    end
  end

  // READ ADDRESS
  logic [7:0] ar_len;
  logic [2:0] ar_size;
  logic [1:0] ar_burst;
  logic       ar_lock;
  logic [AddrW-1:0] ar_addr;
  logic       ar_valid;
  logic       ar_ready;
  logic       ar_first;
  logic       rq_full;
  logic       ar_fire;
  // Read pieces need no count, their data beats are counted by address
  /* verilator lint_off UNUSEDSIGNAL */
  logic       ar_last;
  logic [7:0] ar_pieces_m1;
  logic       ar_cut_lock;  // a cut exclusive read runs as normal reads and ends OKAY
  /* verilator lint_on UNUSEDSIGNAL */

  tmw_axi_burst_split #(
    .AddrW     (AddrW),
    .NarrowSize(NarrowSize),
    .WideSize  (WideOffW)
  ) u_ar_split (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (wide_req.ar_valid),
    .in_ready_o     (wide_rsp.ar_ready),
    .in_addr_i      (wide_req.ar.addr),
    .in_len_i       (wide_req.ar.len),
    .in_size_i      (wide_req.ar.size),
    .in_burst_i     (wide_req.ar.burst),
    .in_lock_i      (wide_req.ar.lock),
    .out_valid_o    (ar_valid),
    .out_ready_i    (ar_ready),
    .out_addr_o     (ar_addr),
    .out_len_o      (ar_len),
    .out_size_o     (ar_size),
    .out_burst_o    (ar_burst),
    .out_lock_o     (ar_lock),
    .out_first_o    (ar_first),
    .out_last_o     (ar_last),
    .out_pieces_m1_o(ar_pieces_m1),
    .out_cut_lock_o (ar_cut_lock)
  );

  logic [$bits(wide_req.ar)-1:0] ar_hold_q;

  // The copy follows the port while the splitter is idle, so it holds the burst from the
  // edge its first piece is taken, without the handshake on its enable
  always_ff @(posedge clk_i) begin
    if (ar_first) begin
      ar_hold_q <= wide_req.ar;
    end
  end

  always_comb begin
    narrow_req.ar       = ar_first ? wide_req.ar : ar_hold_q;
    narrow_req.ar.addr  = ar_addr;
    narrow_req.ar.len   = ar_len;
    narrow_req.ar.size  = ar_size;
    narrow_req.ar.burst = ar_burst;
    narrow_req.ar.lock  = ar_lock;
  end

  assign narrow_req.ar_valid = ar_valid && !(ar_first && rq_full);
  assign ar_cont_o = !ar_first;
  assign ar_ready = narrow_rsp.ar_ready && !(ar_first && rq_full);
  assign ar_fire  = narrow_req.ar_valid && narrow_rsp.ar_ready;

  // READ DATA
  // Narrow beats of one wide beat gather in a buffer of their ID's lane, so the slave
  // may interleave reads of different IDs. A group that no beat of the wide beat carried
  // is zero. A beat whose ID has no open read passes as one wide beat with its own RLAST
  // and leaves the queue alone.
  typedef struct packed {
    logic [IdW-1:0]     id;
    logic [LaneW-1:0]   lane;
    logic               known;  // a read of the ID is open
    logic [NarrowW-1:0] data;
    logic [1:0]         resp;
    logic               last;
  } narrow_r_t;

  narrow_r_t  r_in;
  narrow_r_t  r_slice;
  logic       ar_first_end;
  logic       r_slice_valid;
  logic       r_slice_ready;
  logic       rq_head_valid;
  logic [LaneW-1:0] rq_lane;
  rwalk_t     rq_head;
  logic       r_split;
  page_addr_t r_addr;
  group_t     r_group;
  logic       r_wide_end;
  logic       r_final;
  logic       r_fire;
  logic [1:0] r_resp;
  page_addr_t r_next;
  logic [NumIdLanes-1:0]              r_first_q;
  page_addr_t [NumIdLanes-1:0]        r_addr_q;
  logic [NumIdLanes-1:0][7:0]         r_beat_q;
  logic [NumIdLanes-1:0]              r_end_q;    // the next narrow beat ends a wide beat
  logic [NumIdLanes-1:0]              r_final_q;  // and the burst
  logic                               r_next_end;
  logic                               r_next_final;
  logic [NumIdLanes-1:0][1:0]         r_resp_q;
  logic [NumIdLanes-1:0][WideW-1:0]   r_buffer_q;
  logic [NumIdLanes-1:0][Ratio-1:0]   r_filled_q;  // groups of the buffer written in this wide beat
  logic [Ratio-1:0]                   r_keep;
  logic [WideW-1:0]                   r_data;
  rwalk_t [NumIdLanes-1:0]            rq_lane_data;
  logic [NumIdLanes-1:0][Ratio-1:0]   r_take_of;  // groups of the wide beat that take the slice's data
  logic [Ratio-1:0]                   r_take;
  logic                               r_pop_q;       // a read ended, its entry leaves now
  logic [LaneW-1:0]                   r_pop_lane_q;
  logic                               r_hold;        // the slice's lane has that pop still to take
  logic                               r_take_beat;   // a beat of an open read left the slice

  assign r_in.id    = narrow_rsp.r.id;
  assign r_in.lane  = rq_lookup_lane;
  assign r_in.known = rq_lookup_hit;
  assign r_in.data  = narrow_rsp.r.data;
  assign r_in.resp  = narrow_rsp.r.resp;
  assign r_in.last  = narrow_rsp.r.last;

  tmw_skid_buffer #(
    .data_t(narrow_r_t)
  ) u_r_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (narrow_rsp.r_valid),
    .in_ready_o (narrow_req.r_ready),
    .in_data_i  (r_in),
    .out_valid_o(r_slice_valid),
    .out_ready_i(r_slice_ready),
    .out_data_o (r_slice)
  );

  tmw_id_queue #(
    .IdW     (IdW),
    .NumLanes(NumIdLanes),
    .Depth   (MaxReads),
    .data_t      (rwalk_t),
    .PushRegister(1'b1),
    .HeadByLane  (1'b1),
    .PopByLane   (1'b1)
  ) u_read_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (ar_fire && ar_first),
    .push_id_i    (wide_req.ar.id),
    .push_data_i  ('{
        addr: wide_req.ar.addr[PageW-1:0],
        len: wide_req.ar.len,
        size: wide_req.ar.size,
        burst: wide_req.ar.burst,
        mask: wrap_mask(wide_req.ar.len, wide_req.ar.size),
        first_end: ar_first_end,
        first_final: ar_first_end && wide_req.ar.len == '0
    }),
    .full_o       (rq_full),
    .head_id_i    (r_slice.id),
    .head_lane_i  (r_slice.lane),
    .lookup_id_i  (narrow_rsp.r.id),
    .lookup_lane_o(rq_lookup_lane),
    .lookup_hit_o (rq_lookup_hit),
    .head_valid_o (rq_head_valid),
    .head_lane_o  (rq_lane),
    .head_data_o  (rq_head),
    .pop_i        (r_pop_q),
    .pop_lane_i   (r_pop_lane_q),
    .lane_valid_o (rq_lane_valid),
    .lane_id_o    (rq_lane_id),
    .lane_data_o  (rq_lane_data),
    .empty_o      (rq_empty)
  );

  // Whether a narrow beat ends its wide beat and the burst is worked out a beat ahead, at the
  // push for the first beat and on each beat for the next, because the pop of the read queue
  // follows from it and must not wait for the address arithmetic of the lane.
  assign ar_first_end = int'(wide_req.ar.size) <= NarrowSize
      || ends_container(wide_req.ar.addr[PageW-1:0], wide_req.ar.size);

  always_comb begin
    r_split    = int'(rq_head.size) > NarrowSize;
    r_addr     = r_first_q[rq_lane] ? rq_head.addr : r_addr_q[rq_lane];
    r_group    = r_addr[WideOffW-1:NarrowSize];
    r_wide_end = r_first_q[rq_lane] ? rq_head.first_end : r_end_q[rq_lane];
    r_final    = r_first_q[rq_lane] ? rq_head.first_final : r_final_q[rq_lane];
    r_resp     = merge_resp(r_resp_q[rq_lane], r_slice.resp);

    // A fixed burst restarts every wide beat at its own address
    if (!r_split) begin
      r_next = next_addr(r_addr, rq_head.size, rq_head.burst, rq_head.mask);
    end else if (rq_head.burst == BurstFixed) begin
      r_next = r_wide_end ? rq_head.addr : next_addr(r_addr, 3'(NarrowSize), BurstIncr, '0);
    end else begin
      r_next = next_addr(r_addr, 3'(NarrowSize), rq_head.burst, rq_head.mask);
    end

    r_next_end   = !r_split || ends_container(r_next, rq_head.size);
    r_next_final = r_next_end
        && (r_wide_end ? r_beat_q[rq_lane] + 8'd1 : r_beat_q[rq_lane]) == rq_head.len;

  end

  // The groups that take the slice's data are worked out for every lane from its head copy and
  // selected by the slice's lane, like the buffer beside them. Selecting the head first and
  // decoding after it put the size and address decode behind the lane multiplexer, in front
  // of a select with a load on every bit of the wide port.
  always_comb begin
    for (int l = 0; l < NumIdLanes; l++) begin
      group_t group;
      group = r_first_q[l] ? rq_lane_data[l].addr[WideOffW-1:NarrowSize]
          : r_addr_q[l][WideOffW-1:NarrowSize];
      for (int g = 0; g < Ratio; g++) begin
        r_take_of[l][g] = group == group_t'(g);
      end
    end
    r_take = r_take_of[rq_lane];
    r_keep = r_slice.known ? r_filled_q[rq_lane] : '0;

    for (int g = 0; g < Ratio; g++) begin
      r_data[g*NarrowW+:NarrowW] = r_take[g] ? r_slice.data
          : r_keep[g] ? r_buffer_q[rq_lane][g*NarrowW+:NarrowW] : '0;
    end
  end

  assign wide_rsp.r.id    = r_slice.id;
  assign wide_rsp.r.data  = r_data;
  assign wide_rsp.r.resp  = r_slice.known ? r_resp : r_slice.resp;
  assign wide_rsp.r.last  = r_slice.known ? r_final : r_slice.last;
  assign wide_rsp.r_valid = r_slice_valid && (r_wide_end || !r_slice.known) && !r_hold;
  assign r_slice_ready = !r_hold && (r_wide_end || !r_slice.known ? wide_req.r_ready : 1'b1);
  assign r_fire = r_slice_valid && r_slice_ready;
  assign r_take_beat = r_fire && r_slice.known;

  // The read queue pops a cycle after the last beat of a read, so the pop and the new head
  // copy start from registers. A beat of the same lane waits that cycle, which costs one
  // cycle between two reads of one ID that follow each other at once.
  assign r_hold = r_slice.known && r_pop_q && r_slice.lane == r_pop_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_pop_q      <= 1'b0;
      r_pop_lane_q <= '0;
    end else begin
      r_pop_q      <= r_take_beat && r_final;
      r_pop_lane_q <= rq_lane;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_first_q <= '1;
      r_addr_q  <= '0;
      r_beat_q  <= '0;
      r_end_q   <= '0;
      r_final_q <= '0;
      r_resp_q  <= {NumIdLanes{RespExOkay}};
      r_filled_q <= '0;
    end else if (r_take_beat) begin
      r_first_q[rq_lane] <= r_final;
      r_addr_q[rq_lane]  <= r_next;
      r_end_q[rq_lane]   <= r_next_end;
      r_final_q[rq_lane] <= r_next_final;
      if (r_wide_end) begin
        r_beat_q[rq_lane] <= r_final ? '0 : r_beat_q[rq_lane] + 1'b1;
        r_resp_q[rq_lane] <= RespExOkay;
        r_filled_q[rq_lane] <= '0;
      end else begin
        r_resp_q[rq_lane] <= r_resp;
        r_filled_q[rq_lane] <= r_filled_q[rq_lane] | r_take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take_beat && !r_wide_end) begin
      r_buffer_q[rq_lane][r_group*NarrowW+:NarrowW] <= r_slice.data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  initial begin
    assert (Ratio >= 2 && (1 << GroupW) == Ratio)
    else $fatal(1, "tmw_axi_downsize: widths must differ by a power of two");
  end

  a_b_final_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_slice_valid && b_slice.known && !b_hold |-> b_final == (b_count_q[bq_lane] == bq_head[8:1]));
  a_b_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_slice_valid && b_slice.known |->
      bq_head_valid && bq_lane_id[b_slice.lane] == b_slice.id);
  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known |->
      rq_head_valid && rq_lane_id[r_slice.lane] == r_slice.id);
  a_r_flags_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known && !r_hold |->
      r_wide_end == (!r_split || ends_container(r_addr, rq_head.size))
      && r_final == (r_wide_end && r_beat_q[rq_lane] == rq_head.len));
  a_r_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known && !r_hold |->
      r_take == Ratio'(1) << r_group && (r_filled_q[rq_lane] & r_take) == '0);
  a_r_last_on_wide_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_slice_valid && r_slice.known && !r_hold && r_slice.last |-> r_wide_end);
  a_wide_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_req.w_valid && wide_rsp.w_ready && !drop_w_q |-> wide_req.w.last == (w_piece_end && wq_head.last_piece));
  a_failed_exclusive_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_w_q || drop_b_q |-> !narrow_req.aw_valid && !narrow_req.w_valid
      && !(b_slice_valid && b_slice.known) && bq_empty);
  a_drop_only_when_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_drop_take || (drop_w_q && wide_req.w_valid && wide_rsp.w_ready) |-> narrow_open_i);
  a_cut_lock_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid && aw_first && aw_lock_seen_q |-> aw_cut_lock_q == aw_cut_lock);
  a_no_cut_lock_at_slave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(narrow_req.aw_valid && aw_cut_lock) && !(narrow_req.ar_valid && narrow_req.ar.lock && ar_cut_lock));
  if (AwRegister) begin : g_aw_copy
    a_aw_copy_on_offer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_aw_register.aw_seen_q |-> wide_req_i.aw_valid && g_aw_register.aw_copy_q == wide_req_i.aw);
  end
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_req.aw_valid && !narrow_rsp.aw_ready |=> narrow_req.aw_valid && $stable(narrow_req.aw));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_req.ar_valid && !narrow_rsp.ar_ready |=> narrow_req.ar_valid && $stable(narrow_req.ar));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_req.w_valid && !narrow_rsp.w_ready |=> narrow_req.w_valid && $stable(narrow_req.w));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_rsp.r_valid && !wide_req.r_ready |=> wide_rsp.r_valid && $stable(wide_rsp.r));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_rsp.b_valid && !wide_req.b_ready |=> wide_rsp.b_valid && $stable(wide_rsp.b));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
