// AXI4 clock crossing of five asynchronous FIFOs, with the reset rules of an initiator or a target port.
module tmw_axi_cdc #(
  parameter bit Target = 1'b0,            // 0: master on the endpoint side, 1: slave on the endpoint side
  parameter int unsigned IdW = tmw_pkg::IdW,
  parameter int unsigned AxDepth = 8,
  parameter int unsigned WDepth = 8,
  parameter int unsigned BDepth = 8,
  parameter int unsigned RDepth = 8,
  parameter int unsigned MaxReads = 48,   // transactions tracked on the endpoint side
  parameter int unsigned MaxWrites = 48,
  parameter int unsigned OpenIds = 32,    // IDs open at a target slave at once, per channel
  parameter type req_t = tmw_axi_pkg::ini128_req_t,
  parameter type rsp_t = tmw_axi_pkg::ini128_rsp_t
) (
  // PORT SIDE, where the master is
  input  logic slv_clk_i,
  input  logic slv_rst_ni,
  input  req_t slv_req_i,
  output rsp_t slv_rsp_o,
  input  logic slv_aw_cont_i,    // the AW on offer continues a burst a converter splits
  input  logic slv_ar_cont_i,
  output logic slv_down_o,       // either side in reset, or this side not up again since
  output logic slv_far_reset_o,  // the far side was reset, and this side is not up again
  output logic slv_open_o,       // the port side takes new requests and write data
  output logic slv_b_stray_o,    // the B on offer matched no request at the slave (target flavour)
  output logic slv_r_stray_o,    // the R beat on offer matched no request at the slave
  // FAR SIDE, toward the slave
  input  logic mst_clk_i,
  input  logic mst_rst_ni,
  output req_t mst_req_o,
  input  rsp_t mst_rsp_i,
  output logic mst_down_o,
  output logic mst_open_o        // the far side offers new requests now
);

  localparam int unsigned AxW = $bits(slv_req_i.aw);
  localparam int unsigned WW = $bits(slv_req_i.w);
  localparam int unsigned BW = $bits(slv_rsp_o.b);
  localparam int unsigned RW = $bits(slv_rsp_o.r);

  // The target flavour carries write data in runs of beats that share one data row, and
  // each write address with the number of runs of its burst.
  localparam int unsigned RowBytes = $bits(slv_req_i.w.strb);
  localparam int unsigned RowOffW = $clog2(RowBytes);
  localparam int unsigned RunCountW = $clog2(WDepth) + 1;
  localparam int unsigned AwEntryW = Target ? AxW + RunCountW : AxW;
  localparam int unsigned WEntryW = Target ? WW + 3 + 2 * RowOffW : WW;

  // The target flavour carries each response with a flag that it matched no request
  localparam int unsigned BEntryW = Target ? BW + 1 : BW;
  localparam int unsigned REntryW = Target ? RW + 1 : RW;

  typedef logic [AxW-1:0] ax_bits_t;
  typedef logic [BW-1:0] b_bits_t;
  typedef logic [RW-1:0] r_bits_t;
  typedef logic [AwEntryW-1:0] aw_entry_t;
  typedef logic [WEntryW-1:0] w_entry_t;
  typedef logic [BEntryW-1:0] b_entry_t;
  typedef logic [REntryW-1:0] r_entry_t;

  // FIFO PORTS
  logic aw_src_valid;
  logic aw_src_ready;
  logic aw_dst_valid;
  logic aw_dst_ready;
  logic w_src_valid;
  logic w_src_ready;
  logic w_dst_valid;
  logic w_dst_ready;
  logic w_dst_hold;
  logic ar_src_valid;
  logic ar_src_ready;
  logic ar_dst_valid;
  logic ar_dst_ready;
  logic b_src_valid;
  logic b_src_ready;
  logic b_dst_valid;
  logic b_dst_ready;
  logic r_src_valid;
  logic r_src_ready;
  logic r_dst_valid;
  logic r_dst_ready;

  aw_entry_t aw_src_data;
  aw_entry_t aw_dst_data;
  w_entry_t  w_src_data;
  w_entry_t  w_dst_data;
  ax_bits_t  ar_dst_data;
  b_entry_t  b_src_data;
  b_entry_t  b_dst_data;
  r_entry_t  r_src_data;
  r_entry_t  r_dst_data;

  logic [4:0] slv_up;  // AW, W, AR, B, R
  logic [4:0] mst_up;
  logic       mst_far_reset;  // slave side reset, master side not up again since
  logic       slv_far_live;   // far side out of reset, falls at once with its reset
  logic       mst_far_live;
  // Levels are used by the target flavour only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WDepth):0] w_dst_level;
  logic [$clog2(AxDepth):0] aw_dst_level;
  logic [$clog2(AxDepth):0] ar_dst_level;
  logic [$clog2(BDepth):0] b_dst_level;
  logic [$clog2(RDepth):0] r_dst_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // DOWN FLAGS
  tmw_cdc_side_down u_slv_down (
    .clk_i      (slv_clk_i),
    .rst_ni     (slv_rst_ni),
    .far_rst_ni (mst_rst_ni),
    .up_i       (slv_up),
    .down_o     (slv_down_o),
    .far_reset_o(slv_far_reset_o),
    .far_live_o (slv_far_live)
  );

  tmw_cdc_side_down u_mst_down (
    .clk_i      (mst_clk_i),
    .rst_ni     (mst_rst_ni),
    .far_rst_ni (slv_rst_ni),
    .up_i       (mst_up),
    .down_o     (mst_down_o),
    .far_reset_o(mst_far_reset),
    .far_live_o (mst_far_live)
  );

  // FIFOS
  // The target flavour offers its addresses and write runs to the slave from registers,
  // because the converter behind it and the port leave little of the endpoint cycle, and
  // the strobes of a run are still worked out from the head entry.
  // The request FIFOs publish an entry at the edge of its write, because the AR path has
  // no cycle to spare. An entry that a reset of the pushing side cuts is never offered,
  // since the far side gates its requests by that reset and drops them in its round.
  tmw_cdc_fifo #(
    .data_t      (aw_entry_t),
    .Depth       (AxDepth),
    .HeadRegister(Target),
    .StagedPublish(1'b0)
  ) u_aw_fifo (
    .src_clk_i  (slv_clk_i),
    .src_rst_ni (slv_rst_ni),
    .src_valid_i(aw_src_valid),
    .src_ready_o(aw_src_ready),
    .src_data_i (aw_src_data),
    .src_up_o   (slv_up[0]),
    .dst_clk_i  (mst_clk_i),
    .dst_rst_ni (mst_rst_ni),
    .dst_valid_o(aw_dst_valid),
    .dst_ready_i(aw_dst_ready),
    .dst_data_o (aw_dst_data),
    .dst_hold_i (1'b0),
    .dst_up_o   (mst_up[0]),
    .dst_level_o(aw_dst_level)
  );

  tmw_cdc_fifo #(
    .data_t       (w_entry_t),
    .Depth        (WDepth),
    .HeadRegister (Target),
    .StagedPublish(1'b0)
  ) u_w_fifo (
    .src_clk_i  (slv_clk_i),
    .src_rst_ni (slv_rst_ni),
    .src_valid_i(w_src_valid),
    .src_ready_o(w_src_ready),
    .src_data_i (w_src_data),
    .src_up_o   (slv_up[1]),
    .dst_clk_i  (mst_clk_i),
    .dst_rst_ni (mst_rst_ni),
    .dst_valid_o(w_dst_valid),
    .dst_ready_i(w_dst_ready),
    .dst_data_o (w_dst_data),
    .dst_hold_i (w_dst_hold),
    .dst_up_o   (mst_up[1]),
    .dst_level_o(w_dst_level)
  );

  tmw_cdc_fifo #(
    .data_t      (ax_bits_t),
    .Depth       (AxDepth),
    .HeadRegister(Target),
    .StagedPublish(1'b0)
  ) u_ar_fifo (
    .src_clk_i  (slv_clk_i),
    .src_rst_ni (slv_rst_ni),
    .src_valid_i(ar_src_valid),
    .src_ready_o(ar_src_ready),
    .src_data_i (slv_req_i.ar),
    .src_up_o   (slv_up[2]),
    .dst_clk_i  (mst_clk_i),
    .dst_rst_ni (mst_rst_ni),
    .dst_valid_o(ar_dst_valid),
    .dst_ready_i(ar_dst_ready),
    .dst_data_o (ar_dst_data),
    .dst_hold_i (1'b0),
    .dst_up_o   (mst_up[2]),
    .dst_level_o(ar_dst_level)
  );

  tmw_cdc_fifo #(
    .data_t(b_entry_t),
    .Depth (BDepth)
  ) u_b_fifo (
    .src_clk_i  (mst_clk_i),
    .src_rst_ni (mst_rst_ni),
    .src_valid_i(b_src_valid),
    .src_ready_o(b_src_ready),
    .src_data_i (b_src_data),
    .src_up_o   (mst_up[3]),
    .dst_clk_i  (slv_clk_i),
    .dst_rst_ni (slv_rst_ni),
    .dst_valid_o(b_dst_valid),
    .dst_ready_i(b_dst_ready),
    .dst_data_o (b_dst_data),
    .dst_hold_i (1'b0),
    .dst_up_o   (slv_up[3]),
    .dst_level_o(b_dst_level)
  );

  tmw_cdc_fifo #(
    .data_t(r_entry_t),
    .Depth (RDepth)
  ) u_r_fifo (
    .src_clk_i  (mst_clk_i),
    .src_rst_ni (mst_rst_ni),
    .src_valid_i(r_src_valid),
    .src_ready_o(r_src_ready),
    .src_data_i (r_src_data),
    .src_up_o   (mst_up[4]),
    .dst_clk_i  (slv_clk_i),
    .dst_rst_ni (slv_rst_ni),
    .dst_valid_o(r_dst_valid),
    .dst_ready_i(r_dst_ready),
    .dst_data_o (r_dst_data),
    .dst_hold_i (1'b0),
    .dst_up_o   (slv_up[4]),
    .dst_level_o(r_dst_level)
  );

  if (!Target) begin : g_initiator
    // INITIATOR: THE ENDPOINT SIDE ANSWERS FOR A FABRIC IN RESET
    // Every accepted transaction is counted until its response leaves. When a fabric reset
    // clears the FIFOs, each one still open is completed here with SLVERR.
    localparam int unsigned NumIds = 1 << IdW;
    localparam int unsigned WriteCountW = $clog2(MaxWrites + 1);

    typedef logic [WriteCountW-1:0] write_count_t;

    logic                               flush_q;    // answering for the fabric
    logic                               b_flush_q;  // response FIFO seen down in this flush
    logic                               r_flush_q;
    write_count_t [NumIds-1:0]          write_count_q;
    write_count_t                       write_total_q;
    write_count_t                       w_owed_q;   // accepted writes still short of WLAST
    logic [NumIds-1:0][7:0]             r_beat_q;

    logic           aw_ok;
    logic           ar_ok;
    logic           aw_cut_ok;
    logic           ar_cut_ok;
    logic           aw_fire;
    logic           w_fire;
    logic           b_fire;
    logic           r_fire;
    logic           rq_full;
    logic           rq_empty;
    logic           rq_head_valid;
    logic [7:0]     rq_head;
    // The lane is the ID itself
    /* verilator lint_off UNUSEDSIGNAL */
    logic [IdW-1:0] rq_head_lane;
    logic [IdW-1:0] rq_lookup_lane;
    logic           rq_lookup_hit;
    logic [NumIds-1:0][7:0] rq_lane_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [IdW-1:0] rq_head_id_q;  // the ID looked up in the table, a register
    logic [IdW-1:0] r_gen_id_next;
    logic           r_gen_arm;
    logic           rq_pop_q;     // a read ended last cycle, its entry leaves the table now
    logic [IdW-1:0] rq_pop_id_q;
    logic [7:0]     rq_pop_beats_q;
    logic [NumIds-1:0]          rq_lane_valid;
    logic [NumIds-1:0][IdW-1:0] rq_lane_id;

    logic           b_gen_valid;
    logic [IdW-1:0] b_gen_id;
    logic           b_gen_armed_q;  // b_gen_id_q names a write still open
    logic [IdW-1:0] b_gen_id_q;
    logic           r_gen_valid;
    logic [IdW-1:0] r_gen_id;
    logic           r_gen_armed_q;
    logic [IdW-1:0] r_gen_id_q;

    // Requests
    // Every request handshake of the port stops from the first edge of a fabric reset. The
    // down flag follows two or three cycles later, and the flush after it.
    assign aw_ok = slv_far_live && !slv_down_o && !flush_q
        && write_total_q != write_count_t'(MaxWrites);
    assign ar_ok = slv_far_live && !slv_down_o && !flush_q && !rq_full;

    // A piece that continues a burst of a width converter is taken during a flush and ended
    // with SLVERR like the earlier pieces of its burst, so no part of a burst that a fabric
    // reset cut reaches the fabric after the reset. The flush lasts until the burst's last
    // piece has been taken.
    assign aw_cut_ok = slv_far_live && flush_q && slv_aw_cont_i
        && write_total_q != write_count_t'(MaxWrites);
    assign ar_cut_ok = slv_far_live && flush_q && slv_ar_cont_i && !rq_full;

    // A converter in front that ends a burst itself takes it only when this side would
    assign slv_open_o = slv_far_live && !slv_down_o && !flush_q;

    assign aw_src_valid = slv_req_i.aw_valid && aw_ok;
    assign ar_src_valid = slv_req_i.ar_valid && ar_ok;
    // Data is taken only for an accepted write, so a flush always knows which beats it owes
    assign w_src_valid  = slv_req_i.w_valid && w_owed_q != '0 && !flush_q && slv_far_live;

    assign slv_rsp_o.aw_ready = (aw_src_ready && aw_ok) || aw_cut_ok;
    assign slv_rsp_o.ar_ready = (ar_src_ready && ar_ok) || ar_cut_ok;
    assign slv_rsp_o.w_ready  = slv_far_live && (w_owed_q != '0) && (flush_q || w_src_ready);

    assign aw_fire = slv_req_i.aw_valid && slv_rsp_o.aw_ready;
    assign w_fire  = slv_req_i.w_valid && slv_rsp_o.w_ready;

    // Completions made here
    // The ID of the next completion is picked a cycle ahead and held until it has left, so
    // the search over the open IDs stays out of the response path. Completions come one
    // cycle apart, which matters only during a flush.
    always_comb begin
      b_gen_id = '0;
      for (int i = NumIds - 1; i >= 0; i--) begin
        if (write_count_q[i] != '0) b_gen_id = IdW'(i);
      end
      r_gen_id = '0;
      for (int i = NumIds - 1; i >= 0; i--) begin
        if (rq_lane_valid[i]) r_gen_id = rq_lane_id[i];
      end
    end

    assign b_gen_valid = b_flush_q && b_gen_armed_q && w_owed_q == '0;
    assign r_gen_valid = r_flush_q && r_gen_armed_q && !rq_pop_q;

    always_ff @(posedge slv_clk_i or negedge slv_rst_ni) begin
      if (!slv_rst_ni) begin
        b_gen_armed_q <= 1'b0;
        b_gen_id_q    <= '0;
        r_gen_armed_q <= 1'b0;
        r_gen_id_q    <= '0;
      end else begin
        if (b_gen_valid && slv_req_i.b_ready) begin
          b_gen_armed_q <= 1'b0;
        end else if (!b_gen_armed_q && b_flush_q && write_total_q != '0) begin
          b_gen_armed_q <= 1'b1;
          b_gen_id_q    <= b_gen_id;
        end
        if (r_gen_valid && slv_req_i.r_ready && slv_rsp_o.r.last) begin
          r_gen_armed_q <= 1'b0;
        end else if (r_gen_arm) begin
          r_gen_armed_q <= 1'b1;
          r_gen_id_q    <= r_gen_id;
        end
      end
    end

    // Responses
    always_comb begin
      slv_rsp_o.b       = b_dst_data;
      slv_rsp_o.b_valid = b_dst_valid;
      if (b_gen_valid) begin
        slv_rsp_o.b.id    = b_gen_id_q;
        slv_rsp_o.b.resp  = tmw_pkg::RespSlvErr;
        slv_rsp_o.b_valid = 1'b1;
      end
      slv_rsp_o.r       = r_dst_data;
      slv_rsp_o.r_valid = r_dst_valid;
      if (r_gen_valid) begin
        slv_rsp_o.r.id    = r_gen_id_q;
        slv_rsp_o.r.data  = '0;
        slv_rsp_o.r.resp  = tmw_pkg::RespSlvErr;
        slv_rsp_o.r.last  = r_beat_q[r_gen_id_q] == rq_head;
        slv_rsp_o.r_valid = 1'b1;
      end
    end

    assign b_dst_ready = slv_req_i.b_ready;
    assign r_dst_ready = slv_req_i.r_ready;
    assign b_fire = slv_rsp_o.b_valid && slv_req_i.b_ready;
    assign r_fire = slv_rsp_o.r_valid && slv_req_i.r_ready;

    // Read table: the burst length of every open read, per ID in order
    // A read leaves the table a cycle after its last beat, which keeps the table lookup out of
    // the R path. Its head is then read for the pop, and otherwise for the completion made
    // here, which waits for the pop. IDs map straight to lanes.
    // The looked-up ID is registered from the next values of both. The pop takes its lane
    // from a register of its own, which equals the looked-up ID in a pop cycle, so the pop
    // logic inside the table and the head select do not load the same flops.
    assign r_gen_arm = !(r_gen_valid && slv_req_i.r_ready && slv_rsp_o.r.last) && !r_gen_armed_q
        && r_flush_q && (|rq_lane_valid) && !rq_pop_q;
    assign r_gen_id_next = r_gen_arm ? r_gen_id : r_gen_id_q;

    always_ff @(posedge slv_clk_i or negedge slv_rst_ni) begin
      if (!slv_rst_ni) begin
        rq_head_id_q <= '0;
      end else begin
        rq_head_id_q <= (r_fire && slv_rsp_o.r.last) ? slv_rsp_o.r.id : r_gen_id_next;
      end
    end

    always_ff @(posedge slv_clk_i or negedge slv_rst_ni) begin
      if (!slv_rst_ni) begin
        rq_pop_q       <= 1'b0;
        rq_pop_id_q    <= '0;
        rq_pop_beats_q <= '0;
      end else begin
        rq_pop_q       <= r_fire && slv_rsp_o.r.last;
        rq_pop_id_q    <= slv_rsp_o.r.id;
        rq_pop_beats_q <= r_beat_q[slv_rsp_o.r.id];
      end
    end

    tmw_id_queue #(
      .IdW         (IdW),
      .NumLanes    (NumIds),
      .Depth       (MaxReads),
      .data_t      (logic [7:0]),
      .PushRegister(1'b1),
      .PopByLane   (1'b1)
    ) u_read_table (
      .clk_i        (slv_clk_i),
      .rst_ni       (slv_rst_ni),
      .push_i       (slv_req_i.ar_valid && slv_rsp_o.ar_ready),
      .push_id_i    (slv_req_i.ar.id),
      .push_data_i  (slv_req_i.ar.len),
      .full_o       (rq_full),
      .head_id_i    (rq_head_id_q),
      .head_lane_i  ('0),
      .lookup_id_i  ('0),
      .lookup_lane_o(rq_lookup_lane),
      .lookup_hit_o (rq_lookup_hit),
      .head_valid_o (rq_head_valid),
      .head_lane_o  (rq_head_lane),
      .head_data_o  (rq_head),
      .pop_i        (rq_pop_q),
      .pop_lane_i   (rq_pop_id_q),
      .lane_valid_o (rq_lane_valid),
      .lane_id_o    (rq_lane_id),
      .lane_data_o  (rq_lane_data),
      .empty_o      (rq_empty)
    );

    // Counts
    // The handshakes of the port arrive late, so they only pick among values formed from
    // the registers: each count plus one, minus one, or kept. The lane of a B or R beat
    // comes from the FIFO or the completion register, and only its ready is late.
    logic              w_last_fire;
    logic [NumIds-1:0] b_lane;       // B on offer, by its ID
    logic [NumIds-1:0] r_lane;
    logic [NumIds-1:0] count_up;
    logic [NumIds-1:0] count_down;
    logic [NumIds-1:0] beat_step;
    write_count_t      write_total_next;
    write_count_t      w_owed_next;

    assign w_last_fire = w_fire && slv_req_i.w.last;

    always_comb begin
      for (int i = 0; i < NumIds; i++) begin
        b_lane[i]     = slv_rsp_o.b_valid && slv_rsp_o.b.id == IdW'(i);
        r_lane[i]     = slv_rsp_o.r_valid && slv_rsp_o.r.id == IdW'(i);
        count_up[i]   = aw_fire && slv_req_i.aw.id == IdW'(i);
        count_down[i] = slv_req_i.b_ready && b_lane[i];
        beat_step[i]  = slv_req_i.r_ready && r_lane[i];
      end

      case ({aw_fire, b_fire})
        2'b10:   write_total_next = write_total_q + 1'b1;
        2'b01:   write_total_next = write_total_q - 1'b1;
        default: write_total_next = write_total_q;
      endcase

      case ({aw_fire, w_last_fire})
        2'b10:   w_owed_next = w_owed_q + 1'b1;
        2'b01:   w_owed_next = w_owed_q - 1'b1;
        default: w_owed_next = w_owed_q;
      endcase
    end

    always_ff @(posedge slv_clk_i or negedge slv_rst_ni) begin
      if (!slv_rst_ni) begin
        flush_q       <= 1'b1;
        b_flush_q     <= 1'b0;
        r_flush_q     <= 1'b0;
        write_count_q <= '0;
        write_total_q <= '0;
        w_owed_q      <= '0;
        r_beat_q      <= '0;
      end else begin
        // Flush from the first FIFO that goes down until all are up and nothing is open
        if (slv_down_o) begin
          flush_q <= 1'b1;
        end else if (write_total_q == '0 && rq_empty && w_owed_q == '0 && !slv_aw_cont_i
                     && !slv_ar_cont_i) begin
          flush_q <= 1'b0;
        end
        b_flush_q <= flush_q && (b_flush_q || !slv_up[3]);
        r_flush_q <= flush_q && (r_flush_q || !slv_up[4]);

        for (int i = 0; i < NumIds; i++) begin
          if (count_up[i] != count_down[i]) begin
            write_count_q[i] <= count_up[i] ? write_count_q[i] + 1'b1 : write_count_q[i] - 1'b1;
          end
          if (beat_step[i]) begin
            r_beat_q[i] <= slv_rsp_o.r.last ? '0 : r_beat_q[i] + 1'b1;
          end
        end
        write_total_q <= write_total_next;
        w_owed_q      <= w_owed_next;
      end
    end

    assign aw_src_data = slv_req_i.aw;
    assign w_src_data  = slv_req_i.w;
    assign b_src_data  = mst_rsp_i.b;
    assign r_src_data  = mst_rsp_i.r;
    assign slv_b_stray_o = 1'b0;
    assign slv_r_stray_o = 1'b0;

    // Fabric side
    // Requests are offered only while every FIFO of this side is up, because the interface
    // takes nothing while ep_reset_i is high. After an endpoint reset the entries still
    // queued here are taken and dropped, so the reset round is not held up by them; an entry
    // that was on offer is withdrawn with them, which the interface ignores in that state.
    // After a fabric reset alone the entries are newer than the reset and wait instead.
    logic drop;

    assign drop = mst_far_reset && mst_down_o;

    assign mst_req_o.aw       = aw_dst_data;
    assign mst_req_o.aw_valid = aw_dst_valid && !mst_down_o;
    assign aw_dst_ready       = drop || (mst_rsp_i.aw_ready && !mst_down_o);
    assign mst_req_o.w        = w_dst_data;
    assign mst_req_o.w_valid  = w_dst_valid && !mst_down_o;
    assign w_dst_ready        = drop || (mst_rsp_i.w_ready && !mst_down_o);
    assign w_dst_hold         = 1'b0;
    assign mst_req_o.ar       = ar_dst_data;
    assign mst_req_o.ar_valid = ar_dst_valid && !mst_down_o;
    assign ar_dst_ready       = drop || (mst_rsp_i.ar_ready && !mst_down_o);
    assign mst_open_o         = mst_far_live && !mst_down_o;
    // Responses for an endpoint in reset are not taken, from the first edge of its reset
    assign b_src_valid        = mst_rsp_i.b_valid && mst_far_live;
    assign mst_req_o.b_ready  = b_src_ready && mst_far_live;
    assign r_src_valid        = mst_rsp_i.r_valid && mst_far_live;
    assign mst_req_o.r_ready  = r_src_ready && mst_far_live;

    // Assertions of this flavour
`ifndef SYNTHESIS
    // Lint takes the reset in disable iff for a synchronous use of it
    /* verilator lint_off SYNCASYNCNET */
    // verilog_format: off
    a_b_open :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        slv_rsp_o.b_valid |-> write_count_q[slv_rsp_o.b.id] != '0);
    a_r_open :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        slv_rsp_o.r_valid |-> rq_lane_valid[slv_rsp_o.r.id]);
    a_head_id_registered :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        rq_head_id_q == (rq_pop_q ? rq_pop_id_q : r_gen_id_q));
    a_r_last_on_length :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        rq_pop_q |-> rq_head_valid && rq_pop_beats_q == rq_head);
    a_one_response_source :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        !(b_gen_valid && b_dst_valid) && !(r_gen_valid && r_dst_valid));
    a_no_accept_in_flush :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        flush_q |-> !(slv_rsp_o.aw_ready && !slv_aw_cont_i) && !(slv_rsp_o.ar_ready && !slv_ar_cont_i));
    a_nothing_cut_reaches_fabric :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        flush_q |-> !aw_src_valid && !ar_src_valid);
    // verilog_format: on
    /* verilator lint_on SYNCASYNCNET */
`endif

  end else begin : g_target
    // TARGET: THE ENDPOINT SIDE DRAINS THE SLAVE AFTER A FABRIC RESET
    // A write leaves only with all its data in the W FIFO. After a fabric reset the
    // bursts already started are finished, every response still owed by the slave is taken
    // and dropped, and no new request leaves until then. A response that matches no
    // request is passed on flagged, in a drain too.
    localparam int unsigned OpenW = $clog2(MaxReads > MaxWrites ? MaxReads + 1 : MaxWrites + 1);
    localparam int unsigned LevelW = $clog2(WDepth) + 1;
    localparam int unsigned DataW = 8 * RowBytes;

    typedef logic [OpenW-1:0] open_t;
    typedef logic [LevelW:0] owed_t;
    typedef logic [RunCountW-1:0] run_count_t;
    typedef logic [RowOffW-1:0] row_off_t;
    typedef logic [RowBytes-1:0] lanes_t;
    typedef tmw_conv_pkg::page_addr_t page_addr_t;

    // Beats of one burst that fall in one data row, in address order
    typedef struct packed {
      logic [DataW-1:0] data;
      lanes_t           strb;
      logic             last;      // of the burst
      logic [2:0]       size;
      row_off_t         start;     // row offset of the first beat
      row_off_t         beats_m1;
    } run_t;

    typedef struct packed {
      ax_bits_t   ax;
      run_count_t runs;
    } aw_run_t;

    function automatic lanes_t lanes_of(row_off_t offset, logic [2:0] size);
      row_off_t base;
      base = offset & ~row_off_t'((64'd1 << size) - 64'd1);
      return lanes_t'((64'd1 << (64'd1 << size)) - 64'd1) << base;
    endfunction

    // PORT SIDE: WRITE DATA GATHERED IN RUNS
    // A write address waits here until the last run of its burst enters the W FIFO, and
    // crosses with the run count. Data is taken only for a waiting address, so the beat
    // addresses of every run are known.
    localparam int unsigned PendDepth = 2;

    logic                 pend_full;
    logic                 pend_empty;
    ax_bits_t             pend_bits;
    // Only the shape fields of the write address are read
    /* verilator lint_off UNUSEDSIGNAL */
    req_t                 pend;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                 pack_first_q;
    page_addr_t           pack_addr_q;
    logic [7:0]           pack_beat_q;
    logic                 run_open_q;  // earlier beats of the run are held
    row_off_t             run_start_q;
    row_off_t             run_beats_q;
    logic [DataW-1:0]     run_data_q;
    lanes_t               run_strb_q;
    run_count_t           runs_q;      // runs of the burst already in the W FIFO
    page_addr_t           beat_addr;
    page_addr_t           beat_next;
    lanes_t               beat_lanes;
    logic                 burst_end;
    logic                 run_end;
    logic                 w_take;
    run_t                 run_in;
    aw_run_t              aw_in;
    // The occupancy is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(PendDepth+1)-1:0] pend_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Every request handshake of the port stops from the first edge of an endpoint reset
    assign slv_rsp_o.aw_ready = slv_far_live && !pend_full && !slv_down_o;

    tmw_sync_fifo #(
      .data_t(ax_bits_t),
      .Depth (PendDepth)
    ) u_pending (
      .clk_i      (slv_clk_i),
      .rst_ni     (slv_rst_ni),
      .clear_i    (slv_down_o),
      .push_i     (slv_req_i.aw_valid && slv_rsp_o.aw_ready),
      .push_data_i(slv_req_i.aw),
      .full_o     (pend_full),
      .pop_i      (aw_src_valid),
      .head_o     (pend_bits),
      .empty_o    (pend_empty),
      .count_o    (pend_count)
    );

    always_comb begin
      pend    = '0;
      pend.aw = pend_bits;
    end

    assign beat_addr = pack_first_q ? pend.aw.addr[tmw_conv_pkg::PageW-1:0] : pack_addr_q;
    assign beat_next = tmw_conv_pkg::next_addr(
        beat_addr, pend.aw.size, pend.aw.burst, tmw_conv_pkg::wrap_mask(pend.aw.len, pend.aw.size)
    );
    assign beat_lanes = lanes_of(beat_addr[RowOffW-1:0], pend.aw.size);
    assign burst_end = pack_beat_q == pend.aw.len;

    // A run ends where the next beat leaves the row or goes back in it (FIXED, a wrap)
    assign run_end = burst_end
        || beat_next[tmw_conv_pkg::PageW-1:RowOffW] != beat_addr[tmw_conv_pkg::PageW-1:RowOffW]
        || beat_next[RowOffW-1:0] <= beat_addr[RowOffW-1:0];

    assign slv_rsp_o.w_ready = slv_far_live && !pend_empty && !slv_down_o
        && (!run_end || (w_src_ready && (!burst_end || aw_src_ready)));
    assign w_take = slv_req_i.w_valid && slv_rsp_o.w_ready;
    assign w_src_valid = w_take && run_end;
    assign aw_src_valid = w_take && burst_end;

    always_comb begin
      run_in.data = slv_req_i.w.data;
      if (run_open_q) begin
        for (int b = 0; b < RowBytes; b++) begin
          if (!beat_lanes[b]) run_in.data[8*b+:8] = run_data_q[8*b+:8];
        end
      end
      run_in.strb     = (run_open_q ? run_strb_q : '0) | (slv_req_i.w.strb & beat_lanes);
      run_in.last     = burst_end;
      run_in.size     = pend.aw.size;
      run_in.start    = run_open_q ? run_start_q : beat_addr[RowOffW-1:0];
      run_in.beats_m1 = run_open_q ? run_beats_q : '0;
    end

    assign w_src_data = run_in;
    assign aw_in.ax   = pend_bits;
    assign aw_in.runs = runs_q + 1'b1;
    assign aw_src_data = aw_in;

    always_ff @(posedge slv_clk_i or negedge slv_rst_ni) begin
      if (!slv_rst_ni) begin
        pack_first_q <= 1'b1;
        pack_addr_q  <= '0;
        pack_beat_q  <= '0;
        run_open_q   <= 1'b0;
        run_start_q  <= '0;
        run_beats_q  <= '0;
        runs_q       <= '0;
      end else if (slv_down_o) begin
        pack_first_q <= 1'b1;
        pack_beat_q  <= '0;
        run_open_q   <= 1'b0;
        run_beats_q  <= '0;
        runs_q       <= '0;
      end else if (w_take) begin
        pack_first_q <= burst_end;
        pack_addr_q  <= beat_next;
        pack_beat_q  <= burst_end ? '0 : pack_beat_q + 1'b1;
        run_open_q   <= !run_end;
        run_start_q  <= run_in.start;
        run_beats_q  <= run_end ? '0 : run_in.beats_m1 + 1'b1;
        runs_q       <= burst_end ? '0 : runs_q + run_count_t'(run_end);
      end
    end

    always_ff @(posedge slv_clk_i) begin
      if (w_take && !run_end) begin
        run_data_q <= run_in.data;
        run_strb_q <= run_in.strb;
      end
    end

    // ENDPOINT SIDE
    logic    live_q;           // out of reset, so responses may be taken
    logic    drain_q;
    logic    halt;             // no new request, from the first cycle of a reset
    open_t   reads_open_q;
    open_t   writes_open_q;
    owed_t   w_owed_q;         // runs of issued writes still to send
    row_off_t out_beat_q;      // beat within the run at the head of the W FIFO
    row_off_t out_offset;
    logic    out_run_end;
    logic    aw_shown_q;       // write address offered and not yet taken
    logic    ar_shown_q;
    logic    aw_room;
    logic    aw_allowed;
    logic    ar_allowed;
    logic    aw_fire;
    logic    w_fire;
    logic    ar_fire;
    logic    [1:0] id_room;    // AW, AR: a new ID surely finds a lane
    logic    [1:0] known;      // B, R: the response taken a cycle ago has a lane
    logic    [1:0] answered;   // and closed a request
    aw_run_t aw_out;
    run_t    run_out;

    assign aw_out  = aw_dst_data;
    assign run_out = w_dst_data;

    assign aw_room = owed_t'(w_dst_level) >= w_owed_q + owed_t'(aw_out.runs);
    assign halt = drain_q || mst_down_o;
    // A new request is not offered from the first edge of a fabric reset. One already on
    // offer stays, as AXI requires.
    assign aw_allowed = aw_shown_q || (mst_far_live && !halt && aw_room && id_room[0]
        && writes_open_q != open_t'(MaxWrites));
    assign ar_allowed = ar_shown_q
        || (mst_far_live && !halt && id_room[1] && reads_open_q != open_t'(MaxReads));
    assign mst_open_o = mst_far_live && !halt;

    always_comb begin
      row_off_t step;
      step = row_off_t'(out_beat_q << run_out.size);
      out_offset = run_out.start + step;
    end

    assign out_run_end = out_beat_q == run_out.beats_m1;

    // After a fabric reset the requests still queued here are taken and dropped, so the
    // reset round is not held up by them. One already on offer is issued, and the data of
    // issued writes is sent.
    logic drop;

    assign drop = mst_far_reset && mst_down_o;

    assign mst_req_o.aw       = aw_out.ax;
    assign mst_req_o.aw_valid = aw_dst_valid && aw_allowed;
    assign aw_dst_ready       = (drop && !aw_shown_q) || (mst_rsp_i.aw_ready && aw_allowed);
    assign mst_req_o.w.data   = run_out.data;
    assign mst_req_o.w.strb   = run_out.strb & lanes_of(out_offset, run_out.size);
    assign mst_req_o.w.last   = run_out.last && out_run_end;
    assign mst_req_o.w_valid  = w_dst_valid && w_owed_q != '0;
    assign w_dst_ready        = w_owed_q != '0 ? mst_rsp_i.w_ready && out_run_end
        : drop && !mst_req_o.aw_valid;
    assign mst_req_o.ar       = ar_dst_data;
    assign mst_req_o.ar_valid = ar_dst_valid && ar_allowed;
    assign ar_dst_ready       = (drop && !ar_shown_q) || (mst_rsp_i.ar_ready && ar_allowed);
    // The W FIFO may clear only when no issued write still needs its data
    assign w_dst_hold         = w_owed_q != '0 || mst_req_o.aw_valid;

    assign aw_fire = mst_req_o.aw_valid && mst_rsp_i.aw_ready;
    assign w_fire  = mst_req_o.w_valid && mst_rsp_i.w_ready;
    assign ar_fire = mst_req_o.ar_valid && mst_rsp_i.ar_ready;

    // RESPONSES
    // Every B and R beat waits one cycle in a register while the lanes look up its ID, and
    // enters its FIFO flagged when no lane holds it. In a drain the flagged ones are still
    // pushed, once the FIFO is up again, and every other response is dropped. The port
    // ready looks only at the register and the FIFO, never at the lookup, so while the
    // FIFO is down in a drain the register takes a response every second cycle.
    logic    b_take;
    logic    b_ready;
    logic    b_stray;
    b_bits_t b_hold;
    logic    r_take;
    logic    r_ready;
    logic    r_stray;
    r_bits_t r_hold;

    tmw_cdc_rsp_hold #(
      .data_t(b_bits_t)
    ) u_b_hold (
      .clk_i       (mst_clk_i),
      .rst_ni      (mst_rst_ni),
      .live_i      (live_q),
      .drain_i     (drain_q),
      .valid_i     (mst_rsp_i.b_valid),
      .data_i      (mst_rsp_i.b),
      .ready_o     (b_ready),
      .take_o      (b_take),
      .known_i     (known[0]),
      .push_valid_o(b_src_valid),
      .push_stray_o(b_stray),
      .push_data_o (b_hold),
      .push_ready_i(b_src_ready)
    );

    tmw_cdc_rsp_hold #(
      .data_t(r_bits_t)
    ) u_r_hold (
      .clk_i       (mst_clk_i),
      .rst_ni      (mst_rst_ni),
      .live_i      (live_q),
      .drain_i     (drain_q),
      .valid_i     (mst_rsp_i.r_valid),
      .data_i      (mst_rsp_i.r),
      .ready_o     (r_ready),
      .take_o      (r_take),
      .known_i     (known[1]),
      .push_valid_o(r_src_valid),
      .push_stray_o(r_stray),
      .push_data_o (r_hold),
      .push_ready_i(r_src_ready)
    );

    assign mst_req_o.b_ready = b_ready;
    assign mst_req_o.r_ready = r_ready;
    assign b_src_data = {b_stray, b_hold};
    assign r_src_data = {r_stray, r_hold};

    always_ff @(posedge mst_clk_i or negedge mst_rst_ni) begin
      if (!mst_rst_ni) begin
        live_q        <= 1'b0;
        drain_q       <= 1'b1;
        reads_open_q  <= '0;
        writes_open_q <= '0;
        w_owed_q      <= '0;
        out_beat_q    <= '0;
        aw_shown_q    <= 1'b0;
        ar_shown_q    <= 1'b0;
      end else begin
        live_q <= 1'b1;
        if (mst_down_o) begin
          drain_q <= 1'b1;
        end else if (reads_open_q == '0 && writes_open_q == '0 && w_owed_q == '0
                     && !aw_shown_q && !ar_shown_q) begin
          drain_q <= 1'b0;
        end
        reads_open_q  <= reads_open_q + open_t'(ar_fire) - open_t'(answered[1]);
        writes_open_q <= writes_open_q + open_t'(aw_fire) - open_t'(answered[0]);
        w_owed_q <= w_owed_q + (aw_fire ? owed_t'(aw_out.runs) : '0)
            - owed_t'(w_fire && out_run_end);
        if (w_fire) out_beat_q <= out_run_end ? '0 : out_beat_q + 1'b1;
        aw_shown_q <= mst_req_o.aw_valid && !mst_rsp_i.aw_ready;
        ar_shown_q <= mst_req_o.ar_valid && !mst_rsp_i.ar_ready;
      end
    end

    // OPEN IDS AT THE SLAVE
    // A B, or an R beat with RLAST, closes a request only when one of its ID and channel is
    // open. Anything else matches no request and must not move the counts, or the drain
    // after the next fabric reset would wait for good. Every R beat is looked up, so each
    // beat of a burst that matches no request is flagged.
    typedef logic [IdW-1:0] id_t;

    logic [1:0] issue;
    logic [1:0] answer;
    id_t  [1:0] issue_id;
    id_t  [1:0] answer_id;
    logic [1:0] answer_last;

    assign issue       = {ar_fire, aw_fire};
    assign issue_id    = {mst_req_o.ar.id, mst_req_o.aw.id};
    assign answer      = {r_take, b_take};
    assign answer_id   = {mst_rsp_i.r.id, mst_rsp_i.b.id};
    assign answer_last = {mst_rsp_i.r.last, 1'b1};

    for (genvar ch = 0; ch < 2; ch++) begin : g_open
      // The crossing waits for no idle channel
      /* verilator lint_off UNUSEDSIGNAL */
      logic idle;
      /* verilator lint_on UNUSEDSIGNAL */

      tmw_open_ids #(
        .IdW    (IdW),
        .Lanes  (OpenIds),
        .MaxOpen(ch == 0 ? MaxWrites : MaxReads)
      ) u_open_ids (
        .clk_i        (mst_clk_i),
        .rst_ni       (mst_rst_ni),
        .issue_i      (issue[ch]),
        .issue_id_i   (issue_id[ch]),
        .answer_i     (answer[ch]),
        .answer_id_i  (answer_id[ch]),
        .answer_last_i(answer_last[ch]),
        .known_o      (known[ch]),
        .answered_o   (answered[ch]),
        .room_o       (id_room[ch]),
        .idle_o       (idle)
      );
    end

    // Pieces of a converter's bursts come from the initiator side only
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cont;
    assign unused_cont = slv_aw_cont_i ^ slv_ar_cont_i;
    /* verilator lint_on UNUSEDSIGNAL */

    // Port side toward the target NI, write channels above
    assign slv_open_o         = slv_far_live && !slv_down_o;
    assign ar_src_valid       = slv_req_i.ar_valid && !slv_down_o && slv_far_live;
    assign slv_rsp_o.ar_ready = ar_src_ready && !slv_down_o && slv_far_live;
    assign slv_rsp_o.b        = b_dst_data[BW-1:0];
    assign slv_rsp_o.b_valid  = b_dst_valid;
    assign slv_b_stray_o      = b_dst_data[BW];
    assign b_dst_ready        = slv_req_i.b_ready;
    assign slv_rsp_o.r        = r_dst_data[RW-1:0];
    assign slv_rsp_o.r_valid  = r_dst_valid;
    assign slv_r_stray_o      = r_dst_data[RW];
    assign r_dst_ready        = slv_req_i.r_ready;

    // Assertions of this flavour
`ifndef SYNTHESIS
    // Lint takes the reset in disable iff for a synchronous use of it
    /* verilator lint_off SYNCASYNCNET */
    // verilog_format: off
    a_w_last_on_length :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        w_take |-> slv_req_i.w.last == burst_end);
    a_runs_fit_w_fifo :
    assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
        aw_src_valid |-> int'(aw_in.runs) <= WDepth);
    a_burst_fits_w_fifo :
    assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni)
        aw_dst_valid |-> int'(aw_out.runs) <= WDepth && aw_out.runs != '0);
    a_data_at_hand :
    assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni)
        w_owed_q != '0 |-> w_dst_valid);
    a_no_new_request_in_drain :
    assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni)
        drain_q && !aw_shown_q |-> !mst_req_o.aw_valid);
    a_no_new_read_in_drain :
    assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni)
        drain_q && !ar_shown_q |-> !mst_req_o.ar_valid);
    // verilog_format: on
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The initiator withdraws requests from an interface that is flushing them
  logic withdraw_ok;
  assign withdraw_ok = !Target && mst_down_o;

  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_slv_b_stable :
  assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
      slv_rsp_o.b_valid && !slv_req_i.b_ready |=> slv_rsp_o.b_valid && $stable(slv_rsp_o.b));
  a_slv_r_stable :
  assert property (@(posedge slv_clk_i) disable iff (!slv_rst_ni)
      slv_rsp_o.r_valid && !slv_req_i.r_ready |=> slv_rsp_o.r_valid && $stable(slv_rsp_o.r));
  a_mst_aw_stable :
  assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni || withdraw_ok)
      mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=> mst_req_o.aw_valid && $stable(mst_req_o.aw));
  a_mst_w_stable :
  assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni || withdraw_ok)
      mst_req_o.w_valid && !mst_rsp_i.w_ready |=> mst_req_o.w_valid && $stable(mst_req_o.w));
  a_mst_ar_stable :
  assert property (@(posedge mst_clk_i) disable iff (!mst_rst_ni || withdraw_ok)
      mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=> mst_req_o.ar_valid && $stable(mst_req_o.ar));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
