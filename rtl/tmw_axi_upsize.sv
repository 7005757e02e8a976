// AXI4 width converter from a narrow master port to a wide slave port.
module tmw_axi_upsize #(
  parameter int unsigned NarrowW = 64,
  parameter int unsigned WideW = 128,
  parameter int unsigned IdW = tmw_pkg::IdW,
  parameter int unsigned NumIdLanes = 16,  // IDs with reads in flight at once
  parameter int unsigned MaxReads = 48,
  parameter int unsigned MaxWrites = 4,    // write bursts accepted ahead of their data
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

  // Beat addresses of one burst
  typedef struct packed {
    page_addr_t addr;
    logic [2:0] size;
    logic [1:0] burst;
    page_addr_t mask;
  } walk_t;

  function automatic walk_t walk_of(logic [PageW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    walk_t walk;
    walk.addr  = addr;
    walk.size  = size;
    walk.burst = burst;
    walk.mask  = wrap_mask(len, size);
    return walk;
  endfunction

  // WRITE ADDRESS
  logic  wdesc_push;
  logic  wdesc_full;
  logic  wdesc_pop;
  logic  wdesc_empty;
  walk_t wdesc_head;
  // Only the queue status is needed, the counts and lanes serve other users
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MaxWrites+1)-1:0] wdesc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide_req_o.aw       = narrow_req_i.aw;
  assign wide_req_o.aw_valid = narrow_req_i.aw_valid && !wdesc_full;
  assign narrow_rsp_o.aw_ready = wide_rsp_i.aw_ready && !wdesc_full;
  assign wdesc_push = wide_req_o.aw_valid && wide_rsp_i.aw_ready;

  tmw_sync_fifo #(
    .data_t(walk_t),
    .Depth (MaxWrites)
  ) u_wdesc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .push_i     (wdesc_push),
    .push_data_i(walk_of(narrow_req_i.aw.addr[PageW-1:0], narrow_req_i.aw.len,
                         narrow_req_i.aw.size, narrow_req_i.aw.burst)),
    .full_o     (wdesc_full),
    .pop_i      (wdesc_pop),
    .head_o     (wdesc_head),
    .empty_o    (wdesc_empty),
    .count_o    (wdesc_count)
  );

  // WRITE DATA
  // Data is copied to every group and the strobes pick the group of the beat address.
  logic       w_first_q;
  page_addr_t w_addr_q;
  page_addr_t w_addr;
  logic       w_fire;

  assign w_addr = w_first_q ? wdesc_head.addr : w_addr_q;
  assign w_fire = wide_req_o.w_valid && wide_rsp_i.w_ready;
  assign wdesc_pop = w_fire && narrow_req_i.w.last;

  always_comb begin
    wide_req_o.w.data = {Ratio{narrow_req_i.w.data}};
    wide_req_o.w.strb = '0;
    wide_req_o.w.strb[w_addr[WideOffW-1:NarrowOffW]*NarrowBytes+:NarrowBytes] = narrow_req_i.w.strb;
    wide_req_o.w.last = narrow_req_i.w.last;
  end

  assign wide_req_o.w_valid = narrow_req_i.w_valid && !wdesc_empty;
  assign narrow_rsp_o.w_ready = wide_rsp_i.w_ready && !wdesc_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
      w_addr_q  <= '0;
    end else if (w_fire) begin
      w_first_q <= narrow_req_i.w.last;
      w_addr_q  <= next_addr(w_addr, wdesc_head.size, wdesc_head.burst, wdesc_head.mask);
    end
  end

  // WRITE RESPONSE
  assign narrow_rsp_o.b       = wide_rsp_i.b;
  assign narrow_rsp_o.b_valid = wide_rsp_i.b_valid;
  assign wide_req_o.b_ready   = narrow_req_i.b_ready;

  // READ ADDRESS
  logic rq_full;

  assign wide_req_o.ar       = narrow_req_i.ar;
  assign wide_req_o.ar_valid = narrow_req_i.ar_valid && !rq_full;
  assign narrow_rsp_o.ar_ready = wide_rsp_i.ar_ready && !rq_full;

  // READ DATA
  // A slice in front of the lane look-up keeps the wide port free of paths from ID to ready.
  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [WideW-1:0] data;
    logic [1:0]       resp;
    logic             last;
  } wide_r_t;

  wide_r_t r_in;
  wide_r_t r_slice;
  logic    r_slice_valid;
  logic    r_slice_ready;

  assign r_in.id   = wide_rsp_i.r.id;
  assign r_in.data = wide_rsp_i.r.data;
  assign r_in.resp = wide_rsp_i.r.resp;
  assign r_in.last = wide_rsp_i.r.last;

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

  localparam int unsigned LaneW = (NumIdLanes > 1) ? $clog2(NumIdLanes) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumIdLanes-1:0] rq_lane_valid;
  logic [NumIdLanes-1:0][IdW-1:0] rq_lane_id;
  logic rq_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       rq_head_valid;
  logic [LaneW-1:0] rq_lane;
  walk_t      rq_head;
  logic       r_fire;
  page_addr_t r_addr;
  logic [NumIdLanes-1:0] r_first_q;
  page_addr_t [NumIdLanes-1:0] r_addr_q;

  tmw_id_queue #(
    .IdW     (IdW),
    .NumLanes(NumIdLanes),
    .Depth   (MaxReads),
    .data_t  (walk_t)
  ) u_read_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (wide_req_o.ar_valid && wide_rsp_i.ar_ready),
    .push_id_i   (narrow_req_i.ar.id),
    .push_data_i (walk_of(narrow_req_i.ar.addr[PageW-1:0], narrow_req_i.ar.len,
                          narrow_req_i.ar.size, narrow_req_i.ar.burst)),
    .full_o      (rq_full),
    .head_id_i   (r_slice.id),
    .head_valid_o(rq_head_valid),
    .head_lane_o (rq_lane),
    .head_data_o (rq_head),
    .pop_i       (r_fire && r_slice.last),
    .lane_valid_o(rq_lane_valid),
    .lane_id_o   (rq_lane_id),
    .empty_o     (rq_empty)
  );

  assign r_addr = r_first_q[rq_lane] ? rq_head.addr : r_addr_q[rq_lane];
  assign r_fire = r_slice_valid && narrow_req_i.r_ready;
  assign r_slice_ready = narrow_req_i.r_ready;

  assign narrow_rsp_o.r.id    = r_slice.id;
  assign narrow_rsp_o.r.data  = r_slice.data[r_addr[WideOffW-1:NarrowOffW]*NarrowW+:NarrowW];
  assign narrow_rsp_o.r.resp  = r_slice.resp;
  assign narrow_rsp_o.r.last  = r_slice.last;
  assign narrow_rsp_o.r_valid = r_slice_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_first_q <= '1;
      r_addr_q  <= '0;
    end else if (r_fire) begin
      r_first_q[rq_lane] <= r_slice.last;
      r_addr_q[rq_lane]  <= next_addr(r_addr, rq_head.size, rq_head.burst, rq_head.mask);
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
  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_slice_valid |-> rq_head_valid);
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
