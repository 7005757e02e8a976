// Write data path: merges W beats into flit rows, fills the retention RAM and runs the data CRC.
module tmw_ini_wdata
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter int unsigned OrderDepth = 2
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   flush_i,

  // Work orders in AW order
  input  logic                   order_valid_i,
  input  wdata_order_t           order_i,
  output logic                   order_ready_o,

  // W channel
  input  tmw_axi_pkg::ini128_w_t w_i,
  input  logic                   w_valid_i,
  output logic                   w_ready_o,

  // Retention RAM write port
  output logic                   ram_write_o,
  output logic [RamAddrW-1:0]    ram_addr_o,
  output logic [RetainW-1:0]     ram_data_o,

  // Piece complete
  output logic                   filled_o,
  output logic [SlotW-1:0]       filled_slot_o,
  output logic [31:0]            filled_crc_o,
  output logic                   filled_discard_o
);

  localparam int unsigned OrderPtrW = $clog2(OrderDepth);

  // ORDER QUEUE
  wdata_order_t [OrderDepth-1:0] order_q;
  logic [OrderPtrW-1:0]          order_head_q;
  logic [OrderPtrW-1:0]          order_tail_q;
  logic [OrderPtrW:0]            order_count_q;
  wdata_order_t                  order;
  logic                          order_push;
  logic                          order_pop;

  assign order_ready_o = order_count_q != (OrderPtrW + 1)'(OrderDepth) && !flush_i;
  assign order_push = order_valid_i && order_ready_o;
  assign order = order_q[order_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= '0;
      order_tail_q <= '0;
      order_count_q <= '0;
    end else if (flush_i) begin
      order_head_q <= '0;
      order_tail_q <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_tail_q <= (order_tail_q == OrderPtrW'(OrderDepth - 1)) ? '0 : order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= (order_head_q == OrderPtrW'(OrderDepth - 1)) ? '0 : order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + (OrderPtrW + 1)'(order_push) - (OrderPtrW + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push) order_q[order_tail_q] <= order_i;
  end

  // BEAT MERGE
  logic [BeatsW-1:0]   beat_q;      // beats taken of the current order
  logic [OffsetW-1:0]  offset_q;    // address of the next beat inside the window
  logic [PayloadW-1:0] row_data_q;
  logic [StrbW-1:0]    row_strb_q;
  logic [31:0]         crc_q;
  logic                take;
  logic                order_last;
  logic [OffsetW-1:0]  offset;
  logic [3:0]          aligned;       // lane of the beat inside its row
  logic [3:0]          step;
  logic [StrbW-1:0]    strb;
  logic [PayloadW-1:0] merged_data;
  logic [StrbW-1:0]    merged_strb;
  logic                row_done;
  logic [RowW-1:0]     row;
  logic [31:0]         crc_next;
  logic                row_first_q;     // the row being merged is the order's first
  logic                hold;
  logic [RetainW-1:0]  held_q;          // first row of a WRAP that comes back to it
  logic [RetainW-1:0]  row_out;
  logic [31:0]         tail_crc_1;
  logic [31:0]         tail_crc_3;
  logic [31:0]         filled_crc;

  assign w_ready_o = order_count_q != '0 && !flush_i;
  assign take = w_valid_i && w_ready_o;
  assign order_last = beat_q + 1'b1 == order.beats;
  assign order_pop = take && order_last;

  assign offset = (beat_q == '0) ? order.offset : offset_q;
  assign step = 4'(5'd1 << order.size);
  assign aligned = offset[3:0] & ~(step - 1'b1);
  assign strb = w_i.strb & lane_mask(offset[3:0], order.size);
  assign merged_data = row_data_q | (w_i.data & byte_mask(strb));
  assign merged_strb = row_strb_q | strb;
  // A wrap container within one row goes back inside the row, so only the last beat ends it
  assign row_done = order.fixed || order_last
      || (aligned + step == 4'd0 && order.mask[OffsetW-RowW]);
  assign row = order.fixed ? RowW'(beat_q) : offset[OffsetW-1:OffsetW-RowW];

  tmw_crc32 #(
    .Bytes(RetainW / 8)
  ) u_crc (
    .crc_i (crc_q),
    .data_i({merged_strb, merged_data}),
    .crc_o (crc_next)
  );

  // FIRST ROW OF A WRAP FROM INSIDE A ROW
  // Its first flit holds the first beats and the last ones. The first part
  // is held back from the RAM and run through the CRC at its place, so the
  // last part is added alone, carried past the one or three rows after it.
  assign hold = order.first_late && row_first_q && !order_last;
  assign row_out = order.first_late && order_last ? held_q | {merged_strb, merged_data}
      : {merged_strb, merged_data};

  tmw_crc32 #(
    .Bytes(2 * RetainW / 8)
  ) u_tail_crc_1 (
    .crc_i (32'h0),
    .data_i({RetainW'(0), merged_strb, merged_data}),
    .crc_o (tail_crc_1)
  );

  tmw_crc32 #(
    .Bytes(4 * RetainW / 8)
  ) u_tail_crc_3 (
    .crc_i (32'h0),
    .data_i({(3 * RetainW)'(0), merged_strb, merged_data}),
    .crc_o (tail_crc_3)
  );

  always_comb begin
    filled_crc = crc_next;
    if (order.first_late) filled_crc = crc_q ^ (order.mask[OffsetW-1] ? tail_crc_3 : tail_crc_1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      offset_q <= '0;
      row_data_q <= '0;
      row_strb_q <= '0;
      crc_q <= '0;
      row_first_q <= 1'b1;
      held_q <= '0;
    end else if (flush_i) begin
      beat_q <= '0;
      row_first_q <= 1'b1;
      row_data_q <= '0;
      row_strb_q <= '0;
      crc_q <= '0;
    end else if (take) begin
      beat_q <= order_last ? '0 : beat_q + 1'b1;
      if (order_last) row_first_q <= 1'b1;
      else if (row_done) row_first_q <= 1'b0;
      if (hold && row_done) held_q <= {merged_strb, merged_data};
      offset_q <= order.fixed ? offset : next_offset(offset, order.size, order.mask);
      if (row_done) begin
        row_data_q <= '0;
        row_strb_q <= '0;
      end else begin
        row_data_q <= merged_data;
        row_strb_q <= merged_strb;
      end
      if (order_last) begin
        crc_q <= '0;
      end else if (row_done && !order.discard) begin
        crc_q <= crc_next;
      end
    end
  end

  // OUTPUTS
  assign ram_write_o = take && row_done && !order.discard && !hold;
  assign ram_addr_o = ram_row(order.slot, row);
  assign ram_data_o = row_out;

  assign filled_o = order_pop;
  assign filled_slot_o = order.slot;
  assign filled_crc_o = filled_crc;
  assign filled_discard_o = order.discard;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> w_i.last == (order_last && order.burst_last));
  a_order_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_count_q <= (OrderPtrW + 1)'(OrderDepth));
  a_order_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid_i && order_ready_o |-> order_i.beats != '0);
  a_fixed_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && order.fixed && !order.discard |-> beat_q < BeatsW'(MaxDataFlits));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i));
`endif

endmodule
