// Slot table of the initiator: life cycle of every piece, timers, failures, re-sends and response acceptance.
module tmw_ini_slots
  import tmw_pkg::*;
  import tmw_ini_pkg::*;
#(
  parameter int unsigned WriteQueueDepth = NumSlots
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic [TickW-1:0]                  tick_i,
  input  logic [TimeoutW-1:0]               timeout_i,
  input  logic                              local_dead_i,
  input  logic                              flush_i,

  // Free slots
  input  logic                              rd_wants_i,
  output logic                              rd_pick_valid_o,
  output logic [SlotW-1:0]                  rd_pick_o,
  output logic                              wr_pick_valid_o,
  output logic [SlotW-1:0]                  wr_pick_o,
  output logic                              all_free_o,

  // Allocation
  input  logic                              rd_alloc_i,       // fresh read sent from rd_pick
  input  send_event_t                       rd_send_i,        // its send, valid with rd_alloc_i
  input  logic                              rd_valid_i,       // a read piece is offered
  input  logic                              rd_error_i,       // read ended at once on rd_pick
  input  logic [1:0]                        rd_error_resp_i,
  input  piece_t                            rd_piece_i,
  input  logic                              wr_alloc_i,
  input  logic                              wr_error_i,
  input  logic [1:0]                        wr_error_resp_i,
  input  piece_t                            wr_piece_i,
  input  logic                              filled_i,
  input  logic [SlotW-1:0]                  filled_slot_i,
  input  logic [31:0]                       filled_crc_i,
  input  logic                              filled_discard_i,

  // Send candidates
  output logic                              wr_cand_valid_o,
  output send_cand_t                        wr_cand_o,
  input  logic                              wr_take_i,
  output logic                              rs_cand_valid_o,
  output logic                              rs_cand_held_o,
  output send_cand_t                        rs_cand_o,
  input  logic                              rs_take_i,

  // Outcomes at the injection point
  input  logic                              send_valid_i,
  input  send_event_t                       send_i,
  input  logic                              fail_valid_i,     // held write without any route
  input  logic [SlotW-1:0]                  fail_slot_i,
  input  logic                              noroute_valid_i,  // re-send without a route
  input  logic [SlotW-1:0]                  noroute_slot_i,
  input  logic [1:0]                        noroute_plan_i,

  // Destination bookkeeping
  input  logic [NumTiles-1:0][SeqW-1:0]     oldest_live_i,
  input  logic [NumTiles-1:0][SeqW-1:0]     oldest_open_i,
  output logic [NumTiles-1:0]               live_at_o,
  output logic [NumTiles-1:0]               open_at_o,
  output logic [NumTiles-1:0][1:0]          out_any_o,
  output logic [NumTiles-1:0][1:0]          health_set_o,

  // Responses and NACKs from the reorder unit
  input  logic                              rsp_valid_i,
  input  rsp_offer_t                        rsp_i,
  output logic                              rsp_accept_o,
  output logic [RowW-1:0]                   rsp_first_row_o,
  output logic [RowW-1:0]                   rsp_row_mask_o,   // rows a WRAP piece cycles through

  // Release in AXI ID order
  input  logic                              rd_release_i,
  input  logic [SlotW-1:0]                  rd_release_slot_i,
  input  logic                              wr_release_i,
  input  logic [SlotW-1:0]                  wr_release_slot_i,
  output logic [NumSlots-1:0]               done_o,
  output logic [NumSlots-1:0][1:0]          resp_o,
  output logic [NumSlots-1:0]               has_seq_o,

  // Events, a cycle late
  output logic                              timeout_o,
  output logic [SlotW:0]                    slverr_count_o,
  output logic                              nack_o,
  output logic                              unreachable_o,
  output logic                              stale_drop_o,
  output logic                              dup_drop_o,
  output logic [SeqW-1:0]                   event_seq_o,
  output logic [AddrW-1:0]                  event_addr_o
);

  localparam int unsigned QueuePtrW = $clog2(WriteQueueDepth);
  localparam int unsigned NearW = BaseW + 1;  // live sequence numbers of one destination differ by less than 32

  typedef enum logic [2:0] {
    SlotFree = 3'd0,
    SlotFill = 3'd1,  // write data arriving
    SlotHeld = 3'd2,  // complete, waiting at the injection point
    SlotWait = 3'd3,
    SlotDone = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    CopyIdle  = 2'd0,
    CopyOut   = 2'd1,
    CopyEarly = 2'd2
  } copy_e;

  typedef struct packed {
    slot_state_e      state;
    copy_e [1:0]      copy;       // index alg_e
    logic             failed;
    logic             attempt;
    alg_e             last_alg;
    logic             resend;
    logic             repeat_rd;
    logic             has_seq;
    logic             open;       // sent and without a final result, or repeated since
    logic             data;       // the result is an accepted response
    logic             error;      // a filling write ends in an error result
    logic [1:0]       resp;
    logic [TickW-1:0] tick;       // latest send
    logic [TickW-1:0] floor;      // oldest send whose response is accepted
    logic [1:0]       sent;       // paths used since the floor, index alg_e
    logic [SeqW-1:0]  seq;
  } slot_t;

  // STATE
  slot_t  [NumSlots-1:0] slot_q;
  slot_t  [NumSlots-1:0] slot_d;
  piece_t [NumSlots-1:0] piece_q;
  logic   [NumSlots-1:0][31:0] crc_q;

  function automatic logic copies_live(copy_e [1:0] copy);
    return copy[0] != CopyIdle || copy[1] != CopyIdle;
  endfunction

  function automatic logic copies_out(copy_e [1:0] copy);
    return copy[0] == CopyOut || copy[1] == CopyOut;
  endfunction

  // First failure asks for a resend, the second one ends the slot
  function automatic slot_t fail(slot_t s);
    slot_t n = s;
    n.copy = {CopyIdle, CopyIdle};
    if (!s.failed) begin
      n.failed = 1'b1;
      n.resend = 1'b1;
    end else begin
      n.state = SlotDone;
      n.resp = RespSlvErr;
      n.data = 1'b0;
      n.resend = 1'b0;
      n.repeat_rd = 1'b0;
    end
    return n;
  endfunction

  // The event's slot field has already selected the slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t apply_send(slot_t s, send_event_t e);
  /* verilator lint_on UNUSEDSIGNAL */
    slot_t n = s;
    n.state = SlotWait;
    n.open = 1'b1;
    n.tick = e.tick;
    n.attempt = e.attempt;
    n.sent = s.sent | e.plan;
    if (e.fresh) begin
      n.seq = e.seq;
      n.has_seq = 1'b1;
      n.failed = 1'b0;
      n.data = 1'b0;
      n.floor = e.tick;
      n.sent = e.plan;
    end
    if (e.floor) begin
      n.floor = e.tick;
      n.sent = e.plan;
    end
    // An early copy that was not sent again is dropped, because a
    // non-critical one may leave on the other algorithm
    for (int a = 0; a < 2; a++) begin
      if (e.plan[a]) n.copy[a] = CopyOut;
      else if (!e.early || s.copy[a] == CopyEarly) n.copy[a] = CopyIdle;
    end
    if (!e.early) begin
      n.resend = 1'b0;
      n.repeat_rd = 1'b0;
    end
    if (e.plan == 2'b01) n.last_alg = AlgXy;
    if (e.plan == 2'b10) n.last_alg = AlgYx;
    return n;
  endfunction

  // A copy still out keeps its state: the repeat waits until it is answered,
  // refused or timed out, so that the repeat never finds it pending at the
  // target and gets its old data back
  function automatic slot_t mark_repeat(slot_t s, logic [TickW-1:0] now);
    slot_t n = s;
    n.state = SlotWait;
    n.repeat_rd = 1'b1;
    for (int a = 0; a < 2; a++) begin
      if (s.copy[a] != CopyOut) n.copy[a] = CopyIdle;
    end
    n.floor = now;
    n.sent = '0;
    n.data = 1'b0;
    return n;
  endfunction

  // FREE SLOTS
  logic [NumSlots-1:0] free;
  logic [SlotW-1:0]    low_free;
  logic [SlotW-1:0]    high_free;

  always_comb begin
    low_free = '0;
    high_free = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      free[s] = slot_q[s].state == SlotFree;
      if (free[s]) low_free = SlotW'(s);
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (free[s]) high_free = SlotW'(s);
    end
  end

  // Writes take the highest free slot, reads the lowest. With one slot left a
  // waiting read has it, so reads never starve behind write data.
  assign rd_pick_valid_o = |free;
  assign rd_pick_o = low_free;
  assign wr_pick_valid_o = |free && (low_free != high_free || !rd_wants_i);
  assign wr_pick_o = high_free;
  assign all_free_o = &free;

  // RESPONSE ACCEPTANCE
  // Only some fields of the addressed slot take part in the check
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t           rsp_slot;
  piece_t          rsp_piece;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SlotW-1:0] rsp_tag;
  logic            rsp_match;
  logic            rsp_young;
  logic            rsp_above_floor;
  logic            rsp_is_nack;
  logic            rsp_kind_ok;
  logic            rsp_flits_ok;
  logic            nack_take;
  logic [TickW-1:0] floor_diff;

  assign rsp_tag = rsp_i.head.tag;
  assign rsp_slot = slot_q[rsp_tag];
  assign rsp_piece = piece_q[rsp_tag];
  assign rsp_match = rsp_slot.state == SlotWait && rsp_slot.has_seq && rsp_i.head.seq == rsp_slot.seq
      && rsp_i.head.src == rsp_piece.dst;
  assign rsp_young = rsp_i.young;
  assign floor_diff = rsp_i.head.send_tick - rsp_slot.floor;
  assign rsp_above_floor = !floor_diff[TickW-1];
  assign rsp_is_nack = rsp_i.head.opcode == OpNack;
  assign rsp_kind_ok = rsp_i.head.opcode == (rsp_piece.write ? OpWriteRsp : OpReadRsp);
  assign rsp_flits_ok = rsp_piece.write ? rsp_i.data_flits == '0
      : rsp_i.data_flits == piece_rows(rsp_piece.addr[OffsetW-1:0], rsp_piece.len, rsp_piece.size,
                                       rsp_piece.burst)
        || (rsp_i.data_flits == '0 && rsp_i.head.status[1]);
  assign rsp_accept_o = rsp_valid_i && !rsp_is_nack && rsp_kind_ok && rsp_match && rsp_young
      && rsp_above_floor && rsp_flits_ok;
  assign nack_take = rsp_valid_i && rsp_is_nack && rsp_match && rsp_young && rsp_above_floor
      && rsp_slot.copy[rsp_i.copy_alg] == CopyOut;
  assign rsp_first_row_o = rsp_piece.first_row;
  assign rsp_row_mask_o = row_mask(rsp_piece.len, rsp_piece.size, rsp_piece.burst);

  // An answer to a copy that a repeat has overtaken frees the repeat to go
  logic answered;

  assign answered = rsp_valid_i && !rsp_is_nack && rsp_kind_ok && rsp_match && rsp_slot.repeat_rd
      && rsp_i.head.send_tick == rsp_slot.tick && rsp_slot.copy[rsp_i.copy_alg] == CopyOut;

  // The slot that an answer names checks it against its own state, so the
  // events that change one slot pass neither the tag's select nor the
  // fanout of the shared result. The shared result serves the outputs.
  logic [NumSlots-1:0] rsp_here;
  logic [NumSlots-1:0] accept_here;
  logic [NumSlots-1:0] nack_here;
  logic [NumSlots-1:0] answered_here;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      logic             match;
      logic             above_floor;
      logic             kind_ok;
      logic             flits_ok;
      logic             copy_out;
      logic [TickW-1:0] diff;
      match = slot_q[s].state == SlotWait && slot_q[s].has_seq && rsp_i.head.seq == slot_q[s].seq
          && rsp_i.head.src == piece_q[s].dst;
      diff = rsp_i.head.send_tick - slot_q[s].floor;
      above_floor = !diff[TickW-1];
      kind_ok = rsp_i.head.opcode == (piece_q[s].write ? OpWriteRsp : OpReadRsp);
      flits_ok = piece_q[s].write ? rsp_i.data_flits == '0
          : rsp_i.data_flits == piece_rows(piece_q[s].addr[OffsetW-1:0], piece_q[s].len, piece_q[s].size,
                                           piece_q[s].burst)
            || (rsp_i.data_flits == '0 && rsp_i.head.status[1]);
      copy_out = slot_q[s].copy[rsp_i.copy_alg] == CopyOut;
      rsp_here[s] = rsp_valid_i && rsp_tag == SlotW'(s);
      accept_here[s] = rsp_here[s] && !rsp_is_nack && kind_ok && match && rsp_young && above_floor
          && flits_ok;
      nack_here[s] = rsp_here[s] && rsp_is_nack && match && rsp_young && above_floor && copy_out;
      answered_here[s] = rsp_here[s] && !rsp_is_nack && kind_ok && match && slot_q[s].repeat_rd
          && rsp_i.head.send_tick == slot_q[s].tick && copy_out;
    end
  end

  // A re-executed read sends every younger read of its ID to its target round
  // again, waiting ones included, because an outstanding copy of them may
  // have run before the re-execution too. A younger read is left alone when
  // its repeat is still to be sent, or when every copy it may still accept
  // left after the re-executed copy on that copy's own path, so it ran after
  // it. Without that exception every re-executed repeat would repeat all
  // younger reads once more. The re-executed copy's path is known when all
  // sends of that slot since its floor went on one path. The re-executed
  // answer is found from the slots' own accept terms, and an accepted answer
  // carries its slot's seq and has the slot's destination as its source, so
  // only the ID and the paths pass the tag's select.
  logic                reexec;
  logic [NumSlots-1:0] reexec_here;
  logic [NumSlots-1:0] repeat_peer;
  logic [NumSlots-1:0] repeat_mark;
  logic [NumSlots-1:0] ran_after;
  logic [NearW-1:0]    near_diff[NumSlots];
  logic [TickW-1:0]    send_diff[NumSlots];

  always_comb begin
    for (int t = 0; t < NumSlots; t++) reexec_here[t] = accept_here[t] && !piece_q[t].write;
  end

  assign reexec = rsp_i.head.attempt && reexec_here != '0;

  always_comb begin
    for (int t = 0; t < NumSlots; t++) begin
      near_diff[t] = NearW'(rsp_i.head.seq) - NearW'(slot_q[t].seq);
      send_diff[t] = slot_q[t].floor - rsp_i.head.send_tick;
      ran_after[t] = slot_q[t].repeat_rd || (!send_diff[t][TickW-1] && send_diff[t] != '0
          && slot_q[t].sent == rsp_slot.sent && ^rsp_slot.sent);
      repeat_peer[t] = SlotW'(t) != rsp_tag && !piece_q[t].write && slot_q[t].has_seq
          && piece_q[t].axi_id == rsp_piece.axi_id && piece_q[t].dst == rsp_i.head.src
          && near_diff[t][NearW-1] && !ran_after[t]
          && (slot_q[t].state == SlotWait || (slot_q[t].state == SlotDone && slot_q[t].data));
      repeat_mark[t] = reexec && repeat_peer[t];
    end
  end

  // TIMEOUT SWEEP
  // One slot is checked a cycle: its age is compared in one cycle and the
  // timeout taken in the next, if the slot has not been sent again meanwhile.
  // A timeout is seen up to NumSlots + 1 cycles late, which is on the safe
  // side of the lifetime.
  logic [SlotW-1:0] sweep_q;
  logic             expired_q;
  logic [SlotW-1:0] expired_slot_q;
  logic [TickW-1:0] expired_tick_q;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t            sweep_slot;  // state, copies, tick, algorithm and seq are read
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TickW-1:0] sweep_age;
  logic             timeout_fire;

  assign sweep_slot = slot_q[expired_slot_q];
  assign sweep_age = tick_i - slot_q[sweep_q].tick;
  assign timeout_fire = expired_q && sweep_slot.state == SlotWait && copies_out(sweep_slot.copy)
      && sweep_slot.tick == expired_tick_q && !local_dead_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      expired_q <= 1'b0;
      expired_slot_q <= '0;
      expired_tick_q <= '0;
    end else begin
      sweep_q <= sweep_q + 1'b1;
      expired_q <= sweep_age >= TickW'(timeout_i);
      expired_slot_q <= sweep_q;
      expired_tick_q <= slot_q[sweep_q].tick;
    end
  end

  // NEXT STATE
  logic [NumSlots-1:0] read_released;
  logic [NumSlots-1:0] released;
  logic [NumSlots-1:0] slverr_set;
  logic                fill_held;
  slot_t               fresh_read;

  always_comb begin
    fresh_read = '0;
    fresh_read = apply_send(fresh_read, rd_send_i);
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      read_released[s] = rd_release_i && rd_release_slot_i == SlotW'(s);
      released[s] = read_released[s] || (wr_release_i && wr_release_slot_i == SlotW'(s));
    end
  end

  always_comb begin
    slverr_set = '0;
    fill_held = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      logic e_rd_alloc;
      logic e_rd_offer;
      logic e_rd_error;
      logic e_wr_alloc;
      logic e_fill;
      logic e_send;
      logic e_fail;
      logic e_noroute;
      logic e_accept;
      logic e_nack;
      logic e_answered;
      logic e_timeout;
      logic e_release;
      logic send_here;
      logic mark_here;
      slot_t n;
      slot_t [1:0] n_by;       // index: a send event to this slot, or none
      slot_t [1:0] marked_by;  // the same with a repeat mark
      logic  [1:0] slverr_by;

      e_rd_alloc = rd_alloc_i && rd_pick_o == SlotW'(s);
      e_rd_offer = rd_pick_valid_o && rd_pick_o == SlotW'(s);
      e_rd_error = rd_error_i && rd_pick_o == SlotW'(s);
      e_wr_alloc = wr_alloc_i && wr_pick_o == SlotW'(s);
      e_fill = filled_i && filled_slot_i == SlotW'(s);
      send_here = send_i.slot == SlotW'(s);
      e_fail = fail_valid_i && fail_slot_i == SlotW'(s);
      e_noroute = noroute_valid_i && noroute_slot_i == SlotW'(s);
      e_accept = accept_here[s];
      e_nack = nack_here[s];
      e_answered = answered_here[s];
      e_timeout = timeout_fire && expired_slot_q == SlotW'(s);
      e_release = released[s];

      // The send of the queued packet and a repeat mark are decided late, so
      // the next state is worked out for every outcome and they pick last
      for (int v = 0; v < 2; v++) begin
        e_send = v == 1 && send_here;
        slverr_by[v] = 1'b0;
        n = slot_q[s];

        unique case (slot_q[s].state)
          SlotFree: begin
            n.has_seq = 1'b0;
            n.data = 1'b0;
            n.failed = 1'b0;
            n.resend = 1'b0;
            n.repeat_rd = 1'b0;
            n.copy = {CopyIdle, CopyIdle};
            if (e_wr_alloc) begin
              n.state = SlotFill;
              n.error = wr_error_i;
              n.resp = wr_error_i ? wr_error_resp_i : RespOkay;
            end
          end

          SlotFill: begin
            if (local_dead_i && !n.error) begin
              n.error = 1'b1;
              n.resp = RespSlvErr;
              slverr_by[v] = 1'b1;
            end
            if (flush_i) begin
              n.state = SlotDone;
              n.resp = RespSlvErr;
            end else if (e_fill) begin
              if (n.error || filled_discard_i) begin
                n.state = SlotDone;
              end else begin
                n.state = SlotHeld;
                fill_held = 1'b1;
              end
            end
          end

          SlotHeld: begin
            if (flush_i || local_dead_i || e_fail) begin
              n.state = SlotDone;
              n.resp = RespSlvErr;
              slverr_by[v] = !flush_i;
            end else if (e_send) begin
              n = apply_send(n, send_i);
            end
          end

          SlotWait: begin
            if (local_dead_i) begin
              n.state = SlotDone;
              n.resp = RespSlvErr;
              n.data = 1'b0;
              n.copy = {CopyIdle, CopyIdle};
              n.resend = 1'b0;
              n.repeat_rd = 1'b0;
              slverr_by[v] = 1'b1;
            end else if (e_accept) begin
              n.state = SlotDone;
              n.resp = rsp_i.head.status;
              n.data = 1'b1;
              n.copy = {CopyIdle, CopyIdle};
              n.resend = 1'b0;
              n.repeat_rd = 1'b0;
            end else begin
              if (e_send) begin
                n = apply_send(n, send_i);
              end else if (e_nack) begin
                n.copy[rsp_i.copy_alg] = (rsp_i.head.status == NackEarly) ? CopyEarly : CopyIdle;
                if (rsp_i.head.status != NackEarly && !copies_live(n.copy) && !n.repeat_rd) n = fail(n);
              end else if (e_answered) begin
                n.copy[rsp_i.copy_alg] = CopyIdle;
              end else if (e_timeout) begin
                // With a repeat due, the lost copy is no failure: the repeat replaces it
                if (n.repeat_rd) n.copy = {CopyIdle, CopyIdle};
                else n = fail(n);
              end else if (e_noroute) begin
                for (int a = 0; a < 2; a++) begin
                  if (noroute_plan_i[a]) n.copy[a] = CopyIdle;
                end
                if (!copies_out(n.copy) && n.copy[0] != CopyEarly && n.copy[1] != CopyEarly) n = fail(n);
              end
              slverr_by[v] = n.state == SlotDone;
            end
          end

          SlotDone: begin
            if (e_release) begin
              n.state = SlotFree;
              n.has_seq = 1'b0;
            end
          end

          default: n.state = SlotFree;
        endcase

        // A slot marked for a repeat while it waits stays open, even when the
        // events of the cycle ended it. One marked after its result opens
        // again with the repeat's send.
        marked_by[v] = mark_repeat(n, tick_i);
        if (n.state != SlotWait) n.open = 1'b0;
        n_by[v] = n;
      end

      // A dead router, an accepted answer and a release keep their result
      mark_here = repeat_mark[s] && !(slot_q[s].state == SlotWait && (local_dead_i || e_accept))
          && !(slot_q[s].state == SlotDone && e_release);
      n = send_valid_i ? n_by[1] : n_by[0];
      if (mark_here) n = send_valid_i ? marked_by[1] : marked_by[0];
      slverr_set[s] = !mark_here && (send_valid_i ? slverr_by[1] : slverr_by[0]);

      // The fresh read's fields go into the free slot a read would take, sent
      // or not, because nothing reads them while the slot is free. Only the
      // fields that make the slot live, or that an error or a write sets,
      // wait for the late decision.
      slot_d[s] = n;
      if (e_rd_offer) begin
        slot_d[s] = fresh_read;
        if (!e_rd_alloc) begin
          slot_d[s].state = n.state;
          slot_d[s].copy = n.copy;
          slot_d[s].has_seq = n.has_seq;
          slot_d[s].open = n.open;
          slot_d[s].resp = n.resp;
          slot_d[s].error = n.error;
        end
        // A read burst that ends at once leaves its slot done
        if (e_rd_error) begin
          slot_d[s].state = SlotDone;
          slot_d[s].resp = rd_error_resp_i;
        end
      end
    end
  end

  // The release looks up the done flag of every ID's head slot, so the flag has
  // a register of its own rather than a decode of the state, which also drives
  // the rest of the table.
  logic [NumSlots-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) slot_q[s] <= '0;
      done_q <= '0;
    end else begin
      slot_q <= slot_d;
      for (int s = 0; s < NumSlots; s++) done_q[s] <= slot_d[s].state == SlotDone;
    end
  end

  // Attributes and data CRC are written once per piece and need no reset. The
  // offered read is written into the free slot it would take every cycle, sent
  // or not, because nothing reads a free slot's attributes.
  always_ff @(posedge clk_i) begin
    if ((rd_valid_i || rd_error_i) && rd_pick_valid_o) piece_q[rd_pick_o] <= rd_piece_i;
    if (wr_alloc_i) piece_q[wr_pick_o] <= wr_piece_i;
    if (filled_i) crc_q[filled_slot_i] <= filled_crc_i;
  end

  // DESTINATION VIEWS
  // A read slot stops being live in the cycle of its release, which nothing
  // can undo, so the oldest live pointer steps while the slot turns free and
  // the span rule opens in the cycle the slot can be taken again. A write
  // slot stays live for that cycle, because the write release picks its slot
  // too late in the cycle for the pointer step.
  always_comb begin
    live_at_o = '0;
    open_at_o = '0;
    out_any_o = '0;
    health_set_o = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int d = 0; d < NumTiles; d++) begin
        if (piece_q[s].dst == tile_t'(d) && slot_q[s].has_seq) begin
          if ((slot_q[s].state == SlotWait || slot_q[s].state == SlotDone)
              && !read_released[s] && slot_q[s].seq[BaseW-1:0] == oldest_live_i[d][BaseW-1:0]) begin
            live_at_o[d] = 1'b1;
          end
          if (slot_q[s].open && slot_q[s].seq[BaseW-1:0] == oldest_open_i[d][BaseW-1:0]) begin
            open_at_o[d] = 1'b1;
          end
          // The path of a destination waits for its non-critical copies only
          if (slot_q[s].state == SlotWait && !piece_q[s].critical) begin
            out_any_o[d][0] |= slot_q[s].copy[0] != CopyIdle;
            out_any_o[d][1] |= slot_q[s].copy[1] != CopyIdle;
          end
        end
      end
    end
    if (timeout_fire && !piece_q[expired_slot_q].critical) begin
      health_set_o[piece_q[expired_slot_q].dst][sweep_slot.last_alg] = 1'b1;
    end
    if (nack_take && rsp_i.head.status == NackUnreachable) begin
      health_set_o[rsp_piece.dst][rsp_i.copy_alg] = 1'b1;
    end
  end

  // WRITE QUEUE
  // Writes leave in AW order. Slots that were ended while held stay in the
  // queue and are skipped when they reach its head.
  logic [WriteQueueDepth-1:0][SlotW-1:0] queue_q;
  logic [QueuePtrW-1:0]                  queue_head_q;
  logic [QueuePtrW-1:0]                  queue_tail_q;
  logic [QueuePtrW:0]                    queue_count_q;
  logic                                  queue_pop;
  logic                                  wr_cand_q;
  logic [SlotW-1:0]                      wr_cand_slot_q;
  logic [NumSlots-1:0]                   wr_cand_hot_q;  // the same, one-hot
  piece_t                                wr_cand_piece_q;
  logic [31:0]                           wr_cand_crc_q;
  logic                                  wr_cand_load;
  logic                                  queue_clear;

  assign queue_clear = flush_i || local_dead_i;
  // The pointers and the count take a complete write in a form without the
  // flush and the dead router, which clear the queue anyway, so the endpoint
  // reset input does not time into the count
  logic queue_push;

  assign queue_push = filled_i && !filled_discard_i && slot_q[filled_slot_i].state == SlotFill
      && !slot_q[filled_slot_i].error;
  // The next write loads a cycle after a take, so the load does not wait for
  // the decision at the injection point
  assign wr_cand_load = queue_count_q != '0 && (!wr_cand_q || (!wr_cand_valid_o && !wr_take_i));
  assign queue_pop = wr_cand_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
      wr_cand_q <= 1'b0;
      wr_cand_slot_q <= '0;
      wr_cand_hot_q <= '0;
      wr_cand_piece_q <= '0;
      wr_cand_crc_q <= '0;
    end else if (queue_clear) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
      wr_cand_q <= 1'b0;
    end else begin
      if (queue_push) queue_tail_q <= queue_tail_q + 1'b1;
      if (queue_pop) queue_head_q <= queue_head_q + 1'b1;
      if (queue_push && !queue_pop) queue_count_q <= queue_count_q + 1'b1;
      else if (queue_pop && !queue_push) queue_count_q <= queue_count_q - 1'b1;
      if (wr_cand_load) begin
        wr_cand_q <= 1'b1;
        wr_cand_slot_q <= queue_q[queue_head_q];
        wr_cand_hot_q <= NumSlots'(1) << queue_q[queue_head_q];
        wr_cand_piece_q <= piece_q[queue_q[queue_head_q]];
        wr_cand_crc_q <= crc_q[queue_q[queue_head_q]];
      end else if (wr_take_i || !wr_cand_valid_o) begin
        wr_cand_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_held) queue_q[queue_tail_q] <= filled_slot_i;
  end

  // Both candidates are checked against the table through a one-hot copy of
  // their slot, because the check opens the injector's decision
  logic [NumSlots-1:0] held_now;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) held_now[s] = slot_q[s].state == SlotHeld;
  end

  assign wr_cand_valid_o = wr_cand_q && (held_now & wr_cand_hot_q) != '0;
  always_comb begin
    wr_cand_o = '0;
    wr_cand_o.slot = wr_cand_slot_q;
    wr_cand_o.piece = wr_cand_piece_q;
    wr_cand_o.data_crc = wr_cand_crc_q;
    wr_cand_o.last_alg = AlgXy;
  end

  // RE-SEND SCHEDULER
  // Stage one picks a destination with work, stage two the smallest distance
  // of its pending sequence numbers from the oldest live one, stage three the
  // slot at that distance. Re-sends to one destination thus leave in sequence
  // order. Stage three checks its slot against the table as it is then.
  logic [NumSlots-1:0]     need;
  resend_kind_t [NumSlots-1:0] kind_now;
  logic [NumTiles-1:0]     need_dst;
  tile_t                   dst_pick;
  logic [NumTiles-1:0]     dst_pick_hot;
  logic                    dst_pick_valid;
  tile_t                   dst_sel_q;
  logic [NumTiles-1:0]     dst_sel_hot_q;  // the same, one-hot
  logic                    dst_sel_valid_q;
  logic [NumTiles-1:0]     dst_after_last_q;  // the tiles numbered above the last one served

  always_comb begin
    need_dst = '0;
    for (int s = 0; s < NumSlots; s++) begin
      kind_now[s].resend = slot_q[s].resend;
      kind_now[s].repeat_rd = slot_q[s].repeat_rd;
      kind_now[s].early[0] = slot_q[s].copy[0] == CopyEarly;
      kind_now[s].early[1] = slot_q[s].copy[1] == CopyEarly;
      need[s] = slot_q[s].state == SlotWait && kind_now[s] != '0
          && !(slot_q[s].repeat_rd && copies_out(slot_q[s].copy));
      if (need[s]) need_dst[piece_q[s].dst] = 1'b1;
    end
  end

  // Round robin over destinations, starting after the last one served
  // The lowest tile above the last one goes first, else the lowest of all. Each bit looks at
  // the bits below it through its own OR tree, because a search that starts at a moving
  // position synthesizes into a chain through all sixteen tiles.
  function automatic logic [NumTiles-1:0] lowest_hot(logic [NumTiles-1:0] bits);
    logic [NumTiles-1:0] hot;
    for (int t = 0; t < NumTiles; t++) begin
      hot[t] = bits[t] && (bits & ((NumTiles'(1) << t) - 1'b1)) == '0;
    end
    return hot;
  endfunction

  always_comb begin
    logic [NumTiles-1:0] above;
    above = need_dst & dst_after_last_q;
    dst_pick_hot = (above != '0) ? lowest_hot(above) : lowest_hot(need_dst);
    dst_pick_valid = need_dst != '0;
    dst_pick = '0;
    for (int t = 0; t < NumTiles; t++) begin
      if (dst_pick_hot[t]) dst_pick |= tile_t'(t);
    end
  end

  // Stage two
  // The pending sequence numbers are marked by their low bits, and the marks
  // are rotated by the oldest live number, which gives them by distance
  // without a subtraction for every slot.
  logic [WindowDepth-1:0] seq_used;
  logic [WindowDepth-1:0] rel_used;
  logic [BaseW-1:0]       rel_first;
  logic [BaseW-1:0]       rel_first_q;
  tile_t                  dst_rel_q;
  logic                   rel_valid_q;

  always_comb begin
    logic [BaseW-1:0]         live;
    logic [2*WindowDepth-1:0] twice;
    live = '0;
    for (int d = 0; d < NumTiles; d++) begin
      if (dst_sel_hot_q[d]) live |= oldest_live_i[d][BaseW-1:0];
    end
    seq_used = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (need[s] && dst_sel_hot_q[piece_q[s].dst]) seq_used[slot_q[s].seq[BaseW-1:0]] = 1'b1;
    end
    twice = {seq_used, seq_used};
    rel_used = twice[{1'b0, live}+:WindowDepth];
    rel_first = '0;
    for (int i = WindowDepth - 1; i >= 0; i--) begin
      if (rel_used[i]) rel_first = BaseW'(i);
    end
  end

  // Stage three finds the slot, stage four checks it again and loads it
  logic             cand_found;
  logic [SlotW-1:0] cand_pick;
  logic             cand_found_q;
  logic [SlotW-1:0] cand_pick_q;
  tile_t            dst_pick_q;
  logic             cand_eligible;
  logic             rs_cand_q;
  logic             rs_cand_live;
  logic             rs_cand_load;

  always_comb begin
    logic [BaseW-1:0] live;
    logic [BaseW-1:0] rel;
    live = oldest_live_i[dst_rel_q][BaseW-1:0];
    cand_pick = '0;
    cand_found = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      rel = slot_q[s].seq[BaseW-1:0] - live;
      if (rel_valid_q && need[s] && piece_q[s].dst == dst_rel_q && rel == rel_first_q) begin
        cand_pick = SlotW'(s);
        cand_found = 1'b1;
      end
    end
  end

  // An early copy goes again only once its sequence number is the oldest open one
  assign cand_eligible = cand_found_q && need[cand_pick_q] && (slot_q[cand_pick_q].resend
      || slot_q[cand_pick_q].repeat_rd || slot_q[cand_pick_q].seq == oldest_open_i[dst_pick_q]);
  logic [NumSlots-1:0] rs_cand_hot_q;
  logic [NumSlots-1:0] still_needed;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) still_needed[s] = need[s] && kind_now[s] == rs_cand_o.kind;
  end

  assign rs_cand_live = rs_cand_q && (still_needed & rs_cand_hot_q) != '0;
  assign rs_cand_valid_o = rs_cand_live;
  assign rs_cand_held_o = rs_cand_q;
  assign rs_cand_load = cand_eligible && !rs_take_i && !rs_cand_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_sel_q <= '0;
      dst_sel_hot_q <= '0;
      dst_sel_valid_q <= 1'b0;
      dst_after_last_q <= ~NumTiles'(1);
      rel_first_q <= '0;
      dst_rel_q <= '0;
      rel_valid_q <= 1'b0;
      cand_found_q <= 1'b0;
      cand_pick_q <= '0;
      dst_pick_q <= '0;
      rs_cand_q <= 1'b0;
      rs_cand_hot_q <= '0;
      rs_cand_o <= '0;
    end else if (local_dead_i) begin
      dst_sel_valid_q <= 1'b0;
      rel_valid_q <= 1'b0;
      cand_found_q <= 1'b0;
      rs_cand_q <= 1'b0;
    end else begin
      // A load restarts the stages, so they see the table after it
      dst_sel_valid_q <= dst_pick_valid && !rs_cand_load;
      if (dst_pick_valid && !rs_cand_load) begin
        dst_sel_q <= dst_pick;
        dst_sel_hot_q <= dst_pick_hot;
      end
      rel_valid_q <= dst_sel_valid_q && rel_used != '0 && !rs_cand_load;
      rel_first_q <= rel_first;
      dst_rel_q <= dst_sel_q;
      cand_found_q <= cand_found && !rs_cand_load;
      cand_pick_q <= cand_pick;
      dst_pick_q <= dst_rel_q;
      if (rs_cand_load) begin
        dst_after_last_q <= ~((NumTiles'(2) << dst_pick_q) - 1'b1);
        rs_cand_q <= 1'b1;
        rs_cand_o.slot <= cand_pick_q;
        rs_cand_hot_q <= NumSlots'(1) << cand_pick_q;
        rs_cand_o.piece <= piece_q[cand_pick_q];
        rs_cand_o.data_crc <= crc_q[cand_pick_q];
        rs_cand_o.seq <= slot_q[cand_pick_q].seq;
        rs_cand_o.kind <= kind_now[cand_pick_q];
        rs_cand_o.attempt <= slot_q[cand_pick_q].attempt;
        rs_cand_o.last_alg <= slot_q[cand_pick_q].last_alg;
      end else if (rs_take_i || !rs_cand_live) begin
        rs_cand_q <= 1'b0;
      end
    end
  end

  // RESULTS
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      done_o[s] = done_q[s];
      resp_o[s] = slot_q[s].resp;
      has_seq_o[s] = slot_q[s].has_seq;
    end
  end

  // EVENTS
  // Events leave from flops a cycle late. Every slot that ended with SLVERR
  // is counted, and the report names the lowest of them, which is done or
  // still filling in that cycle and keeps its fields. A slot without a
  // sequence number reports zero. A timeout goes first, because the error
  // record takes the lowest event code.
  function automatic logic [SlotW:0] count_ones(logic [NumSlots-1:0] bits);
    logic [SlotW:0] partial[NumSlots];
    for (int s = 0; s < NumSlots; s++) partial[s] = (SlotW + 1)'(bits[s]);
    for (int level = 0; level < SlotW; level++) begin
      for (int s = 0; s < (NumSlots >> (level + 1)); s++) partial[s] = partial[2*s] + partial[2*s+1];
    end
    return partial[0];
  endfunction

  logic [NumSlots-1:0] slverr_q;
  logic                timeout_q;
  logic                nack_q;
  logic                unreachable_q;
  logic                stale_drop_q;
  logic                dup_drop_q;
  logic [SeqW-1:0]     event_seq;
  logic [AddrW-1:0]    event_addr;
  logic [SeqW-1:0]     event_seq_q;
  logic [AddrW-1:0]    event_addr_q;
  logic [SlotW-1:0]    slverr_first;

  always_comb begin
    event_seq = rsp_i.head.seq;
    event_addr = rsp_piece.addr;
    if (timeout_fire) begin
      event_seq = sweep_slot.seq;
      event_addr = piece_q[expired_slot_q].addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slverr_q <= '0;
      timeout_q <= 1'b0;
      nack_q <= 1'b0;
      unreachable_q <= 1'b0;
      stale_drop_q <= 1'b0;
      dup_drop_q <= 1'b0;
      event_seq_q <= '0;
      event_addr_q <= '0;
    end else begin
      slverr_q <= slverr_set;
      timeout_q <= timeout_fire;
      nack_q <= nack_take;
      unreachable_q <= nack_take && rsp_i.head.status == NackUnreachable;
      stale_drop_q <= rsp_valid_i && !rsp_accept_o && !nack_take && (!rsp_young || !rsp_above_floor);
      dup_drop_q <= rsp_valid_i && !rsp_accept_o && !nack_take && rsp_young && rsp_above_floor;
      event_seq_q <= event_seq;
      event_addr_q <= event_addr;
    end
  end

  always_comb begin
    slverr_first = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slverr_q[s]) slverr_first = SlotW'(s);
    end
  end

  assign timeout_o = timeout_q;
  assign slverr_count_o = count_ones(slverr_q);
  assign nack_o = nack_q;
  assign unreachable_o = unreachable_q;
  assign stale_drop_o = stale_drop_q;
  assign dup_drop_o = dup_drop_q;

  always_comb begin
    event_seq_o = event_seq_q;
    event_addr_o = event_addr_q;
    if (!timeout_q && slverr_q != '0) begin
      event_seq_o = slot_q[slverr_first].has_seq ? slot_q[slverr_first].seq : '0;
      event_addr_o = piece_q[slverr_first].addr;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_accept_here :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept_here == (rsp_accept_o ? NumSlots'(1) << rsp_tag : '0));
  a_nack_here :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nack_here == (nack_take ? NumSlots'(1) << rsp_tag : '0));
  a_answered_here :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answered_here == (answered ? NumSlots'(1) << rsp_tag : '0));

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_checks
    // A slot is owned by one piece at a time
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_alloc_i || rd_error_i) && rd_pick_o == SlotW'(s) |-> slot_q[s].state == SlotFree);
    a_wr_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_alloc_i && wr_pick_o == SlotW'(s) |-> slot_q[s].state == SlotFree);
    a_release_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_release_i && rd_release_slot_i == SlotW'(s)) || (wr_release_i && wr_release_slot_i == SlotW'(s))
      |-> slot_q[s].state == SlotDone);
    a_fill_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      filled_i && filled_slot_i == SlotW'(s) |-> slot_q[s].state == SlotFill);
    a_send_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_valid_i && send_i.slot == SlotW'(s) |-> slot_q[s].state == (send_i.fresh ? SlotHeld : SlotWait));
    a_open_only_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_q[s].open |-> slot_q[s].state == SlotWait);
    a_copies_only_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_q[s].state != SlotWait |-> !copies_live(slot_q[s].copy));
  end
  // The older read of the ID that was just accepted still holds the head of
  // the ID's list, so a marked slot is never released in the same cycle
  a_no_release_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (repeat_mark & released) == '0);
  a_one_release_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_release_i && wr_release_i |-> rd_release_slot_i != wr_release_slot_i);
  // The reorder unit takes the answer's age a cycle ahead
  logic [TickW-1:0] rsp_age;

  assign rsp_age = tick_i - rsp_i.head.send_tick;

  a_young_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_i.young == (rsp_age < TickW'(timeout_i)));
  a_queue_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !queue_clear |-> queue_push == fill_held);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q <= (QueuePtrW + 1)'(WriteQueueDepth));
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_take_i |-> wr_cand_valid_o) and (rs_take_i |-> rs_cand_valid_o));
  // Distances of the pending sequence numbers, by subtraction
  logic [WindowDepth-1:0] rel_used_sub;

  always_comb begin
    logic [BaseW-1:0] rel;
    rel_used_sub = '0;
    for (int s = 0; s < NumSlots; s++) begin
      rel = slot_q[s].seq[BaseW-1:0] - oldest_live_i[dst_sel_q][BaseW-1:0];
      if (need[s] && piece_q[s].dst == dst_sel_q) rel_used_sub[rel] = 1'b1;
    end
  end

  // The round robin against a search from the last tile served
  tile_t dst_last_q;
  tile_t dst_search;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dst_last_q <= '0;
    else if (!local_dead_i && rs_cand_load) dst_last_q <= dst_pick_q;
  end

  always_comb begin
    dst_search = '0;
    for (int i = NumTiles; i >= 1; i--) begin
      if (need_dst[dst_last_q+tile_t'(i)]) dst_search = dst_last_q + tile_t'(i);
    end
  end

  logic [NumSlots-1:0] done_of_state;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) done_of_state[s] = slot_q[s].state == SlotDone;
  end

  a_cand_checks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_cand_valid_o == (wr_cand_q && slot_q[wr_cand_slot_q].state == SlotHeld)
        && rs_cand_live == (rs_cand_q && need[rs_cand_o.slot]
        && kind_now[rs_cand_o.slot] == rs_cand_o.kind));
  a_done_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q == done_of_state);
  a_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dst_pick_valid |-> dst_pick == dst_search && dst_pick_hot == NumTiles'(1) << dst_pick
        && dst_after_last_q == ~((NumTiles'(2) << dst_last_q) - 1'b1));
  a_rel_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dst_sel_valid_q |-> dst_sel_hot_q == NumTiles'(1) << dst_sel_q && rel_used == rel_used_sub);
  a_slverr_reported_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slverr_q != '0 |-> slot_q[slverr_first].state inside {SlotDone, SlotFill});
  a_rd_alloc_sends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_alloc_i |-> !send_valid_i && rd_send_i.slot == rd_pick_o && rd_pick_valid_o && rd_valid_i);
`endif

endmodule
