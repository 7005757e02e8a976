// Reorder and merge unit: staged response check, commit of the first good copy, release in AXI ID order.
module tmw_reorder
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter tile_t Tile = '0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic [InstW-1:0]           instance_id_i,
  input  logic [TickW-1:0]           tick_i,
  input  logic [TimeoutW-1:0]        timeout_i,       // the packet lifetime
  input  logic                       flush_i,

  // Router local output
  input  logic                       local_dead_i,
  input  flit_bus_t                  ej_i,
  output logic [1:0]                 ej_credit_o,     // index 0 for VcRsp0

  // Offer to the slot table
  output logic                       rsp_valid_o,
  output rsp_offer_t                 rsp_o,
  input  logic                       rsp_accept_i,
  input  logic [RowW-1:0]            rsp_first_row_i,
  input  logic [RowW-1:0]            rsp_row_mask_i,

  // Slot results and list appends
  input  logic [NumSlots-1:0]        done_i,
  input  logic [NumSlots-1:0][1:0]   resp_i,
  input  logic                       rd_offer_i,      // a read may take rd_append_slot_i
  input  logic                       rd_append_i,
  input  logic [SlotW-1:0]           rd_append_slot_i,
  input  release_info_t              rd_append_info_i,
  input  logic                       wr_append_i,
  input  logic [SlotW-1:0]           wr_append_slot_i,
  input  release_info_t              wr_append_info_i,
  input  logic                       sender_busy_i,
  input  logic [SlotW-1:0]           sender_slot_i,

  output logic                       rd_release_o,
  output logic [SlotW-1:0]           rd_release_slot_o,
  output logic                       wr_release_o,
  output logic [SlotW-1:0]           wr_release_slot_o,

  // AXI R and B
  output tmw_axi_pkg::ini128_r_t     r_o,
  output logic                       r_valid_o,
  input  logic                       r_ready_i,
  output tmw_axi_pkg::ini128_b_t     b_o,
  output logic                       b_valid_o,
  input  logic                       b_ready_i,

  // Events
  output logic                       crc_drop_o,
  output logic                       ejected_drop_o
);

  localparam int unsigned NumRspVcs = 2;

  // INPUT REGISTER
  // The local output is registered before the CRC check, and the dead flag
  // with it, so it keeps its place against the flits
  flit_bus_t ej_q;
  logic      local_dead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_q <= '0;
      local_dead_q <= 1'b0;
    end else begin
      ej_q.ctrl <= ej_i.ctrl;
      if (ej_i.ctrl.valid) ej_q.flit <= ej_i.flit;
      local_dead_q <= local_dead_i;
    end
  end

  // STAGING, ONE BUFFER PER RESPONSE VC
  logic  [NumRspVcs-1:0]                stage_push;
  logic  [NumRspVcs-1:0]                front_valid;
  logic  [NumRspVcs-1:0][PayloadW-1:0]  front_data;
  logic  [NumRspVcs-1:0]                front_head;
  logic  [NumRspVcs-1:0]                front_tail;
  logic  [NumRspVcs-1:0]                packet_ready;
  logic  [NumRspVcs-1:0]                packet_good;
  logic  [NumRspVcs-1:0]                packet_ejected;
  logic  [NumRspVcs-1:0][RowCountW-1:0] packet_flits;
  logic  [NumRspVcs-1:0]                stage_pop;
  logic  [NumRspVcs-1:0]                packet_pop;

  for (genvar v = 0; v < NumRspVcs; v++) begin : g_stage
    assign stage_push[v] = ej_q.ctrl.valid && ej_q.ctrl.vc == (VcRsp0 + VcW'(v));

    tmw_reorder_stage u_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cut_i           (local_dead_q),
      .push_i          (stage_push[v]),
      .push_ctrl_i     (ej_q.ctrl),
      .push_flit_i     (ej_q.flit),
      .front_valid_o   (front_valid[v]),
      .front_data_o    (front_data[v]),
      .front_head_o    (front_head[v]),
      .front_tail_o    (front_tail[v]),
      .packet_ready_o  (packet_ready[v]),
      .packet_good_o   (packet_good[v]),
      .packet_ejected_o(packet_ejected[v]),
      .packet_flits_o  (packet_flits[v]),
      .pop_i           (stage_pop[v]),
      .packet_pop_i    (packet_pop[v]),
      .credit_o        (ej_credit_o[v])
    );
  end

  // COMMIT
  // One packet at a time. Its head is taken from the front of a VC into the
  // offer register, and in the next cycle it is offered to the slot table
  // while its first data flit is taken too. Its data flits go into the
  // response RAM only when the slot took the copy.
  typedef struct packed {
    head_t                head;
    logic                 good;   // CRC checks, nothing poisoned, ours, not ejected on the way
    logic                 tail;   // the head is the whole packet
    logic                 vc;
    logic [RowCountW-1:0] flits;
    logic                 young;  // by the tick of the cycle it is offered in
  } offer_t;

  logic                 offer_valid_q;
  offer_t               offer_q;
  logic                 data_active_q;  // data flits after the first are still to take
  logic                 data_vc_q;
  logic                 data_write_q;
  logic [SlotW-1:0]     data_slot_q;
  logic [RowW-1:0]      data_row_q;
  logic [RowW-1:0]      data_base_q;   // rows outside the mask, which a WRAP piece keeps
  logic [RowW-1:0]      data_mask_q;
  logic [RowCountW-1:0] data_left_q;
  logic                 last_vc_q;
  logic                 pick;
  logic                 pick_vc;
  head_t                head;
  logic                 head_ours;
  logic                 decide_pop;
  logic                 decide_write;
  logic                 phase_pop;
  logic                 phase_write;
  logic                 free_next;
  logic                 ram_write;
  logic [RamAddrW-1:0]  ram_write_addr;
  logic [PayloadW-1:0]  ram_write_data;
  logic [NumSlots-1:0]  filling_q;
  logic [NumSlots-1:0]  data_valid_q;

  // Decide: the offer goes to the slot table, the first data flit is taken
  assign rsp_valid_o = offer_valid_q && offer_q.good;
  assign rsp_o.head = offer_q.head;
  assign rsp_o.copy_alg = offer_q.head.copy_alg;
  assign rsp_o.data_flits = offer_q.flits;
  assign rsp_o.young = offer_q.young;
  assign decide_pop = offer_valid_q && !offer_q.tail;
  assign decide_write = rsp_accept_i && offer_q.flits != '0;

  // Data phase
  assign phase_pop = data_active_q;
  assign phase_write = data_active_q && data_write_q && data_left_q != '0;

  // The engine is free in the next cycle when no data flit is left after this one
  assign free_next = !(data_active_q && !front_tail[data_vc_q])
      && !(decide_pop && !front_tail[offer_q.vc]);

  // Alternate between the VCs when both hold a complete packet
  assign pick = free_next && |packet_ready;
  assign pick_vc = (packet_ready[0] && packet_ready[1]) ? !last_vc_q : packet_ready[1];
  assign head = front_data[pick_vc];
  assign head_ours = head.instance_id == instance_id_i && head.dst == Tile
      && (head.opcode == OpReadRsp || head.opcode == OpWriteRsp || head.opcode == OpNack
          || head.opcode == OpSyncAck);

  always_comb begin
    stage_pop = '0;
    packet_pop = '0;
    if (pick) begin
      stage_pop[pick_vc] = 1'b1;
      packet_pop[pick_vc] = 1'b1;
    end
    if (decide_pop) stage_pop[offer_q.vc] = 1'b1;
    if (phase_pop) stage_pop[data_vc_q] = 1'b1;
  end

  always_comb begin
    ram_write = 1'b0;
    ram_write_addr = ram_row(data_slot_q, data_base_q | (data_row_q & data_mask_q));
    ram_write_data = front_data[data_vc_q];
    if (decide_pop && decide_write) begin
      ram_write = 1'b1;
      ram_write_addr = ram_row(offer_q.head.tag, rsp_first_row_i);
      ram_write_data = front_data[offer_q.vc];
    end else if (phase_write) begin
      ram_write = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      data_active_q <= 1'b0;
      data_vc_q <= 1'b0;
      data_write_q <= 1'b0;
      data_slot_q <= '0;
      data_row_q <= '0;
      data_base_q <= '0;
      data_mask_q <= '0;
      data_left_q <= '0;
      last_vc_q <= 1'b0;
    end else begin
      offer_valid_q <= pick;
      if (pick) begin
        offer_q.head <= head;
        offer_q.good <= packet_good[pick_vc] && !packet_ejected[pick_vc] && head_ours;
        offer_q.tail <= front_tail[pick_vc];
        offer_q.vc <= pick_vc;
        offer_q.flits <= packet_flits[pick_vc];
        // The age is taken a cycle ahead, since the offer is seen at the next tick
        offer_q.young <= TickW'(tick_i + 1'b1 - head.send_tick) < TickW'(timeout_i);
        last_vc_q <= pick_vc;
      end
      if (decide_pop) begin
        data_active_q <= !front_tail[offer_q.vc];
        data_vc_q <= offer_q.vc;
        data_write_q <= decide_write;
        data_slot_q <= offer_q.head.tag;
        data_row_q <= rsp_first_row_i + 1'b1;
        data_base_q <= rsp_first_row_i & ~rsp_row_mask_i;
        data_mask_q <= rsp_row_mask_i;
        data_left_q <= (offer_q.flits == '0) ? '0 : offer_q.flits - 1'b1;
      end else if (phase_pop) begin
        data_row_q <= data_row_q + 1'b1;
        if (data_left_q != '0) data_left_q <= data_left_q - 1'b1;
        if (front_tail[data_vc_q]) data_active_q <= 1'b0;
      end
    end
  end

  // Filling slots are done but not ready to leave until their last row is in.
  // A read's data bit is cleared a cycle after its append, long before an
  // answer can set it.
  logic             rd_append_q;
  logic [SlotW-1:0] rd_append_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_append_q <= 1'b0;
      rd_append_slot_q <= '0;
    end else begin
      rd_append_q <= rd_append_i;
      rd_append_slot_q <= rd_append_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
      data_valid_q <= '0;
    end else begin
      if (rd_append_q) data_valid_q[rd_append_slot_q] <= 1'b0;
      if (wr_append_i) data_valid_q[wr_append_slot_i] <= 1'b0;
      if (rsp_accept_i && offer_q.flits != '0) begin
        filling_q[offer_q.head.tag] <= offer_q.flits != RowCountW'(1);
        data_valid_q[offer_q.head.tag] <= 1'b1;
      end
      if (phase_write && data_left_q == RowCountW'(1)) filling_q[data_slot_q] <= 1'b0;
    end
  end

  // RESPONSE RAM
  logic                ram_read;
  logic [RamAddrW-1:0] ram_read_addr;
  logic [PayloadW-1:0] ram_read_data;

  tmw_ram_1r1w #(
    .Depth(RamDepth),
    .Width(PayloadW)
  ) u_rsp_ram (
    .clk_i       (clk_i),
    .write_i     (ram_write),
    .write_addr_i(ram_write_addr),
    .write_data_i(ram_write_data),
    .read_i      (ram_read),
    .read_addr_i (ram_read_addr),
    .read_data_o (ram_read_data)
  );

  // RELEASE
  tmw_reorder_release u_release (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (flush_i),
    .rd_offer_i       (rd_offer_i),
    .rd_append_i      (rd_append_i),
    .rd_append_slot_i (rd_append_slot_i),
    .rd_append_info_i (rd_append_info_i),
    .wr_append_i      (wr_append_i),
    .wr_append_slot_i (wr_append_slot_i),
    .wr_append_info_i (wr_append_info_i),
    .done_i           (done_i),
    .resp_i           (resp_i),
    .filling_i        (filling_q),
    .data_valid_i     (data_valid_q),
    .sender_busy_i    (sender_busy_i),
    .sender_slot_i    (sender_slot_i),
    .rd_release_o     (rd_release_o),
    .rd_release_slot_o(rd_release_slot_o),
    .wr_release_o     (wr_release_o),
    .wr_release_slot_o(wr_release_slot_o),
    .ram_read_o       (ram_read),
    .ram_addr_o       (ram_read_addr),
    .ram_data_i       (ram_read_data),
    .r_o              (r_o),
    .r_valid_o        (r_valid_o),
    .r_ready_i        (r_ready_i),
    .b_o              (b_o),
    .b_valid_o        (b_valid_o),
    .b_ready_i        (b_ready_i)
  );

  // EVENTS
  assign crc_drop_o = pick && (!packet_good[pick_vc] || (!packet_ejected[pick_vc] && !head_ours));
  assign ejected_drop_o = pick && packet_good[pick_vc] && packet_ejected[pick_vc];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The staging buffers drop every flit outside a packet, so a data flit at
  // the front of a VC always belongs to the packet in the engine
  logic [NumRspVcs-1:0] orphan;

  always_comb begin
    for (int v = 0; v < NumRspVcs; v++) begin
      orphan[v] = front_valid[v] && !front_head[v] && !(data_active_q && data_vc_q == 1'(v))
          && !(offer_valid_q && !offer_q.tail && offer_q.vc == 1'(v));
    end
  end

  a_no_orphan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) orphan == '0);
  a_accept_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_accept_i |-> rsp_valid_o);
  a_decide_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide_pop |-> front_valid[offer_q.vc]);
  a_phase_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_pop |-> front_valid[data_vc_q]);
  a_no_double_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(decide_pop && phase_pop) && !(pick && decide_pop && pick_vc == offer_q.vc)
    && !(pick && phase_pop && pick_vc == data_vc_q));
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(packet_pop));
  a_filling_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_write |-> filling_q[data_slot_q]);
`endif

endmodule
