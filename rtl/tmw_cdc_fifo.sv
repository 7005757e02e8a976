// Asynchronous FIFO with gray pointers and a reset handshake between its two sides.
module tmw_cdc_fifo #(
  parameter type data_t = logic,
  parameter int unsigned Depth = 8,
  parameter bit HeadRegister = 1'b0,  // offer the head entry from a register of the destination
  parameter bit StagedPublish = 1'b1,  // publish an entry one source edge after its write
  localparam int unsigned IdxW = $clog2(Depth),
  localparam int unsigned PtrW = IdxW + 1
) (
  // SOURCE
  input  logic            src_clk_i,
  input  logic            src_rst_ni,
  input  logic            src_valid_i,
  output logic            src_ready_o,
  input  data_t           src_data_i,
  output logic            src_up_o,
  // DESTINATION
  input  logic            dst_clk_i,
  input  logic            dst_rst_ni,
  output logic            dst_valid_o,
  input  logic            dst_ready_i,
  output data_t           dst_data_o,
  input  logic            dst_hold_i,   // keep popping before a peer reset clears the FIFO
  output logic            dst_up_o,
  output logic [PtrW-1:0] dst_level_o
);

  typedef logic [PtrW-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  data_t storage[Depth];

  // Pointers have no asynchronous reset. Each side clears its own pointers only while
  // the other side is known to be isolated, so the far synchronizers never see a jump
  // they still act on. A reset of either side always runs the handshake to its clear.
  ptr_t src_wptr_bin_q;
  ptr_t src_wptr_gray_q;
  ptr_t dst_rptr_bin_q;
  ptr_t dst_rptr_gray_q;

  ptr_t src_rptr_gray;  // synchronized into the source domain
  ptr_t dst_wptr_gray;  // synchronized into the destination domain

  // A reset sets the owed-round flag of its side at once, and the request line follows it
  // from the next edge, so the peer is isolated through the whole reset and its round. The
  // side clears its pointers and drops the request only once out of reset. A new request
  // waits until the peer has dropped the acknowledge of the last one, so every round ends
  // on a fresh acknowledge. The line, acknowledge and wait flags are reset only when both
  // sides are in reset, because a reset of one side alone must not cut a round that its
  // peer is in.
  logic src_both_rst_n;
  logic dst_both_rst_n;

  logic src_quiet_q;     // own side out of reset
  logic src_req_q;       // own reset seen, a clearing round is owed
  logic src_line_q;      // asking the peer to isolate
  logic src_wait_q;      // own pointers cleared, waiting for the peer to release
  logic src_ack_q;       // peer asked, own side isolated and cleared
  logic src_peer_req_q;
  logic dst_quiet_q;
  logic dst_req_q;
  logic dst_line_q;
  logic dst_wait_q;
  logic dst_ack_q;
  logic dst_peer_req_q;

  logic src_peer_req;
  logic src_peer_ack;
  logic dst_peer_req;
  logic dst_peer_ack;

  logic src_round;
  logic src_clear;
  logic src_full;
  logic src_push;
  logic dst_round;
  logic dst_clear;
  logic dst_empty;
  logic dst_pop;
  logic dst_hold;

  // RESETS OF THE HANDSHAKE
  tmw_rst_sync u_src_both_rst_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni || dst_rst_ni),
    .rst_no(src_both_rst_n)
  );

  tmw_rst_sync u_dst_both_rst_sync (
    .clk_i (dst_clk_i),
    .rst_ni(src_rst_ni || dst_rst_ni),
    .rst_no(dst_both_rst_n)
  );

  // SYNCHRONIZERS
  for (genvar i = 0; i < PtrW; i++) begin : g_ptr_sync
    tmw_sync #(
      .ResetValue(1'b0)
    ) u_rptr_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_both_rst_n),
      .d_i   (dst_rptr_gray_q[i]),
      .q_o   (src_rptr_gray[i])
    );

    tmw_sync #(
      .ResetValue(1'b0)
    ) u_wptr_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_both_rst_n),
      .d_i   (src_wptr_gray_q[i]),
      .q_o   (dst_wptr_gray[i])
    );
  end

  tmw_sync #(
    .ResetValue(1'b0)
  ) u_src_req_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_both_rst_n),
    .d_i   (dst_line_q),
    .q_o   (src_peer_req)
  );

  tmw_sync #(
    .ResetValue(1'b0)
  ) u_src_ack_sync (
    .clk_i (src_clk_i),
    .rst_ni(src_both_rst_n),
    .d_i   (dst_ack_q),
    .q_o   (src_peer_ack)
  );

  tmw_sync #(
    .ResetValue(1'b0)
  ) u_dst_req_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_both_rst_n),
    .d_i   (src_line_q),
    .q_o   (dst_peer_req)
  );

  tmw_sync #(
    .ResetValue(1'b0)
  ) u_dst_ack_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_both_rst_n),
    .d_i   (src_ack_q),
    .q_o   (dst_peer_ack)
  );

  // SOURCE HANDSHAKE
  // The round ends with the pointer clear, out of reset and with the peer isolated.
  assign src_round = src_line_q && src_peer_ack && src_quiet_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_quiet_q <= 1'b0;
      src_req_q   <= 1'b1;
    end else begin
      src_quiet_q <= 1'b1;
      if (src_round) begin
        src_req_q <= 1'b0;
      end
    end
  end

  // The acknowledge drops only after the peer request was seen low twice, because the
  // peer pointers change in the same cycle as its request and may settle one cycle later.
  always_ff @(posedge src_clk_i or negedge src_both_rst_n) begin
    if (!src_both_rst_n) begin
      src_line_q     <= 1'b0;
      src_wait_q     <= 1'b0;
      src_ack_q      <= 1'b0;
      src_peer_req_q <= 1'b0;
    end else begin
      src_line_q <= src_req_q && !src_wait_q && !src_round;
      if (src_round) begin
        src_wait_q <= 1'b1;
      end else if (src_wait_q && !src_peer_ack) begin
        src_wait_q <= 1'b0;
      end
      src_peer_req_q <= src_peer_req;
      src_ack_q      <= src_peer_req || (src_ack_q && src_peer_req_q);
    end
  end

  assign src_up_o  = !src_req_q && !src_wait_q && !src_ack_q;
  assign src_clear = src_round || src_ack_q;

  // SOURCE POINTER AND STORAGE
  assign src_full    = (src_wptr_bin_q ^ gray_to_bin(src_rptr_gray)) == {1'b1, {IdxW{1'b0}}};
  assign src_ready_o = src_up_o && !src_full;
  assign src_push    = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i) begin
    if (src_clear) begin
      src_wptr_bin_q <= '0;
    end else if (src_push) begin
      src_wptr_bin_q <= src_wptr_bin_q + 1'b1;
    end
  end

  // A reset that asserts at a pushing edge cuts the write of that entry, and its bits and
  // the write pointer settle on their own. The staged pointer seen by the destination
  // therefore follows the write pointer one edge later, and only while the request flag is
  // low. The reset sets that flag at once, so the cut entry is never published, and an
  // entry written at an earlier edge is published whole or not at all.
  if (StagedPublish) begin : g_staged_publish
    always_ff @(posedge src_clk_i) begin
      if (src_clear) begin
        src_wptr_gray_q <= '0;
      end else if (!src_req_q) begin
        src_wptr_gray_q <= bin_to_gray(src_wptr_bin_q);
      end
    end
  end else begin : g_direct_publish
    always_ff @(posedge src_clk_i) begin
      if (src_clear) begin
        src_wptr_gray_q <= '0;
      end else if (src_push) begin
        src_wptr_gray_q <= bin_to_gray(src_wptr_bin_q + 1'b1);
      end
    end
  end

  // The free entry at the write pointer is written on every edge with room, so the storage
  // enables do not wait for the valid of the source and its logic. The entry becomes
  // visible only once the pointer that the destination sees has moved past it, and while
  // the FIFO is full the entry at the pointer is the oldest one, which is left alone.
  always_ff @(posedge src_clk_i) begin
    if (src_ready_o) begin
      storage[src_wptr_bin_q[IdxW-1:0]] <= src_data_i;
    end
  end

  // DESTINATION HANDSHAKE
  // An entry already offered stays offered until it is taken, so the clear waits for it.
  assign dst_hold  = dst_hold_i || (dst_valid_o && !dst_ready_i);
  assign dst_round = dst_line_q && dst_peer_ack && dst_quiet_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_quiet_q <= 1'b0;
      dst_req_q   <= 1'b1;
    end else begin
      dst_quiet_q <= 1'b1;
      if (dst_round) begin
        dst_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_both_rst_n) begin
    if (!dst_both_rst_n) begin
      dst_line_q     <= 1'b0;
      dst_wait_q     <= 1'b0;
      dst_ack_q      <= 1'b0;
      dst_peer_req_q <= 1'b0;
    end else begin
      dst_line_q <= dst_req_q && !dst_wait_q && !dst_round;
      if (dst_round) begin
        dst_wait_q <= 1'b1;
      end else if (dst_wait_q && !dst_peer_ack) begin
        dst_wait_q <= 1'b0;
      end
      dst_peer_req_q <= dst_peer_req;
      dst_ack_q      <= (dst_peer_req && !(dst_up_o && dst_hold))
          || (dst_ack_q && (dst_peer_req || dst_peer_req_q));
    end
  end

  assign dst_up_o  = !dst_req_q && !dst_wait_q && !dst_ack_q;
  assign dst_clear = dst_round || dst_ack_q;

  // DESTINATION POINTER
  assign dst_empty   = dst_rptr_gray_q == dst_wptr_gray;
  assign dst_valid_o = dst_up_o && !dst_empty;
  assign dst_pop     = dst_valid_o && dst_ready_i;
  assign dst_level_o = dst_up_o ? gray_to_bin(dst_wptr_gray) - dst_rptr_bin_q : '0;

  // The head register loads the entry at the next read pointer on every edge. An entry
  // becomes visible only on the edge at which its synchronized write pointer arrives, and
  // its storage was written at least one destination cycle before, so the register holds
  // it from the first cycle it is offered and no cycle is added. Loads of entries not yet
  // written are never offered.
  // The entry after the head is read beside it, so the pop only selects between the two.
  if (HeadRegister) begin : g_head_register
    logic [IdxW-1:0] next_index;
    data_t           head_q;

    assign next_index = dst_rptr_bin_q[IdxW-1:0] + 1'b1;

    always_ff @(posedge dst_clk_i) begin
      if (dst_clear) head_q <= storage[0];
      else if (dst_pop) head_q <= storage[next_index];
      else head_q <= storage[dst_rptr_bin_q[IdxW-1:0]];
    end

    assign dst_data_o = head_q;
  end else begin : g_head_read
    assign dst_data_o = storage[dst_rptr_bin_q[IdxW-1:0]];
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_clear) begin
      dst_rptr_bin_q  <= '0;
      dst_rptr_gray_q <= '0;
    end else if (dst_pop) begin
      dst_rptr_bin_q  <= dst_rptr_bin_q + 1'b1;
      dst_rptr_gray_q <= bin_to_gray(dst_rptr_bin_q + 1'b1);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Depth >= 2 && (1 << IdxW) == Depth)
    else $fatal(1, "tmw_cdc_fifo: depth must be a power of two");
  end

  a_no_push_when_full :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_push |-> !src_full);
  a_no_pop_when_empty :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_pop |-> !dst_empty);
  a_src_gray_one_bit :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      src_up_o |=> $countones(src_wptr_gray_q ^ $past(src_wptr_gray_q)) <= 1);
  a_dst_gray_one_bit :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
      dst_up_o |=> $countones(dst_rptr_gray_q ^ $past(dst_rptr_gray_q)) <= 1);
  a_src_within_depth :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
      src_up_o |-> PtrW'(src_wptr_bin_q - gray_to_bin(src_rptr_gray)) <= PtrW'(Depth));
  a_dst_within_depth :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
      dst_up_o |-> dst_level_o <= PtrW'(Depth));
  a_src_down_quiet :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) !src_up_o |-> !src_ready_o);
  a_dst_down_quiet :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) !dst_up_o |-> !dst_valid_o);
  if (HeadRegister) begin : g_head_assertions
    a_head_is_storage :
    assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
        dst_valid_o |-> dst_data_o == storage[dst_rptr_bin_q[IdxW-1:0]]);
  end
  a_dst_valid_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
      dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(dst_data_o));
  a_src_no_clear_when_up :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_up_o |-> !src_clear);
  a_dst_no_clear_when_up :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_up_o |-> !dst_clear);
`endif

endmodule
