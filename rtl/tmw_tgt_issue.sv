// AXI master side of the target NI: request queues, response matching and read assembly.
module tmw_tgt_issue
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
#(
  parameter int unsigned ArDepth    = 4,
  parameter int unsigned WriteDepth = 2
) (
  input logic clk_i,
  input logic rst_ni,
  input logic slave_reset_i,

  // Filter
  output logic                    ar_room_o,
  input  logic                    ar_push_i,
  input  tmw_axi_pkg::tgt128_ax_t ar_i,
  output logic                    wr_room_o,
  input  logic                    wr_push_i,
  input  write_job_t              wr_i,

  // Allocation starts the beat state of an entry
  input logic               alloc_i,
  input logic [ EntryW-1:0] alloc_entry_i,
  input logic [OffsetW-1:0] alloc_offset_i,

  // AXI master port, fabric side of the crossing
  output tmw_axi_pkg::tgt128_req_t axi_req_o,
  input  tmw_axi_pkg::tgt128_rsp_t axi_rsp_i,
  input  logic                     b_stray_i,  // the crossing found no request of this B
  input  logic                     r_stray_i,

  // Outstanding table, which never sees a flagged response
  output logic                        b_valid_o,
  output logic                        b_stray_o,
  output logic       [  SlaveIdW-1:0] b_id_o,
  output logic       [           1:0] b_resp_o,
  output logic                        r_valid_o,
  output logic                        r_stray_o,
  output logic       [  SlaveIdW-1:0] r_id_o,
  output logic       [  SlaveIdW-1:0] r_id_next_o,    // r_id_o of the next cycle
  output logic                        r_last_o,
  input  logic                        r_found_i,
  input  logic       [    EntryW-1:0] r_entry_i,
  input  logic       [NumEntries-1:0] r_hit_i,         // r_entry_i one-hot, zero without a match
  // The beat placement needs the piece fields alone
  /* verilator lint_off UNUSEDSIGNAL */
  input  entry_ctx_t                  r_ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                        r_done_o,
  output logic       [    EntryW-1:0] r_done_entry_o,
  output logic       [           1:0] r_done_resp_o,

  // Assembly buffer read port of the injector
  input  logic                fill_read_i,
  input  logic [AsmAddrW-1:0] fill_addr_i,
  output logic                fill_grant_o,
  output logic [PayloadW-1:0] fill_data_o
);

  localparam int unsigned ArPtrW = $clog2(ArDepth);
  localparam int unsigned ArCountW = $clog2(ArDepth + 1);
  localparam int unsigned WrPtrW = (WriteDepth > 1) ? $clog2(WriteDepth) : 1;
  localparam int unsigned WrCountW = $clog2(WriteDepth + 1);

  // AR QUEUE
  tmw_axi_pkg::tgt128_ax_t [ ArDepth-1:0] ar_q;
  logic                    [  ArPtrW-1:0] ar_rd_q;
  logic                    [  ArPtrW-1:0] ar_wr_q;
  logic                    [ArCountW-1:0] ar_count_q;
  logic                    [ArCountW-1:0] ar_count_kept;  // the count without this cycle's push
  logic                                   ar_fire;

  assign ar_room_o = ar_count_q != ArCountW'(ArDepth);
  assign ar_fire   = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign ar_count_kept = ar_count_q - ArCountW'(ar_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_rd_q <= '0;
      ar_wr_q <= '0;
      ar_count_q <= '0;
    end else if (slave_reset_i) begin
      ar_rd_q <= '0;
      ar_wr_q <= '0;
      ar_count_q <= '0;
    end else begin
      if (ar_push_i) ar_wr_q <= (ar_wr_q == ArPtrW'(ArDepth - 1)) ? '0 : ar_wr_q + 1'b1;
      if (ar_fire) ar_rd_q <= (ar_rd_q == ArPtrW'(ArDepth - 1)) ? '0 : ar_rd_q + 1'b1;
      ar_count_q <= ar_push_i ? ar_count_kept + 1'b1 : ar_count_kept;
    end
  end

  // The free slot takes the offered AR in every cycle and the push only moves
  // the pointer, which keeps the filter's decision off the slot enables
  always_ff @(posedge clk_i) begin
    if (ar_room_o) ar_q[ar_wr_q] <= ar_i;
  end

  // WRITE QUEUE
  // A job holds the AW attributes and all data flits of its piece. AW leaves
  // from one pointer and the W beats follow from a second one.
  write_job_t [WriteDepth-1:0] job_q;
  logic       [    WrPtrW-1:0] job_wr_q;
  logic       [    WrPtrW-1:0] aw_ptr_q;
  logic       [    WrPtrW-1:0] w_ptr_q;
  logic       [  WrCountW-1:0] job_count_q;
  logic       [  WrCountW-1:0] aw_left_q;  // jobs whose AW has not left
  logic       [  WrCountW-1:0] job_count_kept;  // both counts without this cycle's push
  logic       [  WrCountW-1:0] aw_left_kept;
  logic       [           7:0] w_beat_q;
  logic       [   OffsetW-1:0] w_offset_q;
  logic                        aw_fire;
  logic                        w_fire;
  logic                        w_ready_job;
  write_job_t                  w_job;
  logic       [   OffsetW-1:0] w_offset;
  logic       [      RowW-1:0] w_flit;
  logic                        w_last;

  function automatic logic [WrPtrW-1:0] job_next(logic [WrPtrW-1:0] ptr);
    return (ptr == WrPtrW'(WriteDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wr_room_o = job_count_q != WrCountW'(WriteDepth);
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_ready_job = job_count_q != aw_left_q;
  assign job_count_kept = job_count_q - WrCountW'(w_fire && w_last);
  assign aw_left_kept = aw_left_q - WrCountW'(aw_fire);

  assign w_job = job_q[w_ptr_q];
  assign w_offset = (w_beat_q == '0) ? w_job.ax.addr[OffsetW-1:0] : w_offset_q;
  assign w_flit = flit_of(
      row_of(
          w_offset
      ),
      row_of(
          w_job.ax.addr[OffsetW-1:0]
      ),
      w_job.ax.len,
      w_job.ax.size,
      w_job.ax.burst,
      w_beat_q[RowW-1:0]
  );
  assign w_last = w_beat_q == w_job.ax.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      job_count_q <= '0;
      aw_left_q <= '0;
      w_beat_q <= '0;
      w_offset_q <= '0;
    end else if (slave_reset_i) begin
      job_wr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      job_count_q <= '0;
      aw_left_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (wr_push_i) job_wr_q <= job_next(job_wr_q);
      if (aw_fire) aw_ptr_q <= job_next(aw_ptr_q);
      aw_left_q   <= wr_push_i ? aw_left_kept + 1'b1 : aw_left_kept;
      job_count_q <= wr_push_i ? job_count_kept + 1'b1 : job_count_kept;
      if (w_fire) begin
        w_offset_q <= next_offset(w_offset, w_job.ax.len, w_job.ax.size, w_job.ax.burst);
        if (w_last) begin
          w_beat_q <= '0;
          w_ptr_q  <= job_next(w_ptr_q);
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  // As for AR, the free slot takes the offered job in every cycle
  always_ff @(posedge clk_i) begin
    if (wr_room_o) job_q[job_wr_q] <= wr_i;
  end

  // AXI REQUEST CHANNELS
  logic ready_q;

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar_q[ar_rd_q];
    axi_req_o.ar_valid = ar_count_q != '0 && !slave_reset_i;
    axi_req_o.aw = job_q[aw_ptr_q].ax;
    axi_req_o.aw_valid = aw_left_q != '0 && !slave_reset_i;
    axi_req_o.w.data = w_job.data[w_flit].data;
    axi_req_o.w.strb = w_job.data[w_flit].strb & lane_mask(w_offset[3:0], w_job.ax.size);
    axi_req_o.w.last = w_last;
    axi_req_o.w_valid = w_ready_job && !slave_reset_i;
    axi_req_o.b_ready = ready_q;
    axi_req_o.r_ready = ready_q;
  end

  // B and R are taken in every cycle out of reset. During a slave reset they
  // are taken and dropped, because the crossing does not end its reset round
  // while an entry it offers waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // B
  // A response that the crossing flagged never reaches the table, so it cannot complete
  // a request of its ID that still waits in the crossing
  logic                b_valid_q;
  logic                b_stray_q;
  logic [SlaveIdW-1:0] b_id_q;
  logic [         1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_stray_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
    end else begin
      b_valid_q <= axi_rsp_i.b_valid && axi_req_o.b_ready && !slave_reset_i && !b_stray_i;
      b_stray_q <= axi_rsp_i.b_valid && axi_req_o.b_ready && !slave_reset_i && b_stray_i;
      b_id_q <= axi_rsp_i.b.id;
      b_resp_q <= axi_rsp_i.b.resp;
    end
  end

  assign b_valid_o = b_valid_q && !slave_reset_i;
  assign b_stray_o = b_stray_q && !slave_reset_i;
  assign b_id_o = b_id_q;
  assign b_resp_o = b_resp_q;

  // R, STAGE 0: CAPTURE
  logic                   r0_valid_q;
  logic                   r0_stray_q;
  tmw_axi_pkg::tgt128_r_t r0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
      r0_stray_q <= 1'b0;
      r0_q <= '0;
    end else begin
      r0_valid_q <= axi_rsp_i.r_valid && axi_req_o.r_ready && !slave_reset_i && !r_stray_i;
      r0_stray_q <= axi_rsp_i.r_valid && axi_req_o.r_ready && !slave_reset_i && r_stray_i;
      if (axi_rsp_i.r_valid) r0_q <= axi_rsp_i.r;
    end
  end

  // R, STAGE 1: MATCH AND PLACE
  // The table finds the entry. The beat state of every entry lives here and
  // is written only by this stage, so consecutive beats need no bypass.
  // The flit and merge bit of an entry's next beat are worked out when the
  // beat before it is placed. The match then only selects them, which keeps
  // the flit arithmetic off the path into the assembly buffer's read port.
  typedef struct packed {
    logic [OffsetW-1:0]      offset;
    logic [RowW-1:0]         beat;     // FIXED pieces put beat n into data flit n
    logic [MaxDataFlits-1:0] reached;  // data flits written by an earlier beat
    logic [1:0]              error;    // first SLVERR or DECERR, zero while none
    logic                    exokay;   // every beat so far EXOKAY
    logic [RowW-1:0]         flit;     // data flit of the next beat
    logic                    merge;    // next beat lands in a reached flit
  } beat_state_t;

  typedef struct packed {
    logic [EntryW-1:0]   entry;
    logic [RowW-1:0]     flit;
    logic [StrbW-1:0]    lanes;
    logic                merge;  // merged into the row read from the buffer
    logic [PayloadW-1:0] data;
    logic                last;
    logic [1:0]          resp;
  } place_t;

  beat_state_t [NumEntries-1:0] beat_q;
  beat_state_t                  state;
  beat_state_t                  state_next;
  logic                         r1_valid;
  place_t                       place;
  logic                         r2_valid_q;
  place_t                       r2_q;

  assign r_valid_o = r0_valid_q && !slave_reset_i;
  assign r_stray_o = r0_stray_q && !slave_reset_i;
  assign r_id_o = r0_q.id;
  assign r_id_next_o = axi_rsp_i.r_valid ? axi_rsp_i.r.id : r0_q.id;
  assign r_last_o = r0_q.last;
  assign r1_valid = r_valid_o && r_found_i;

  always_comb begin
    state = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (r_hit_i[i]) state |= beat_q[i];
    end
  end

  // Placement of the beat after this one
  logic [     OffsetW-1:0] offset_next;
  logic [        RowW-1:0] beat_next;
  logic [MaxDataFlits-1:0] reached_next;
  logic [        RowW-1:0] flit_next;

  assign offset_next = next_offset(state.offset, r_ctx_i.len, r_ctx_i.size, r_ctx_i.burst);
  assign beat_next = state.beat + 1'b1;
  assign reached_next = state.reached | (MaxDataFlits'(1) << state.flit);
  assign flit_next = flit_of(
      row_of(
          offset_next
      ),
      row_of(
          r_ctx_i.addr[OffsetW-1:0]
      ),
      r_ctx_i.len,
      r_ctx_i.size,
      r_ctx_i.burst,
      beat_next
  );

  always_comb begin
    place.entry = r_entry_i;
    place.flit = state.flit;
    place.lanes = carried_lanes(state.offset[3:0], r_ctx_i.size);
    place.merge = state.merge;
    place.data = r0_q.data;
    place.last = r0_q.last;

    state_next.offset = offset_next;
    state_next.beat = beat_next;
    state_next.reached = reached_next;
    state_next.error = (state.error == '0 && r0_q.resp[1]) ? r0_q.resp : state.error;
    state_next.exokay = state.exokay && r0_q.resp == RespExOkay;
    state_next.flit = flit_next;
    state_next.merge = reached_next[flit_next];

    if (state_next.error != '0) place.resp = state_next.error;
    else if (state_next.exokay) place.resp = RespExOkay;
    else place.resp = RespOkay;
  end

  // The start of a new entry is written a cycle after its allocation, well
  // before its first beat can come back, to keep it off the filter's path
  logic               start_q;
  logic [ EntryW-1:0] start_entry_q;
  logic [OffsetW-1:0] start_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      start_q <= 1'b0;
      start_entry_q <= '0;
      start_offset_q <= '0;
    end else begin
      start_q <= alloc_i;
      start_entry_q <= alloc_entry_i;
      start_offset_q <= alloc_offset_i;
      for (int i = 0; i < NumEntries; i++) begin
        if (r_valid_o && r_hit_i[i]) beat_q[i] <= state_next;
      end
      // The first beat of every piece shape goes to data flit 0
      if (start_q) begin
        beat_q[start_entry_q].offset <= start_offset_q;
        beat_q[start_entry_q].beat   <= '0;
        beat_q[start_entry_q].reached <= '0;
        beat_q[start_entry_q].error  <= '0;
        beat_q[start_entry_q].exokay <= 1'b1;
        beat_q[start_entry_q].flit   <= '0;
        beat_q[start_entry_q].merge  <= 1'b0;
      end
    end
  end

  // ASSEMBLY BUFFER
  // The first beat that reaches a row writes it whole, with zeros in the
  // lanes it does not carry, so a response never holds bytes of an earlier
  // one. A later beat into the same row is merged: stage 1 reads the row and
  // stage 2 writes it back. The read port goes to stage 1 first and to the
  // injector in every other cycle.
  logic                r1_read;
  logic                ram_read;
  logic [AsmAddrW-1:0] ram_read_addr;
  logic [PayloadW-1:0] ram_read_data;
  logic                ram_write;
  logic [AsmAddrW-1:0] ram_write_addr;
  logic [PayloadW-1:0] ram_write_data;
  logic                row_bypass_valid_q;
  logic [AsmAddrW-1:0] row_bypass_addr_q;
  logic [PayloadW-1:0] row_bypass_data_q;
  logic [PayloadW-1:0] row_old;
  logic [PayloadW-1:0] row_mask;

  // The merge read is not held back in the first cycle of a slave reset,
  // which keeps the reset input off the buffer's hold enable. The write of
  // stage 2 stays gated, so that read only costs the injector a cycle.
  assign r1_read = r0_valid_q && place.merge;
  assign fill_grant_o = fill_read_i && !r1_read;
  assign ram_read = r1_read || fill_read_i;
  assign ram_read_addr = r1_read ? {place.entry, place.flit} : fill_addr_i;
  assign fill_data_o = ram_read_data;

  tmw_ram_1r1w #(
    .Depth(AsmDepth),
    .Width(PayloadW)
  ) u_assembly (
    .clk_i       (clk_i),
    .write_i     (ram_write),
    .write_addr_i(ram_write_addr),
    .write_data_i(ram_write_data),
    .read_i      (ram_read),
    .read_addr_i (ram_read_addr),
    .read_data_o (ram_read_data)
  );

  // R, STAGE 2: WRITE THE ROW
  assign ram_write_addr = {r2_q.entry, r2_q.flit};
  assign row_old = (row_bypass_valid_q && row_bypass_addr_q == ram_write_addr) ? row_bypass_data_q
      : ram_read_data;
  assign row_mask = byte_mask(r2_q.lanes);
  assign ram_write = r2_valid_q && !slave_reset_i;
  assign ram_write_data = (r2_q.merge ? row_old & ~row_mask : '0) | (r2_q.data & row_mask);

  assign r_done_o = ram_write && r2_q.last;
  assign r_done_entry_o = r2_q.entry;
  assign r_done_resp_o = r2_q.resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_q <= '0;
      row_bypass_valid_q <= 1'b0;
      row_bypass_addr_q <= '0;
      row_bypass_data_q <= '0;
    end else begin
      r2_valid_q <= r1_valid;
      if (r1_valid) r2_q <= place;
      row_bypass_valid_q <= ram_write;
      row_bypass_addr_q  <= ram_write_addr;
      row_bypass_data_q  <= ram_write_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_ar_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i) ar_push_i |-> ar_room_o);
  a_wr_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i) wr_push_i |-> wr_room_o);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(axi_req_o.ar));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(axi_req_o.aw));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(axi_req_o.w));
  // W beats never run ahead of their AW, and AW needs its whole job at hand
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_left_q <= job_count_q);
  a_w_strobes_in_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid |-> (axi_req_o.w.strb & ~lane_mask(
      w_offset[3:0], w_job.ax.size
  )) == '0);
  a_fill_granted_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r1_read && fill_grant_o));
  a_ready_in_slave_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slave_reset_i && ready_q |-> axi_req_o.b_ready && axi_req_o.r_ready);
  a_start_before_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q && r1_valid |-> r_entry_i != start_entry_q);
  a_hit_is_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r1_valid |-> r_hit_i == NumEntries'(1) << r_entry_i);
  // The stored flit and merge bit equal the placement worked out from the beat state
  a_next_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r1_valid |-> state.flit == flit_of(
      row_of(
        state.offset
      ),
      row_of(
        r_ctx_i.addr[OffsetW-1:0]
      ),
      r_ctx_i.len,
      r_ctx_i.size,
      r_ctx_i.burst,
      state.beat
  ));
  a_next_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r1_valid |-> state.merge == state.reached[state.flit]);
  a_merge_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i)
    r2_valid_q && r2_q.merge |-> $past(r1_read));
  // verilog_format: on
`endif

endmodule
