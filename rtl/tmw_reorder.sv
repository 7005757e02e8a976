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
  input  logic                       flush_i,

  // Router local output
  input  flit_bus_t                  ej_i,
  output logic [1:0]                 ej_credit_o,     // index 0 for VcRsp0

  // Offer to the slot table
  output logic                       rsp_valid_o,
  output rsp_offer_t                 rsp_o,
  input  logic                       rsp_accept_i,
  input  logic [RowW-1:0]            rsp_first_row_i,

  // Slot results and list appends
  input  logic [NumSlots-1:0]        done_i,
  input  logic [NumSlots-1:0][1:0]   resp_i,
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
    assign stage_push[v] = ej_i.ctrl.valid && ej_i.ctrl.vc == (VcRsp0 + VcW'(v));

    tmw_reorder_stage u_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (stage_push[v]),
      .push_ctrl_i     (ej_i.ctrl),
      .push_flit_i     (ej_i.flit),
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
  // One packet at a time: its head is offered to the slot table, then its data
  // flits go into the response RAM only when the slot took the copy.
  logic                 commit_busy_q;
  logic                 commit_vc_q;
  logic                 commit_write_q;
  logic [SlotW-1:0]     commit_slot_q;
  logic [RowW-1:0]      commit_row_q;
  logic [RowCountW-1:0] commit_left_q;
  logic                 commit_last_vc_q;
  logic [NumRspVcs-1:0] orphan;
  logic                 pick_valid;
  logic                 pick_vc;
  head_t                head;
  logic                 head_ours;
  logic                 head_start;
  logic                 data_pop;
  logic                 data_write;
  logic [NumSlots-1:0]  filling_q;
  logic [NumSlots-1:0]  data_valid_q;

  // A data flit at the front of a VC that is not being committed has lost its
  // head, which a working router never does. It is dropped.
  always_comb begin
    for (int v = 0; v < NumRspVcs; v++) begin
      orphan[v] = front_valid[v] && !front_head[v] && !(commit_busy_q && commit_vc_q == 1'(v));
    end
  end

  // Alternate between the VCs when both hold a complete packet
  assign pick_valid = !commit_busy_q && |packet_ready;
  assign pick_vc = (packet_ready[0] && packet_ready[1]) ? !commit_last_vc_q : packet_ready[1];
  assign head = front_data[pick_vc];
  assign head_ours = head.instance_id == instance_id_i && head.dst == Tile
      && (head.opcode == OpReadRsp || head.opcode == OpWriteRsp || head.opcode == OpNack);
  assign head_start = pick_valid;

  assign rsp_valid_o = pick_valid && packet_good[pick_vc] && !packet_ejected[pick_vc] && head_ours;
  assign rsp_o.head = head;
  assign rsp_o.copy_alg = head.copy_alg;
  assign rsp_o.data_flits = packet_flits[pick_vc];

  assign data_pop = commit_busy_q;
  assign data_write = data_pop && commit_write_q;

  always_comb begin
    stage_pop = orphan;
    packet_pop = '0;
    if (head_start) begin
      stage_pop[pick_vc] = 1'b1;
      packet_pop[pick_vc] = 1'b1;
    end
    if (data_pop) stage_pop[commit_vc_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_busy_q <= 1'b0;
      commit_vc_q <= 1'b0;
      commit_write_q <= 1'b0;
      commit_slot_q <= '0;
      commit_row_q <= '0;
      commit_left_q <= '0;
      commit_last_vc_q <= 1'b0;
    end else if (head_start) begin
      commit_busy_q <= !front_tail[pick_vc];
      commit_vc_q <= pick_vc;
      commit_write_q <= rsp_accept_i && packet_flits[pick_vc] != '0;
      commit_slot_q <= head.tag;
      commit_row_q <= rsp_first_row_i;
      commit_left_q <= packet_flits[pick_vc];
      commit_last_vc_q <= pick_vc;
    end else if (data_pop) begin
      commit_row_q <= commit_row_q + 1'b1;
      commit_left_q <= commit_left_q - 1'b1;
      if (front_tail[commit_vc_q]) begin
        commit_busy_q <= 1'b0;
        commit_write_q <= 1'b0;
      end else if (commit_left_q == RowCountW'(1)) begin
        commit_write_q <= 1'b0;
      end
    end
  end

  // Filling slots are done but not ready to leave until their last row is in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
      data_valid_q <= '0;
    end else begin
      if (rd_append_i) data_valid_q[rd_append_slot_i] <= 1'b0;
      if (wr_append_i) data_valid_q[wr_append_slot_i] <= 1'b0;
      if (head_start && rsp_accept_i && packet_flits[pick_vc] != '0) begin
        filling_q[head.tag] <= 1'b1;
        data_valid_q[head.tag] <= 1'b1;
      end
      if (data_pop && (front_tail[commit_vc_q] || commit_left_q == RowCountW'(1))) begin
        filling_q[commit_slot_q] <= 1'b0;
      end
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
    .write_i     (data_write),
    .write_addr_i(ram_row(commit_slot_q, commit_row_q)),
    .write_data_i(front_data[commit_vc_q]),
    .read_i      (ram_read),
    .read_addr_i (ram_read_addr),
    .read_data_o (ram_read_data)
  );

  // RELEASE
  tmw_reorder_release u_release (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (flush_i),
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
  assign crc_drop_o = head_start && (!packet_good[pick_vc] || (!packet_ejected[pick_vc] && !head_ours));
  assign ejected_drop_o = head_start && packet_good[pick_vc] && packet_ejected[pick_vc];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_orphan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) orphan == '0);
  a_accept_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_accept_i |-> rsp_valid_o);
  a_commit_in_packet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_pop |-> front_valid[commit_vc_q]);
  a_write_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_write |-> commit_left_q != '0);
  a_one_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(packet_pop));
  a_filling_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_write |-> filling_q[commit_slot_q]);
`endif

endmodule
