// AXI4 width converter from a narrow master port to a wide slave port.
module tmw_axi_upsize #(
  parameter int unsigned NarrowW = 64,
  parameter int unsigned WideW = 128,
  parameter int unsigned IdW = tmw_pkg::IdW,
  parameter int unsigned NumIdLanes = 16,  // IDs with reads in flight at once
  parameter int unsigned MaxReads = 48,
  parameter int unsigned MaxWrites = 4,    // write bursts accepted ahead of their data
  // Most bytes of a packed burst, 0 for none. A memory target's upsizer packs up to one piece
  // (64 bytes). An initiator port gains nothing from packing but logic on the address path
  // from its port.
  parameter int unsigned PackBytes = 0,
  parameter type narrow_req_t = tmw_axi_pkg::ini64_req_t,
  parameter type narrow_rsp_t = tmw_axi_pkg::ini64_rsp_t,
  parameter type wide_req_t = tmw_axi_pkg::ini128_req_t,
  parameter type wide_rsp_t = tmw_axi_pkg::ini128_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  narrow_req_t narrow_req_i,
  output narrow_rsp_t narrow_rsp_o,
  output wide_req_t   wide_req_o,
  input  wide_rsp_t   wide_rsp_i
);

  import tmw_conv_pkg::*;

  localparam int unsigned NarrowBytes = NarrowW / 8;
  localparam int unsigned Ratio = WideW / NarrowW;
  localparam int unsigned NarrowOffW = $clog2(NarrowBytes);
  localparam int unsigned WideOffW = $clog2(WideW / 8);
  localparam int unsigned GroupW = $clog2(Ratio);
  localparam int unsigned WideBytes = WideW / 8;
  localparam int unsigned PackBeats = PackBytes / WideBytes;
  localparam int unsigned BufferRows = (PackBeats > 1) ? PackBeats : 2;
  localparam int unsigned RowW = $clog2(BufferRows);

  // Narrow beats of one burst
  typedef struct packed {
    page_addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    page_addr_t mask;
    logic       pack;        // carried in full wide beats
    logic       first_end;   // the first narrow beat ends its wide beat
    logic       first_last;  // and its burst
  } walk_t;

  // A modifiable INCR burst may change its size and length, so it is carried in full wide
  // beats when they span at most PackBytes, which keeps a target request within one piece
  // and a packed write within the gather buffer. Exclusive bursts keep their shape, because
  // the monitor pairs read and write by it.
  function automatic logic packs(logic modifiable, logic [1:0] burst, logic lock,
                                 logic [7:0] wide_len_m1);
    return modifiable && burst == BurstIncr && !lock && 32'(wide_len_m1) + 32'd1 <= PackBeats;
  endfunction

  // A narrow beat of an INCR burst ends its wide beat when all its address bits from its size
  // up to the wide size are ones
  function automatic logic ends_wide(page_addr_t addr, logic [2:0] size);
    page_addr_t ones;
    ones = page_addr_t'((1 << WideOffW) - 1) & ~((page_addr_t'(1) << size) - page_addr_t'(1));
    return (addr & ones) == ones;
  endfunction

  // Wide beats of a packed burst, minus one: the narrow beats from the start of the first
  // wide row to the last beat, in rows. The address arrives at a port, so this is one short
  // add and a shift rather than a subtraction of the first row from the last.
  function automatic logic [7:0] packed_len(logic [WideOffW-1:0] offset, logic [7:0] len,
                                           logic [2:0] size);
    logic [8:0] beats_m1;
    beats_m1 = {1'b0, len} + 9'(offset >> size);
    return 8'(beats_m1 >> (3'(WideOffW) - size));
  endfunction

  // The same test as packs() on packed_len(), for every narrow size at once with its shifts
  // fixed, and the size picks the result. The valid of a burst that is not packed then
  // waits for a short compare instead of a shift, an add and a second shift.
  function automatic logic pack_fits(logic modifiable, logic [1:0] burst, logic lock,
                                     logic [WideOffW-1:0] offset, logic [7:0] len, logic [2:0] size);
    logic [NarrowOffW:0] fits;
    for (int s = 0; s <= NarrowOffW; s++) begin
      fits[s] = PackBeats != 0 && (32'(len) + 32'(offset >> s)) >> (WideOffW - s) <= PackBeats - 1;
    end
    return modifiable && burst == BurstIncr && !lock && int'(size) <= NarrowOffW
        && fits[size[$clog2(NarrowOffW+1)-1:0]];
  endfunction

  function automatic walk_t walk_of(logic [PageW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst, logic pack);
    walk_t walk;
    walk.addr      = addr;
    walk.len       = len;
    walk.size      = size;
    walk.burst     = burst;
    walk.mask      = wrap_mask(len, size);
    walk.pack      = pack;
    walk.first_end = !pack || len == '0 || ends_wide(addr, size);
    walk.first_last = len == '0;
    return walk;
  endfunction

  // WRITE ADDRESS
  logic  wdesc_push;
  logic  wdesc_full;
  logic  wdesc_pop;
  logic  wdesc_empty;
  // Only the queue status is needed, the counts and lanes serve other users, and the write
  // data needs no length or read flags of its burst
  /* verilator lint_off UNUSEDSIGNAL */
  walk_t wdesc_head;
  logic [$clog2(MaxWrites+1)-1:0] wdesc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A packed write waits in a register until all its data is gathered, so that its beats
  // follow the address without a gap, as a target port promises. Later writes wait behind it
  // to keep the order of AW and W.
  logic [7:0] aw_wide_len_m1;
  logic       aw_pack;
  logic       hold_valid_q;   // a packed write address waits for its data
  logic       gathered_q;     // its data is complete in the gather buffer
  logic       drain_q;        // its address has left and its beats are leaving
  logic       live_q;         // out of reset, so a packed address may be taken
  logic [$bits(narrow_req_i.aw)-1:0] hold_aw_q;
  logic [7:0] hold_len_m1_q;
  // Only the write address of this request is used
  /* verilator lint_off UNUSEDSIGNAL */
  narrow_req_t aw_packed;
  /* verilator lint_on UNUSEDSIGNAL */

  assign aw_wide_len_m1 = packed_len(narrow_req_i.aw.addr[WideOffW-1:0], narrow_req_i.aw.len,
                                     narrow_req_i.aw.size);
  assign aw_pack = pack_fits(narrow_req_i.aw.cache[1], narrow_req_i.aw.burst, narrow_req_i.aw.lock,
                             narrow_req_i.aw.addr[WideOffW-1:0], narrow_req_i.aw.len, narrow_req_i.aw.size);

  always_comb begin
    aw_packed         = '0;
    aw_packed.aw      = narrow_req_i.aw;
    aw_packed.aw.size = 3'(WideOffW);
    aw_packed.aw.len  = aw_wide_len_m1;
  end

  assign wide_req_o.aw = hold_valid_q ? hold_aw_q : narrow_req_i.aw;

  assign wide_req_o.aw_valid = hold_valid_q ? gathered_q
      : narrow_req_i.aw_valid && !aw_pack && !wdesc_full;
  // The ready does not look at the address, to keep the port free of a path from its
  // payload to its ready
  assign narrow_rsp_o.aw_ready = live_q && !wdesc_full && !hold_valid_q && wide_rsp_i.aw_ready;
  assign wdesc_push = narrow_req_i.aw_valid && narrow_rsp_o.aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (wdesc_push && aw_pack) begin
        hold_valid_q <= 1'b1;
      end else if (hold_valid_q && wide_rsp_i.aw_ready && gathered_q) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // The held address is read only while hold_valid_q is set, which it is from the edge that
  // takes a packed write, so it follows the port until then. The packing test, which waits
  // for the length arithmetic, then stays off the enables of the whole address.
  always_ff @(posedge clk_i) begin
    if (!hold_valid_q) begin
      hold_aw_q     <= aw_packed.aw;
      hold_len_m1_q <= aw_wide_len_m1;
    end
  end

  tmw_sync_fifo #(
    .data_t(walk_t),
    .Depth (MaxWrites)
  ) u_wdesc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .push_i     (wdesc_push),
    .push_data_i(walk_of(narrow_req_i.aw.addr[PageW-1:0], narrow_req_i.aw.len,
                         narrow_req_i.aw.size, narrow_req_i.aw.burst, aw_pack)),
    .full_o     (wdesc_full),
    .pop_i      (wdesc_pop),
    .head_o     (wdesc_head),
    .empty_o    (wdesc_empty),
    .count_o    (wdesc_count)
  );

  // WRITE DATA
  // Data is copied to every group and the strobes pick the group of the beat address. The
  // beats of a packed burst gather by row in a buffer, and the rows leave once its address
  // has been taken.
  typedef logic [WideBytes-1:0] wide_strb_t;
  typedef logic [RowW-1:0] row_t;

  logic       w_first_q;
  page_addr_t w_addr_q;
  page_addr_t w_addr;
  logic       w_gather;     // the head burst is packed
  logic       w_take;
  logic       w_row_end;
  wide_strb_t w_strb;       // strobes of the narrow beat on the wide bus
  logic [WideW-1:0] w_data;
  row_t       gather_row_q;
  row_t       drain_row_q;
  row_t       drain_last_q;
  logic [BufferRows-1:0][WideW-1:0] buffer_data_q;
  wide_strb_t [BufferRows-1:0]      buffer_strb_q;

  assign w_addr    = w_first_q ? wdesc_head.addr : w_addr_q;
  assign w_gather  = wdesc_head.pack;
  assign w_row_end = ends_wide(w_addr, wdesc_head.size);

  always_comb begin
    w_strb = '0;
    w_strb[w_addr[WideOffW-1:NarrowOffW]*NarrowBytes+:NarrowBytes] = narrow_req_i.w.strb;
    w_data = {Ratio{narrow_req_i.w.data}};
  end

  // Beats of a packed burst enter the buffer while it is free, others pass when no packed
  // burst is leaving
  assign narrow_rsp_o.w_ready = !wdesc_empty && !drain_q
      && (w_gather ? !gathered_q : wide_rsp_i.w_ready);
  assign w_take    = narrow_req_i.w_valid && narrow_rsp_o.w_ready;
  assign wdesc_pop = w_take && narrow_req_i.w.last;

  always_comb begin
    if (drain_q) begin
      wide_req_o.w.data = buffer_data_q[drain_row_q];
      wide_req_o.w.strb = buffer_strb_q[drain_row_q];
      wide_req_o.w.last = drain_row_q == drain_last_q;
      wide_req_o.w_valid = 1'b1;
    end else begin
      wide_req_o.w.data = w_data;
      wide_req_o.w.strb = w_strb;
      wide_req_o.w.last = narrow_req_i.w.last;
      wide_req_o.w_valid = narrow_req_i.w_valid && !wdesc_empty && !w_gather;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_first_q     <= 1'b1;
      w_addr_q      <= '0;
      gathered_q    <= 1'b0;
      drain_q       <= 1'b0;
      gather_row_q  <= '0;
      drain_row_q   <= '0;
      drain_last_q  <= '0;
      buffer_strb_q <= '0;
    end else begin
      if (w_take) begin
        w_first_q <= narrow_req_i.w.last;
        w_addr_q  <= next_addr(w_addr, wdesc_head.size, wdesc_head.burst, wdesc_head.mask);
      end
      if (w_take && w_gather) begin
        buffer_strb_q[gather_row_q] <= buffer_strb_q[gather_row_q] | w_strb;
        gather_row_q <= narrow_req_i.w.last ? '0 : gather_row_q + row_t'(w_row_end);
        if (narrow_req_i.w.last) gathered_q <= 1'b1;
      end
      if (hold_valid_q && gathered_q && wide_rsp_i.aw_ready) begin
        gathered_q    <= 1'b0;
        drain_q       <= 1'b1;
        drain_row_q   <= '0;
        drain_last_q  <= row_t'(hold_len_m1_q);
      end
      if (drain_q && wide_rsp_i.w_ready) begin
        buffer_strb_q[drain_row_q] <= '0;
        drain_row_q <= drain_row_q + 1'b1;
        if (wide_req_o.w.last) drain_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take && w_gather) begin
      for (int b = 0; b < WideBytes; b++) begin
        if (w_strb[b]) buffer_data_q[gather_row_q][8*b+:8] <= w_data[8*b+:8];
      end
    end
  end

  // WRITE RESPONSE
  assign narrow_rsp_o.b       = wide_rsp_i.b;
  assign narrow_rsp_o.b_valid = wide_rsp_i.b_valid;
  assign wide_req_o.b_ready   = narrow_req_i.b_ready;

  // READ ADDRESS
  logic rq_full;
  logic ar_pack;
  logic [7:0] ar_wide_len_m1;

  assign ar_wide_len_m1 = packed_len(narrow_req_i.ar.addr[WideOffW-1:0], narrow_req_i.ar.len,
                                     narrow_req_i.ar.size);
  assign ar_pack = pack_fits(narrow_req_i.ar.cache[1], narrow_req_i.ar.burst, narrow_req_i.ar.lock,
                             narrow_req_i.ar.addr[WideOffW-1:0], narrow_req_i.ar.len, narrow_req_i.ar.size);

  always_comb begin
    wide_req_o.ar = narrow_req_i.ar;
    if (ar_pack) begin
      wide_req_o.ar.size = 3'(WideOffW);
      wide_req_o.ar.len  = ar_wide_len_m1;
    end
  end

  assign wide_req_o.ar_valid = narrow_req_i.ar_valid && !rq_full;
  assign narrow_rsp_o.ar_ready = wide_rsp_i.ar_ready && !rq_full;

  // READ DATA
  // The lane of a beat is looked up as it enters the slice, so the pop of the read queue
  // behind the slice starts from a register. The lane of an ID stays put while it has a read
  // in flight. The slice also keeps the wide port free of paths from ID to ready.
  // A beat whose ID has no open read passes as one narrow beat with its own RLAST and leaves
  // the queue alone, so the target interface counts it and drops it.
  localparam int unsigned LaneW = (NumIdLanes > 1) ? $clog2(NumIdLanes) : 1;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [LaneW-1:0] lane;
    logic             known;  // a read of the ID is open
    logic [WideW-1:0] data;
    logic [1:0]       resp;
    logic             last;
  } wide_r_t;

  wide_r_t r_in;
  wide_r_t r_slice;
  logic    r_slice_valid;
  logic    r_slice_ready;
  logic [LaneW-1:0] rq_lookup_lane;
  logic    rq_lookup_hit;

  assign r_in.id    = wide_rsp_i.r.id;
  assign r_in.lane  = rq_lookup_lane;
  assign r_in.known = rq_lookup_hit;
  assign r_in.data  = wide_rsp_i.r.data;
  assign r_in.resp  = wide_rsp_i.r.resp;
  assign r_in.last  = wide_rsp_i.r.last;

  tmw_skid_buffer #(
    .data_t(wide_r_t)
  ) u_r_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wide_rsp_i.r_valid),
    .in_ready_o (wide_req_o.r_ready),
    .in_data_i  (r_in),
    .out_valid_o(r_slice_valid),
    .out_ready_i(r_slice_ready),
    .out_data_o (r_slice)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumIdLanes-1:0] rq_lane_valid;
  logic [NumIdLanes-1:0][IdW-1:0] rq_lane_id;
  walk_t [NumIdLanes-1:0] rq_lane_data;  // only the flags of the first beat are used
  logic rq_empty;
  walk_t      rq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumIdLanes-1:0] r_lane_hot;   // lane of the slice's beat
  logic [NumIdLanes-1:0] r_lane_end;   // the lane's next narrow beat ends its wide beat
  logic [NumIdLanes-1:0] r_lane_last;  // and its burst
  logic [NumIdLanes-1:0] rq_pop_hot;
  logic       rq_head_valid;
  logic [LaneW-1:0] rq_lane;
  logic       r_fire;
  page_addr_t r_addr;
  page_addr_t r_next;
  logic       r_end;       // the narrow beat ends its wide beat
  logic       r_last;      // the narrow beat ends its burst
  logic       r_next_end;
  logic [7:0] r_next_beat;
  logic [NumIdLanes-1:0] r_first_q;
  page_addr_t [NumIdLanes-1:0] r_addr_q;
  logic [NumIdLanes-1:0][7:0] r_beat_q;
  logic [NumIdLanes-1:0] r_end_q;  // the next narrow beat of the lane ends its wide beat
  logic [NumIdLanes-1:0] r_last_q;  // and its burst
  logic       r_next_last;

  // The push is registered, because the read address comes from the port and reaches the lanes
  // through the ID decode. Its first data beat passes the R slice two cycles later at the
  // earliest, when the entry is in its lane.
  tmw_id_queue #(
    .IdW         (IdW),
    .NumLanes    (NumIdLanes),
    .Depth       (MaxReads),
    .data_t      (walk_t),
    .PushRegister(1'b1),
    .HeadByLane  (1'b1),
    .PopByHot    (1'b1)
  ) u_read_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_i       (wide_req_o.ar_valid && wide_rsp_i.ar_ready),
    .push_id_i    (narrow_req_i.ar.id),
    .push_data_i  (walk_of(narrow_req_i.ar.addr[PageW-1:0], narrow_req_i.ar.len,
                           narrow_req_i.ar.size, narrow_req_i.ar.burst, ar_pack)),
    .full_o       (rq_full),
    .head_id_i    (r_slice.id),
    .head_lane_i  (r_slice.lane),
    .lookup_id_i  (wide_rsp_i.r.id),
    .lookup_lane_o(rq_lookup_lane),
    .lookup_hit_o (rq_lookup_hit),
    .head_valid_o (rq_head_valid),
    .head_lane_o  (rq_lane),
    .head_data_o  (rq_head),
    .pop_i        (r_fire && r_last && r_slice.known),
    .pop_lane_i   ('0),
    .pop_hot_i    (rq_pop_hot),
    .lane_valid_o (rq_lane_valid),
    .lane_id_o    (rq_lane_id),
    .lane_data_o  (rq_lane_data),
    .empty_o      (rq_empty)
  );

  // A wide beat of a packed burst leaves as the narrow beats it holds. Whether a narrow beat
  // ends its wide beat is worked out a beat ahead, at the push for the first beat and on each
  // beat for the next, so the pop of the read queue does not wait for address arithmetic.
  // The last beat of a packed burst is counted here, and comes with the last wide beat.
  // Both flags are formed in every lane from its own head copy and registers, and the lane of
  // the beat picks one bit. The pop of each lane then takes its own flag and not the selected
  // one, so the lane select is off its path.
  always_comb begin
    for (int l = 0; l < NumIdLanes; l++) begin
      r_lane_hot[l]  = r_slice.lane == LaneW'(l);
      r_lane_end[l]  = r_first_q[l] ? rq_lane_data[l].first_end : r_end_q[l];
      r_lane_last[l] = !rq_lane_data[l].pack ? r_slice.last
          : r_first_q[l] ? rq_lane_data[l].first_last : r_last_q[l];
    end
  end

  assign r_addr = r_first_q[rq_lane] ? rq_head.addr : r_addr_q[rq_lane];
  assign r_end  = |(r_lane_hot & r_lane_end);
  assign r_last = |(r_lane_hot & r_lane_last);
  assign r_next = next_addr(r_addr, rq_head.size, rq_head.burst, rq_head.mask);
  assign rq_pop_hot = r_fire && r_slice.known ? r_lane_hot & r_lane_last : '0;
  assign r_next_beat = r_beat_q[rq_lane] + 8'd1;
  assign r_next_last = r_next_beat == rq_head.len;
  assign r_next_end = !rq_head.pack || r_next_last || ends_wide(r_next, rq_head.size);

  // The narrow beats leave through a second slice, so RREADY of the port reaches no pop of
  // the read queue
  typedef struct packed {
    logic [IdW-1:0]     id;
    logic [NarrowW-1:0] data;
    logic [1:0]         resp;
    logic               last;
  } narrow_r_t;

  narrow_r_t r_out;
  narrow_r_t r_port;
  logic      r_out_ready;

  assign r_out.id   = r_slice.id;
  assign r_out.data = r_slice.data[r_addr[WideOffW-1:NarrowOffW]*NarrowW+:NarrowW];
  assign r_out.resp = r_slice.resp;
  assign r_out.last = r_slice.known ? r_last : r_slice.last;

  assign r_fire = r_slice_valid && r_out_ready;
  assign r_slice_ready = r_out_ready && (r_end || !r_slice.known);

  tmw_skid_buffer #(
    .data_t(narrow_r_t)
  ) u_r_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (r_slice_valid),
    .in_ready_o (r_out_ready),
    .in_data_i  (r_out),
    .out_valid_o(narrow_rsp_o.r_valid),
    .out_ready_i(narrow_req_i.r_ready),
    .out_data_o (r_port)
  );

  assign narrow_rsp_o.r.id   = r_port.id;
  assign narrow_rsp_o.r.data = r_port.data;
  assign narrow_rsp_o.r.resp = r_port.resp;
  assign narrow_rsp_o.r.last = r_port.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_first_q <= '1;
      r_addr_q  <= '0;
      r_beat_q  <= '0;
      r_end_q   <= '0;
      r_last_q  <= '0;
    end else if (r_fire && r_slice.known) begin
      r_first_q[rq_lane] <= r_last;
      r_addr_q[rq_lane]  <= r_next;
      r_beat_q[rq_lane]  <= r_last ? '0 : r_next_beat;
      r_end_q[rq_lane]   <= r_next_end;
      r_last_q[rq_lane]  <= r_next_last;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  initial begin
    assert (Ratio >= 2 && (1 << GroupW) == Ratio)
    else $fatal(1, "tmw_axi_upsize: widths must differ by a power of two");
  end

  a_aw_size_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_req_i.aw_valid |-> int'(narrow_req_i.aw.size) <= NarrowOffW);
  a_ar_size_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_req_i.ar_valid |-> int'(narrow_req_i.ar.size) <= NarrowOffW);
  a_aw_pack_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) narrow_req_i.aw_valid |->
      aw_pack == packs(narrow_req_i.aw.cache[1], narrow_req_i.aw.burst, narrow_req_i.aw.lock, aw_wide_len_m1));
  a_ar_pack_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) narrow_req_i.ar_valid |->
      ar_pack == packs(narrow_req_i.ar.cache[1], narrow_req_i.ar.burst, narrow_req_i.ar.lock, ar_wide_len_m1));
  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known |->
      rq_head_valid && rq_lane_id[r_slice.lane] == r_slice.id);
  a_r_flags_of_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known |->
      r_end == (r_first_q[rq_lane] ? rq_head.first_end : r_end_q[rq_lane])
      && r_last == (!rq_head.pack ? r_slice.last
                    : r_first_q[rq_lane] ? rq_head.first_last : r_last_q[rq_lane]));
  a_r_end_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known |->
      r_end == (!rq_head.pack || r_last || ends_wide(r_addr, rq_head.size)));
  a_r_last_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known && rq_head.pack |->
      r_last == (r_beat_q[rq_lane] == rq_head.len));
  a_r_packed_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid && r_slice.known && rq_head.pack |->
      (r_last == (r_slice.last && r_end)));
  a_w_rows_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_take && w_gather && !narrow_req_i.w.last && w_row_end |-> 32'(gather_row_q) + 32'd2 <= PackBeats);
  a_w_packed_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_take && w_gather && narrow_req_i.w.last |-> 8'(gather_row_q) == hold_len_m1_q);
  a_w_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_req_o.aw_valid && wide_rsp_i.aw_ready && hold_valid_q |=> wide_req_o.w_valid);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_req_o.aw_valid && !wide_rsp_i.aw_ready |=> wide_req_o.aw_valid && $stable(wide_req_o.aw));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_req_o.ar_valid && !wide_rsp_i.ar_ready |=> wide_req_o.ar_valid && $stable(wide_req_o.ar));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wide_req_o.w_valid && !wide_rsp_i.w_ready |=> wide_req_o.w_valid && $stable(wide_req_o.w));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_rsp_o.r_valid && !narrow_req_i.r_ready |=> narrow_rsp_o.r_valid && $stable(narrow_rsp_o.r));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      narrow_rsp_o.b_valid && !narrow_req_i.b_ready |=> narrow_rsp_o.b_valid && $stable(narrow_rsp_o.b));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
