// Proof harness of the reorder release with a per-ID order scoreboard of read and write slots.
module fv_reorder
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter int unsigned MaxBeatsM1 = 1,  // longest piece the environment offers, in beats minus one
  parameter int unsigned UsedSlots = 4,   // slots the environment appends
  parameter int unsigned UsedIds = 2      // AXI IDs the environment appends
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     flush_i,
  input  logic                     rd_offer_i,
  input  logic                     rd_append_i,
  input  logic [SlotW-1:0]         rd_append_slot_i,
  input  release_info_t            rd_append_info_i,
  input  logic                     wr_append_i,
  input  logic [SlotW-1:0]         wr_append_slot_i,
  input  release_info_t            wr_append_info_i,
  input  logic [NumSlots-1:0]      done_i,
  input  logic [NumSlots-1:0][1:0] resp_i,
  input  logic [NumSlots-1:0]      filling_i,
  input  logic [NumSlots-1:0]      data_valid_i,
  input  logic                     sender_busy_i,
  input  logic [SlotW-1:0]         sender_slot_i,
  input  logic [PayloadW-1:0]      ram_data_i,
  input  logic                     r_ready_i,
  input  logic                     b_ready_i,
  output logic                     r_valid_o,
  output logic                     b_valid_o
);

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned SeqW = SlotW + 1;

  typedef logic [SeqW-1:0] seq_t;

  // DESIGN
  logic                   rd_release;
  logic [SlotW-1:0]       rd_release_slot;
  logic                   wr_release;
  logic [SlotW-1:0]       wr_release_slot;
  logic                   ram_read;
  logic [RamAddrW-1:0]    ram_addr;
  tmw_axi_pkg::ini128_r_t r;
  tmw_axi_pkg::ini128_b_t b;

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
    .filling_i        (filling_i),
    .data_valid_i     (data_valid_i),
    .sender_busy_i    (sender_busy_i),
    .sender_slot_i    (sender_slot_i),
    .rd_release_o     (rd_release),
    .rd_release_slot_o(rd_release_slot),
    .wr_release_o     (wr_release),
    .wr_release_slot_o(wr_release_slot),
    .ram_read_o       (ram_read),
    .ram_addr_o       (ram_addr),
    .ram_data_i       (ram_data_i),
    .r_o              (r),
    .r_valid_o        (r_valid_o),
    .r_ready_i        (r_ready_i),
    .b_o              (b),
    .b_valid_o        (b_valid_o),
    .b_ready_i        (b_ready_i)
  );

  // SCOREBOARD
  // Every appended slot keeps its ID, its place among the slots of that ID
  // and the part of its release data that the checks need.
  logic [NumSlots-1:0]            rd_pend_q;
  logic [NumSlots-1:0]            wr_pend_q;
  logic [NumSlots-1:0][  IdW-1:0] id_q;
  seq_t [NumSlots-1:0]            seq_q;
  logic [NumSlots-1:0]            last_q;
  logic [NumSlots-1:0][      7:0] beats_m1_q;
  seq_t [  NumIds-1:0]            rd_appended_q;
  seq_t [  NumIds-1:0]            rd_released_q;
  seq_t [  NumIds-1:0]            wr_appended_q;
  seq_t [  NumIds-1:0]            wr_released_q;
  logic [NumSlots-1:0]            slot_free;

  assign slot_free = ~(rd_pend_q | wr_pend_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q     <= '0;
      wr_pend_q     <= '0;
      rd_appended_q <= '0;
      rd_released_q <= '0;
      wr_appended_q <= '0;
      wr_released_q <= '0;
    end else begin
      if (rd_release) begin
        rd_pend_q[rd_release_slot] <= 1'b0;
        rd_released_q[id_q[rd_release_slot]] <= rd_released_q[id_q[rd_release_slot]] + 1'b1;
      end
      if (wr_release) begin
        wr_pend_q[wr_release_slot] <= 1'b0;
        wr_released_q[id_q[wr_release_slot]] <= wr_released_q[id_q[wr_release_slot]] + 1'b1;
      end
      if (rd_append_i) begin
        rd_pend_q[rd_append_slot_i] <= 1'b1;
        rd_appended_q[rd_append_info_i.axi_id] <= rd_appended_q[rd_append_info_i.axi_id] + 1'b1;
      end
      if (wr_append_i) begin
        wr_pend_q[wr_append_slot_i] <= 1'b1;
        wr_appended_q[wr_append_info_i.axi_id] <= wr_appended_q[wr_append_info_i.axi_id] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_append_i) begin
      id_q[rd_append_slot_i]       <= rd_append_info_i.axi_id;
      seq_q[rd_append_slot_i]      <= rd_appended_q[rd_append_info_i.axi_id];
      last_q[rd_append_slot_i]     <= rd_append_info_i.last;
      beats_m1_q[rd_append_slot_i] <= rd_append_info_i.beats_m1;
    end
    if (wr_append_i) begin
      id_q[wr_append_slot_i]   <= wr_append_info_i.axi_id;
      seq_q[wr_append_slot_i]  <= wr_appended_q[wr_append_info_i.axi_id];
      last_q[wr_append_slot_i] <= wr_append_info_i.last;
    end
  end

  // READ BEATS
  // Beats put out for the piece being streamed, counted from its load.
  logic [7:0] beats_q;
  logic       beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (u_release.rd_emit && !u_release.rd_load) begin
      beats_q <= beats_q + 1'b1;
    end else if (u_release.rd_load) begin
      beats_q <= '0;
    end
  end

  assign beat_last = last_q[u_release.rd_slot_q] && beats_q == beats_m1_q[u_release.rd_slot_q];

  // Release checks, one expression each so both forms below share them
  logic rd_release_ok;
  logic wr_release_ok;
  logic b_push_ok;
  logic beat_ok;

  assign rd_release_ok = rd_pend_q[rd_release_slot]
      && seq_q[rd_release_slot] == rd_released_q[id_q[rd_release_slot]]
      && beats_q == beats_m1_q[rd_release_slot];
  assign wr_release_ok = wr_pend_q[wr_release_slot]
      && seq_q[wr_release_slot] == wr_released_q[id_q[wr_release_slot]];
  assign b_push_ok = u_release.b_push == (wr_release && last_q[wr_release_slot])
      && (!u_release.b_push || u_release.wr_pick == id_q[wr_release_slot]);
  assign beat_ok = rd_pend_q[u_release.rd_slot_q] && u_release.rd_id_q == id_q[u_release.rd_slot_q]
      && beats_q <= beats_m1_q[u_release.rd_slot_q]
      && (u_release.rd_info_q.last && u_release.rd_beat_q == u_release.rd_info_q.beats_m1)
          == beat_last;

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only. The slot table offers and appends free
  // slots only, and pieces are at most MaxBeatsM1 + 1 beats long. Read data
  // has no part in the order, so it is held at zero, and the proof uses the
  // first UsedSlots slots and UsedIds IDs. A write
  // never takes the slot offered to a read in the same cycle, because the
  // slot table keeps the last free slot for a waiting read. The release
  // relies on that rule: its delayed write of the read's data would
  // otherwise overwrite the write's.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  m_reset :
  assume property (@(posedge clk_i) init_q != rst_ni);
  m_append_offered :
  assume property (@(posedge clk_i) !rd_append_i || rd_offer_i);
  m_rd_free :
  assume property (@(posedge clk_i) !rd_offer_i || slot_free[rd_append_slot_i]);
  m_wr_free :
  assume property (@(posedge clk_i) !wr_append_i || slot_free[wr_append_slot_i]);
  m_apart :
  assume property (@(posedge clk_i) !(rd_offer_i && wr_append_i)
      || rd_append_slot_i != wr_append_slot_i);
  m_short :
  assume property (@(posedge clk_i) rd_append_info_i.beats_m1 <= 8'(MaxBeatsM1));
  m_no_data :
  assume property (@(posedge clk_i) ram_data_i == '0);
  m_used :
  assume property (@(posedge clk_i) 32'(rd_append_slot_i) < UsedSlots
      && 32'(wr_append_slot_i) < UsedSlots && 32'(rd_append_info_i.axi_id) < UsedIds
      && 32'(wr_append_info_i.axi_id) < UsedIds);

  // PROPERTIES
  a_rd_release :
  assert property (@(posedge clk_i) !rst_ni || !rd_release || rd_release_ok);
  a_wr_release :
  assert property (@(posedge clk_i) !rst_ni || !wr_release || wr_release_ok);
  a_b_push :
  assert property (@(posedge clk_i) !rst_ni || b_push_ok);
  a_beat :
  assert property (@(posedge clk_i) !rst_ni || !u_release.rd_emit || beat_ok);
`else
  // ENVIRONMENT
  m_append_offered :
  assume property (@(posedge clk_i) disable iff (!rst_ni) rd_append_i |-> rd_offer_i);
  m_rd_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) rd_offer_i |-> slot_free[rd_append_slot_i]);
  m_wr_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) wr_append_i |-> slot_free[wr_append_slot_i]);
  m_apart :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    rd_offer_i && wr_append_i |-> rd_append_slot_i != wr_append_slot_i);

  // PROPERTIES
  a_rd_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_release |-> rd_release_ok);
  a_wr_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_release |-> wr_release_ok);
  a_b_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_push_ok);
  a_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_release.rd_emit |-> beat_ok);
`endif

endmodule
