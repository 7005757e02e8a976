// Outstanding table: one entry per transaction at the slave, with its response context and ID order.
module tmw_tgt_table
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic slave_reset_i,

  // Allocation
  output logic                    free_valid_o,
  output logic       [EntryW-1:0] free_entry_o,
  input  logic                    alloc_i,
  input  logic       [EntryW-1:0] alloc_entry_i,
  input  entry_ctx_t              alloc_ctx_i,

  // Filter
  input  logic                     park_i,
  input  logic        [EntryW-1:0] park_entry_i,
  input  logic        [ TickW-1:0] park_tick_i,
  input  alg_e                     park_alg_i,
  output logic                     cpl_valid_o,
  output logic                     cpl_backlog_o,   // four or more finished entries wait
  output logic        [EntryW-1:0] cpl_entry_o,
  output tile_t                    cpl_src_o,
  output logic        [  SeqW-1:0] cpl_seq_o,
  input  logic                     cpl_take_i,
  input  logic        [EntryW-1:0] view_entry_i,
  output entry_view_t              view_o,
  input  logic                     retire_i,        // completion answered
  input  logic        [EntryW-1:0] retire_entry_i,

  // Response injector
  input logic              release_i,       // read data copied out
  input logic [EntryW-1:0] release_entry_i,

  // Slave responses
  input  logic                        b_valid_i,
  input  logic       [  SlaveIdW-1:0] b_id_i,
  input  logic       [           1:0] b_resp_i,
  input  logic                        r_valid_i,
  input  logic       [  SlaveIdW-1:0] r_id_i,
  input  logic       [  SlaveIdW-1:0] r_id_next_i,  // r_id_i of the next cycle
  input  logic                        r_last_i,
  output logic                        b_found_o,
  output logic                        r_found_o,
  output logic       [    EntryW-1:0] r_entry_o,
  output logic       [NumEntries-1:0] r_hit_o,
  output entry_ctx_t                  r_ctx_o,
  input  logic                        r_done_i,
  input  logic       [    EntryW-1:0] r_done_entry_i,
  input  logic       [           1:0] r_done_resp_i
);

  // ENTRY STATE
  // busy: allocated. done: the slave's answer is complete (or the slave was
  // reset). taken: the filter has picked the completion. last: the last read
  // beat has been matched and is on its way into the assembly buffer.
  logic       [NumEntries-1:0]                 busy_q;
  logic       [NumEntries-1:0]                 done_q;
  logic       [NumEntries-1:0]                 taken_q;
  logic       [NumEntries-1:0]                 last_q;
  logic       [NumEntries-1:0]                 parked_q;
  logic       [NumEntries-1:0]                 nodata_q;
  logic       [NumEntries-1:0]                 swept_q;
  logic       [NumEntries-1:0]                 write_q;
  logic       [NumEntries-1:0][           1:0] resp_q;
  logic       [NumEntries-1:0][     TickW-1:0] parked_tick_q;
  alg_e       [NumEntries-1:0]                 parked_alg_q;
  entry_ctx_t [NumEntries-1:0]                 ctx_q;
  logic       [NumEntries-1:0][  SlaveIdW-1:0] id_q;

  // Row i holds a one for every entry allocated before entry i
  logic       [NumEntries-1:0][NumEntries-1:0] older_q;

  // ALLOCATION
  // An allocation takes effect one cycle after the filter makes it, which
  // keeps the filter's decision off the enables of the table. Its entry stays
  // out of the free pick meanwhile. No response, park or completion can
  // address it that early, because its request has not left the NI yet.
  logic                  apply_q;
  logic [    EntryW-1:0] apply_entry_q;
  entry_ctx_t            apply_ctx_q;
  logic [NumEntries-1:0] reserved;

  assign reserved = apply_q ? NumEntries'(1) << apply_entry_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
      apply_entry_q <= '0;
    end else begin
      apply_q <= alloc_i;
      apply_entry_q <= alloc_entry_i;
    end
  end

  // Taken in every cycle, used only after an allocation
  always_ff @(posedge clk_i) begin
    apply_ctx_q <= alloc_ctx_i;
  end

  // FREE ENTRY AND COMPLETION PICK
  always_comb begin
    free_valid_o = 1'b0;
    free_entry_o = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (!busy_q[i] && !reserved[i]) begin
        free_valid_o = 1'b1;
        free_entry_o = EntryW'(i);
      end
    end
  end

  // The oldest finished entry completes first, because an initiator holds
  // new pieces while its oldest one is unanswered (span rule). The pick is
  // registered a cycle behind the done bits and worked out for both outcomes
  // of the filter's take, which selects last.
  logic [NumEntries-1:0] cpl_ready;
  logic [NumEntries-1:0] cpl_rest;
  logic [NumEntries-1:0] cpl_keep;
  logic [NumEntries-1:0] cpl_after;
  logic [NumEntries-1:0] cpl_pick_q;

  assign cpl_ready = busy_q & done_q & ~taken_q;
  assign cpl_rest  = cpl_ready & ~cpl_pick_q;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      cpl_keep[i]  = cpl_ready[i] && (cpl_ready & older_q[i]) == '0;
      cpl_after[i] = cpl_rest[i] && (cpl_rest & older_q[i]) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_pick_q <= '0;
    else cpl_pick_q <= cpl_take_i ? cpl_after : cpl_keep;
  end

  always_comb begin
    cpl_entry_o = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (cpl_pick_q[i]) cpl_entry_o |= EntryW'(i);
    end
  end

  assign cpl_valid_o = cpl_pick_q != '0;

  // BACKLOG OF FINISHED ENTRIES
  // Registered, so the count stays off the filter's pick
  localparam int unsigned CplBacklog = 4;

  logic cpl_backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cpl_backlog_q <= 1'b0;
    else cpl_backlog_q <= $countones(cpl_ready) >= CplBacklog;
  end

  assign cpl_backlog_o = cpl_backlog_q;

  assign cpl_src_o = ctx_q[cpl_entry_o].src;
  assign cpl_seq_o = ctx_q[cpl_entry_o].seq;

  always_comb begin
    view_o.ctx = ctx_q[view_entry_i];
    view_o.parked = parked_q[view_entry_i];
    view_o.parked_tick = parked_tick_q[view_entry_i];
    view_o.parked_alg = parked_alg_q[view_entry_i];
    view_o.resp = resp_q[view_entry_i];
    view_o.nodata = nodata_q[view_entry_i];
    view_o.swept = swept_q[view_entry_i];
  end

  // RESPONSE MATCH
  // A response belongs to the oldest entry of its ID and channel that still
  // waits for it, because the slave answers one ID in issue order.
  logic [NumEntries-1:0] b_match;
  logic [NumEntries-1:0] b_oldest;
  logic [NumEntries-1:0] r_match;
  logic [NumEntries-1:0] r_oldest;
  logic [NumEntries-1:0] awaiting;

  assign awaiting = busy_q & ~done_q & ~last_q;

  // The ID of an R beat is compared a cycle ahead, against the IDs as the next
  // edge leaves them, because the beat's match feeds the beat placement of the
  // issue unit in the cycle it arrives. A beat then needs one flop per entry.
  logic [NumEntries-1:0] r_id_same_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumEntries; i++) begin
      if (apply_q && apply_entry_q == EntryW'(i)) begin
        r_id_same_q[i] <= {apply_ctx_q.src, apply_ctx_q.axi_id} == r_id_next_i;
      end else begin
        r_id_same_q[i] <= id_q[i] == r_id_next_i;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      b_match[i] = awaiting[i] && write_q[i] && id_q[i] == b_id_i;
      r_match[i] = awaiting[i] && !write_q[i] && r_id_same_q[i];
    end
    for (int i = 0; i < NumEntries; i++) begin
      b_oldest[i] = b_match[i] && (b_match & older_q[i]) == '0;
    end
  end

  // READ HEADS
  // An R beat arrives behind the slave's register stage and its match feeds
  // the beat placement and the assembly buffer in the same cycle. The oldest
  // waiting read of every ID is therefore kept in a register, built from the
  // state of the next cycle, and a beat needs only the ID comparison. Row i
  // of same_older_q has a one for every entry of the same ID allocated before
  // entry i.
  logic [NumEntries-1:0]                 read_head_q;
  logic [NumEntries-1:0][NumEntries-1:0] same_older_q;
  logic [NumEntries-1:0]                 reading;
  logic [NumEntries-1:0]                 reading_next;
  logic [NumEntries-1:0]                 read_head_next;
  logic [NumEntries-1:0]                 same_new;  // the ID of the entry being applied
  logic [NumEntries-1:0]                 r_last_now;

  assign reading = awaiting & ~write_q;
  assign r_oldest = r_match & read_head_q;
  assign r_last_now = (r_valid_i && r_last_i) ? r_oldest : '0;

  always_comb begin
    for (int j = 0; j < NumEntries; j++) begin
      same_new[j] = busy_q[j] && id_q[j] == {apply_ctx_q.src, apply_ctx_q.axi_id};
    end
    reading_next = slave_reset_i ? '0 : reading & ~r_last_now;
    if (apply_q) reading_next[apply_entry_q] = !slave_reset_i && !apply_ctx_q.write;
    for (int i = 0; i < NumEntries; i++) begin
      logic [NumEntries-1:0] earlier;
      earlier = same_older_q[i];
      if (apply_q) earlier[apply_entry_q] = 1'b0;
      if (apply_q && apply_entry_q == EntryW'(i)) earlier = same_new;
      read_head_next[i] = reading_next[i] && (earlier & reading_next) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q  <= '0;
      same_older_q <= '0;
    end else begin
      read_head_q <= read_head_next;
      if (apply_q) begin
        same_older_q[apply_entry_q] <= same_new;
        for (int i = 0; i < NumEntries; i++) same_older_q[i][apply_entry_q] <= 1'b0;
      end
    end
  end

  assign r_found_o = r_valid_i && r_match != '0;
  assign r_hit_o   = r_oldest;
  assign b_found_o = b_valid_i && b_match != '0;

  always_comb begin
    r_entry_o = '0;
    r_ctx_o   = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (r_oldest[i]) begin
        r_entry_o |= EntryW'(i);
        r_ctx_o |= ctx_q[i];
      end
    end
  end

  // UPDATE
  logic [NumEntries-1:0] b_done;
  logic [NumEntries-1:0] r_last;

  assign b_done = (b_valid_i && !slave_reset_i) ? b_oldest : '0;
  assign r_last = (r_valid_i && r_last_i && !slave_reset_i) ? r_oldest : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      taken_q <= '0;
      last_q <= '0;
      parked_q <= '0;
      nodata_q <= '0;
      swept_q <= '0;
      write_q <= '0;
      resp_q <= '0;
      parked_tick_q <= '0;
      parked_alg_q <= '0;
      older_q <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        if (slave_reset_i && busy_q[i] && !done_q[i]) begin
          done_q[i]   <= 1'b1;
          nodata_q[i] <= 1'b1;
          swept_q[i]  <= 1'b1;
          resp_q[i]   <= RespSlvErr;
        end
        if (b_done[i]) begin
          done_q[i] <= 1'b1;
          resp_q[i] <= b_resp_i;
        end
        if (r_last[i]) last_q[i] <= 1'b1;
      end

      if (r_done_i && !slave_reset_i) begin
        done_q[r_done_entry_i] <= 1'b1;
        resp_q[r_done_entry_i] <= r_done_resp_i;
      end
      if (cpl_take_i) taken_q[cpl_entry_o] <= 1'b1;
      if (park_i) begin
        parked_q[park_entry_i] <= 1'b1;
        parked_tick_q[park_entry_i] <= park_tick_i;
        parked_alg_q[park_entry_i] <= park_alg_i;
      end

      // Writes and answers without data are over once answered. Read data
      // stays until the injector has copied it out.
      if (retire_i && (write_q[retire_entry_i] || nodata_q[retire_entry_i])) begin
        busy_q[retire_entry_i] <= 1'b0;
      end
      if (release_i) busy_q[release_entry_i] <= 1'b0;

      // A slave reset that starts in the cycle after the allocation clears
      // the request from the AR or write queue before it leaves, so the
      // entry starts swept.
      if (apply_q) begin
        busy_q[apply_entry_q]   <= 1'b1;
        done_q[apply_entry_q]   <= slave_reset_i;
        taken_q[apply_entry_q]  <= 1'b0;
        last_q[apply_entry_q]   <= 1'b0;
        parked_q[apply_entry_q] <= 1'b0;
        nodata_q[apply_entry_q] <= slave_reset_i;
        swept_q[apply_entry_q]  <= slave_reset_i;
        write_q[apply_entry_q]  <= apply_ctx_q.write;
        resp_q[apply_entry_q]   <= slave_reset_i ? RespSlvErr : RespOkay;
        older_q[apply_entry_q]  <= busy_q;
        for (int i = 0; i < NumEntries; i++) older_q[i][apply_entry_q] <= 1'b0;
      end
    end
  end

  // Context is written at allocation only, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (apply_q) begin
      ctx_q[apply_entry_q] <= apply_ctx_q;
      id_q[apply_entry_q]  <= {apply_ctx_q.src, apply_ctx_q.axi_id};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  // The registered heads pick the same entry as the age matrix
  logic [NumEntries-1:0] r_oldest_ref;
  always_comb begin
    for (int i = 0; i < NumEntries; i++) r_oldest_ref[i] = r_match[i] && (r_match & older_q[i]) == '0;
  end
  a_read_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_oldest == r_oldest_ref);
  for (genvar i = 0; i < NumEntries; i++) begin : g_r_id_ahead
    a_r_id_same :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[i] |-> r_id_same_q[i] == (id_q[i] == r_id_i));
  end
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> !busy_q[alloc_entry_i] && !reserved[alloc_entry_i]);
  a_park_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    park_i |-> busy_q[park_entry_i] && !taken_q[park_entry_i]);
  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_take_i |-> cpl_valid_o);
  a_pick_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cpl_pick_q) && (cpl_pick_q & ~cpl_ready) == '0);
  a_retire_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_i |-> busy_q[retire_entry_i] && taken_q[retire_entry_i] && done_q[retire_entry_i]);
  a_release_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_i |-> busy_q[release_entry_i] && taken_q[release_entry_i] && !write_q[release_entry_i]
                  && !nodata_q[release_entry_i]);
  a_release_not_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_i && retire_i |-> release_entry_i != retire_entry_i);
  a_r_done_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || slave_reset_i)
    r_done_i |-> busy_q[r_done_entry_i] && last_q[r_done_entry_i] && !done_q[r_done_entry_i]);
  a_one_oldest_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(b_oldest));
  a_one_oldest_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(r_oldest));
  a_alloc_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apply_q |=> older_q[$past(apply_entry_q)] == $past(busy_q));
  // verilog_format: on
`endif

endmodule
