// Register slices on the AW, W and AR channels of a target port.
module tmw_axi_req_slice #(
  parameter int unsigned MaxOpen = 64,  // requests open at the slave, per direction
  parameter int unsigned OpenIds = 32,  // IDs open at the slave at once, per channel
  parameter type req_t = tmw_axi_pkg::tgt128_req_t,
  parameter type rsp_t = tmw_axi_pkg::tgt128_rsp_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic open_i,  // new requests may be offered, falls at once with a fabric reset
  input  req_t slv_req_i,
  output rsp_t slv_rsp_o,
  output req_t mst_req_o,
  input  rsp_t mst_rsp_i
);

  localparam int unsigned OpenW = $clog2(MaxOpen + 1);
  localparam logic [1:0] RespSlvErr = tmw_pkg::RespSlvErr;

  typedef logic [$bits(slv_req_i.aw)-1:0] aw_bits_t;
  typedef logic [$bits(slv_req_i.w)-1:0] w_bits_t;
  typedef logic [$bits(slv_req_i.ar)-1:0] ar_bits_t;
  typedef logic [OpenW-1:0] open_t;

  logic live_q;  // out of reset, so requests may be taken

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ADDRESS SLICES
  // Each address slice holds a main and a spare entry, and the slave sees only main. An
  // entry that enters main while open_i is low, or that sat in the spare register at an
  // edge with open_i low, is cut: it never reaches the slave and is answered here with
  // SLVERR. A request already on offer when a fabric reset arrives stays until it is taken.
  //
  // open_i falls asynchronously, so at each edge exactly one flop of a slice samples it,
  // the cut flag of main when main loads and the cut flag of the spare entry otherwise.
  // Everything else follows those flags a cycle later, when they have settled, and the
  // port valid is main valid and not cut.
  logic     aw_valid_q;      // main holds an address
  logic     aw_cut_q;        // and it is cut
  logic     aw_fresh_q;      // main was loaded at the last edge
  logic     aw_spare_q;
  logic     aw_spare_cut_q;
  aw_bits_t aw_main_q;
  aw_bits_t aw_spare_data_q;
  logic     aw_take;
  logic     aw_free;         // main is empty or its entry leaves at this edge
  logic     aw_load;
  logic     aw_cut_start;    // the cut address in main is answered from this edge

  assign aw_take = slv_req_i.aw_valid && live_q && !aw_spare_q;
  assign aw_free = !aw_valid_q || (aw_cut_q ? aw_cut_start : mst_rsp_i.aw_ready);
  assign aw_load = aw_free && (aw_spare_q || aw_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q     <= 1'b0;
      aw_cut_q       <= 1'b0;
      aw_fresh_q     <= 1'b0;
      aw_spare_q     <= 1'b0;
      aw_spare_cut_q <= 1'b0;
    end else begin
      aw_fresh_q <= aw_load;
      if (aw_free) begin
        aw_valid_q <= aw_load;
        aw_cut_q   <= !open_i || (aw_spare_q && aw_spare_cut_q);
        aw_spare_q <= 1'b0;
      end else if (aw_take) begin
        aw_spare_q <= 1'b1;
      end
      aw_spare_cut_q <= !open_i || (aw_spare_q && aw_spare_cut_q);
    end
  end

  // The spare register is read only while aw_spare_q is set, so it follows the input while
  // it is empty. The late ready of the port then stays off its enables.
  always_ff @(posedge clk_i) begin
    if (aw_free) aw_main_q <= aw_spare_q ? aw_spare_data_q : slv_req_i.aw;
    if (!aw_spare_q) aw_spare_data_q <= slv_req_i.aw;
  end

  logic     ar_valid_q;
  logic     ar_cut_q;
  logic     ar_spare_q;
  logic     ar_spare_cut_q;
  ar_bits_t ar_main_q;
  ar_bits_t ar_spare_data_q;
  logic     ar_take;
  logic     ar_free;
  logic     ar_load;
  logic     ar_cut_start;

  assign ar_take = slv_req_i.ar_valid && live_q && !ar_spare_q;
  assign ar_free = !ar_valid_q || (ar_cut_q ? ar_cut_start : mst_rsp_i.ar_ready);
  assign ar_load = ar_free && (ar_spare_q || ar_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q     <= 1'b0;
      ar_cut_q       <= 1'b0;
      ar_spare_q     <= 1'b0;
      ar_spare_cut_q <= 1'b0;
    end else begin
      if (ar_free) begin
        ar_valid_q <= ar_load;
        ar_cut_q   <= !open_i || (ar_spare_q && ar_spare_cut_q);
        ar_spare_q <= 1'b0;
      end else if (ar_take) begin
        ar_spare_q <= 1'b1;
      end
      ar_spare_cut_q <= !open_i || (ar_spare_q && ar_spare_cut_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_free) ar_main_q <= ar_spare_q ? ar_spare_data_q : slv_req_i.ar;
    if (!ar_spare_q) ar_spare_data_q <= slv_req_i.ar;
  end

  // WRITE DATA
  // Data of a burst enters the W slice only once its address is on offer in main, because
  // its address may still be cut while it waits in the spare register. The data of a cut
  // address is taken and dropped after the data of every address offered before it.
  logic    aw_offered;    // main was loaded at the last edge with an address on offer
  logic    w_in_valid;
  logic    w_in_ready;
  logic    w_to_port;
  logic    w_drop;
  logic    w_last_taken;
  open_t   w_owed_q;      // earlier offered addresses whose data has not all entered the W slice
  logic    w_cut_owed_q;  // the cut address in main still has data to drop
  logic    w_valid;
  w_bits_t w_bits;

  assign aw_offered   = aw_fresh_q && !aw_cut_q;
  assign w_to_port    = w_owed_q != '0 || aw_offered;
  assign w_drop       = !w_to_port && w_cut_owed_q;
  assign w_in_valid   = slv_req_i.w_valid && w_to_port;
  assign w_last_taken = slv_req_i.w_valid && slv_rsp_o.w_ready && slv_req_i.w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q     <= '0;
      w_cut_owed_q <= 1'b0;
    end else begin
      w_owed_q <= w_owed_q + open_t'(aw_offered) - open_t'(w_last_taken && w_to_port);
      if (aw_fresh_q && aw_cut_q) begin
        w_cut_owed_q <= 1'b1;
      end else if (w_last_taken && w_drop) begin
        w_cut_owed_q <= 1'b0;
      end
    end
  end

  // W SLICE
  // Two entries are offered in turn, so WREADY moves only the read side and never reaches
  // the enables of the data. An empty entry follows the input, and the port takes its data
  // through a select of the two. While both are empty both hold the last input, so the
  // read side returns to entry 0 then, and the select needs no reset. WDATA then matches
  // that of a slice with one output register in every cycle, in reset too.
  logic          w_push;
  logic          w_pop;
  logic    [1:0] w_full_q;   // entry holds a beat
  logic          w_read_q;   // entry on offer
  logic          w_valid_q;  // copy of |w_full_q, so WVALID leaves from a flop
  logic    [1:0] w_full_next;
  w_bits_t [1:0] w_entry_q;

  assign w_in_ready = live_q && !(&w_full_q);
  assign w_push     = w_in_valid && w_in_ready;
  assign w_pop      = w_valid_q && mst_rsp_i.w_ready;
  assign w_valid    = w_valid_q;
  assign w_bits     = w_entry_q[w_read_q];

  // A beat into an empty slice enters entry 0, any other the entry not on offer
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      if (!(|w_full_q)) begin
        w_full_next[e] = w_push && e == 0;
      end else begin
        w_full_next[e] = (w_full_q[e] && !(w_pop && w_read_q == 1'(e)))
            || (w_push && w_read_q != 1'(e));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_full_q  <= '0;
      w_valid_q <= 1'b0;
    end else begin
      w_full_q  <= w_full_next;
      w_valid_q <= |w_full_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!(|w_full_q)) begin
      w_read_q <= 1'b0;
    end else if (w_pop) begin
      w_read_q <= !w_read_q;
    end
    for (int e = 0; e < 2; e++) begin
      if (!w_full_q[e]) w_entry_q[e] <= slv_req_i.w;
    end
  end

  // OPEN IDS AT THE SLAVE
  // A B, or an R beat with RLAST, closes a request only when a lane of its channel holds
  // its ID, so a response that matches no request cannot hold a cut answer back for good.
  // No lane room is checked, because every ID open here is also open at the crossing,
  // which has no more lanes than this.
  localparam int unsigned IdW = $bits(slv_rsp_o.b.id);

  typedef logic [IdW-1:0] id_t;

  logic [1:0] issue;
  logic [1:0] answer;
  id_t  [1:0] issue_id;
  id_t  [1:0] answer_id;
  logic [1:0] idle;  // AW, AR: the slave holds no request of the channel, a cycle late

  assign issue     = {mst_req_o.ar_valid && mst_rsp_i.ar_ready, mst_req_o.aw_valid && mst_rsp_i.aw_ready};
  assign issue_id  = {mst_req_o.ar.id, mst_req_o.aw.id};
  assign answer    = {mst_rsp_i.r_valid && mst_req_o.r_ready && mst_rsp_i.r.last,
                      mst_rsp_i.b_valid && mst_req_o.b_ready};
  assign answer_id = {mst_rsp_i.r.id, mst_rsp_i.b.id};

  for (genvar ch = 0; ch < 2; ch++) begin : g_open
    // Only the idle flag is used here
    /* verilator lint_off UNUSEDSIGNAL */
    logic known;
    logic answered;
    logic room;
    /* verilator lint_on UNUSEDSIGNAL */

    tmw_open_ids #(
      .IdW    (IdW),
      .Lanes  (OpenIds),
      .MaxOpen(MaxOpen)
    ) u_open_ids (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_i      (issue[ch]),
      .issue_id_i   (issue_id[ch]),
      .answer_i     (answer[ch]),
      .answer_id_i  (answer_id[ch]),
      .answer_last_i(1'b1),
      .known_o      (known),
      .answered_o   (answered),
      .room_o       (room),
      .idle_o       (idle[ch])
    );
  end

  // ERROR RESPONSES
  // A cut request is answered only once the slave has answered every request it took, so
  // the responses of one ID keep their order, and a cut write only once its data is dropped.
  // The answer takes a copy of the ID, so main moves on without waiting for the ready.
  typedef logic [$bits(slv_rsp_o.b.id)-1:0] b_id_t;
  typedef logic [$bits(slv_rsp_o.r.id)-1:0] r_id_t;

  logic       b_error_q;
  b_id_t      b_error_id_q;
  logic       r_error_q;
  r_id_t      r_error_id_q;
  logic [7:0] r_error_left_q;  // error beats after the one on offer

  assign aw_cut_start = aw_valid_q && aw_cut_q && !aw_fresh_q && !w_cut_owed_q && idle[0]
      && !b_error_q;
  assign ar_cut_start = ar_valid_q && ar_cut_q && idle[1] && !r_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_error_q      <= 1'b0;
      r_error_q      <= 1'b0;
      r_error_left_q <= '0;
    end else begin
      if (aw_cut_start) begin
        b_error_q <= 1'b1;
      end else if (slv_req_i.b_ready) begin
        b_error_q <= 1'b0;
      end

      if (ar_cut_start) begin
        r_error_q      <= 1'b1;
        r_error_left_q <= mst_req_o.ar.len;
      end else if (r_error_q && slv_req_i.r_ready) begin
        r_error_q      <= r_error_left_q != '0;
        r_error_left_q <= r_error_left_q - 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_cut_start) b_error_id_q <= mst_req_o.aw.id;
    if (ar_cut_start) r_error_id_q <= mst_req_o.ar.id;
  end

  // PORTS
  always_comb begin
    mst_req_o          = slv_req_i;
    mst_req_o.aw_valid = aw_valid_q && !aw_cut_q;
    mst_req_o.aw       = aw_main_q;
    mst_req_o.w_valid  = w_valid;
    mst_req_o.w        = w_bits;
    mst_req_o.ar_valid = ar_valid_q && !ar_cut_q;
    mst_req_o.ar       = ar_main_q;
    mst_req_o.b_ready  = slv_req_i.b_ready && !b_error_q;
    mst_req_o.r_ready  = slv_req_i.r_ready && !r_error_q;
  end

  // An error beat keeps the data lines of the port, to keep a select off the read data
  always_comb begin
    slv_rsp_o          = mst_rsp_i;
    slv_rsp_o.aw_ready = live_q && !aw_spare_q;
    slv_rsp_o.w_ready  = w_to_port ? w_in_ready : w_drop;
    slv_rsp_o.ar_ready = live_q && !ar_spare_q;
    if (b_error_q) begin
      slv_rsp_o.b_valid = 1'b1;
      slv_rsp_o.b.id    = b_error_id_q;
      slv_rsp_o.b.resp  = RespSlvErr;
    end
    if (r_error_q) begin
      slv_rsp_o.r_valid = 1'b1;
      slv_rsp_o.r.id    = r_error_id_q;
      slv_rsp_o.r.resp  = RespSlvErr;
      slv_rsp_o.r.last  = r_error_left_q == '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=> mst_req_o.aw_valid && $stable(mst_req_o.aw));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mst_req_o.w_valid && !mst_rsp_i.w_ready |=> mst_req_o.w_valid && $stable(mst_req_o.w));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=> mst_req_o.ar_valid && $stable(mst_req_o.ar));
  a_b_error_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_error_q && !slv_req_i.b_ready |=> b_error_q && $stable(b_error_id_q));
  a_r_error_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_error_q && !slv_req_i.r_ready |=> r_error_q && $stable(r_error_id_q) && $stable(r_error_left_q));
  a_no_address_while_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_i && (!mst_req_o.aw_valid || mst_rsp_i.aw_ready) |=> !mst_req_o.aw_valid);
  a_no_read_while_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_i && (!mst_req_o.ar_valid || mst_rsp_i.ar_ready) |=> !mst_req_o.ar_valid);
  a_spare_behind_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_spare_q |-> aw_valid_q) and (ar_spare_q |-> ar_valid_q));
  a_cut_data_of_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_cut_owed_q |-> aw_valid_q && aw_cut_q);
  a_data_has_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_to_port && !w_cut_owed_q |-> !slv_rsp_o.w_ready);
  a_error_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_error_q |-> idle[0]) and (r_error_q |-> idle[1]));
  a_w_valid_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_q == |w_full_q);
  a_w_read_side_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |w_full_q |-> w_full_q[w_read_q]);
  a_counts_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_owed_q != open_t'(MaxOpen));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
