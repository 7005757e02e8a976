// Per-source window filter: stage F classifies each operation, stage W decides on its window entry.
module tmw_tgt_filter
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
#(
  parameter tmw_cfg_t Cfg  = TmwCfgDefault,
  parameter tile_t    Tile = '0
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [   TickW-1:0] tick_i,
  input logic [   InstW-1:0] instance_id_i,
  input logic [TimeoutW-1:0] lifetime_i,
  input logic [TimeoutW-1:0] answer_span_i,  // lifetime less the answer allowance
  input logic                slave_reset_i,

  // Request packets: complete ones in the buffers, and a single-flit one
  // arriving at an empty buffer
  input  logic     [NumReqVcs-1:0] front_valid_i,
  input  req_pkt_t [NumReqVcs-1:0] front_i,
  input  logic                     single_valid_i,
  input  logic                     single_vc_i,
  input  req_pkt_t                 single_i,
  output logic     [NumReqVcs-1:0] take_o,

  // Outstanding table
  input  logic                     free_valid_i,
  input  logic        [EntryW-1:0] free_entry_i,
  output logic                     alloc_o,
  output logic        [EntryW-1:0] alloc_entry_o,
  output entry_ctx_t               alloc_ctx_o,
  output logic                     park_o,
  output logic        [EntryW-1:0] park_entry_o,
  output logic        [ TickW-1:0] park_tick_o,
  output alg_e                     park_alg_o,
  input  logic                     cpl_valid_i,
  input  logic                     cpl_backlog_i,   // four or more finished entries wait
  input  logic        [EntryW-1:0] cpl_entry_i,
  input  tile_t                    cpl_src_i,
  input  logic        [  SeqW-1:0] cpl_seq_i,
  output logic                     cpl_take_o,
  output logic        [EntryW-1:0] view_entry_o,
  input  entry_view_t              view_i,
  output logic                     retire_o,
  output logic        [EntryW-1:0] retire_entry_o,

  // Endpoint request queues
  input  logic                    ar_room_i,
  output logic                    ar_push_o,
  output tmw_axi_pkg::tgt128_ax_t ar_o,
  input  logic                    wr_room_i,
  output logic                    wr_push_o,
  output write_job_t              wr_o,

  // Response queue
  input  logic      rsp_room_i,
  input  logic      rsp_spare_i,  // room for one more behind W
  output logic      rsp_push_o,
  output rsp_desc_t rsp_o,

  output ni_events_t f_events_o,  // drops in F
  output ni_events_t w_events_o
);

  localparam logic NonIdempotent = Cfg.tgt_non_idempotent[Tile];

  typedef enum logic [2:0] {
    WorkExec     = 3'd0,  // executed in F: record the entry as pending
    WorkRefuse   = 3'd1,  // next while the slave is in reset: SLVERR, entry done
    WorkNack     = 3'd2,
    WorkWindow   = 3'd3,
    WorkComplete = 3'd4,
    WorkSync     = 3'd5
  } work_e;

  typedef struct packed {
    work_e             kind;
    head_t             head;
    alg_e              alg;
    nack_e             nack;
    logic [EntryW-1:0] entry;
  } work_t;

  // Each of these reads or rebuilds part of a header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tmw_axi_pkg::tgt128_ax_t slave_ax(head_t h);
    tmw_axi_pkg::tgt128_ax_t ax;
    ax.id = {h.src, h.axi_id};
    ax.addr = h.addr;
    ax.len = h.len;
    ax.size = h.size;
    ax.burst = h.burst;
    ax.lock = h.lock;
    ax.cache = h.cache;
    ax.prot = h.prot;
    ax.qos = 4'(h.qos);
    ax.user = h.critical;
    return ax;
  endfunction

  function automatic entry_ctx_t context_of(head_t h, alg_e alg, logic reexec);
    entry_ctx_t c;
    c.src = h.src;
    c.tag = h.tag;
    c.seq = h.seq;
    c.qos = h.qos;
    c.axi_id = h.axi_id;
    c.addr = h.addr;
    c.len = h.len;
    c.size = h.size;
    c.burst = h.burst;
    c.lock = h.lock;
    c.cache = h.cache;
    c.prot = h.prot;
    c.critical = h.critical;
    c.write = h.opcode == OpWrite;
    c.alg = alg;
    c.tick = h.send_tick;
    c.reexec = reexec;
    return c;
  endfunction

  // Request header as the completion sees it, rebuilt from the entry
  function automatic head_t head_of(entry_ctx_t c);
    head_t h;
    h = '0;
    h.src = c.src;
    h.dst = Tile;
    h.opcode = c.write ? OpWrite : OpRead;
    h.qos = c.qos;
    h.tag = c.tag;
    h.seq = c.seq;
    h.critical = c.critical;
    h.send_tick = c.tick;
    h.axi_id = c.axi_id;
    h.addr = c.addr;
    h.len = c.len;
    h.size = c.size;
    h.burst = c.burst;
    h.lock = c.lock;
    h.cache = c.cache;
    h.prot = c.prot;
    return h;
  endfunction

  // The answer swaps source and destination and keeps the piece fields
  function automatic head_t answer(head_t req, opcode_e opcode, logic [1:0] status,
                                   logic [TickW-1:0] tick, alg_e copy_alg, logic attempt,
                                   logic [InstW-1:0] instance_id);
    head_t h;
    h = req;
    h.spare = '0;
    h.src = req.dst;
    h.dst = req.src;
    h.instance_id = instance_id;
    h.opcode = opcode;
    h.status = status;
    h.base_offset = '0;
    h.attempt = attempt;
    h.send_tick = tick;
    h.copy_alg = copy_alg;
    return h;
  endfunction

  function automatic opcode_e answer_opcode(head_t req);
    return (req.opcode == OpWrite) ? OpWriteRsp : OpReadRsp;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SEQUENCE STATE
  // F leaves the new expected of a source in an update register, and the
  // array takes it in the next cycle. Readers see the array with the update
  // applied, which is built from registers alone, so F's decision drives one
  // register rather than the enables of every source.
  // The update keeps both candidates, the copy's seq plus one and its base,
  // and F's decision only picks one of them. The pick is made in the next
  // cycle, on the data side of the source select, which arrives later.
  logic     [NumTiles-1:0][SeqW-1:0] expected_q;
  logic     [NumTiles-1:0][SeqW-1:0] expected_now;
  logic                              update_q;
  tile_t                             update_src_q;
  logic                              update_advances_q;
  logic     [    SeqW-1:0]           update_next_q;  // seq plus one
  logic     [    SeqW-1:0]           update_base_q;
  logic     [    SeqW-1:0]           update_seq;

  assign update_seq = update_advances_q ? update_next_q : update_base_q;

  always_comb begin
    expected_now = expected_q;
    if (update_q) expected_now[update_src_q] = update_seq;
  end

  // STAGE W STATE
  work_t         w_q;
  logic          w_valid_q;
  logic          w_first_q;
  window_entry_t held_entry_q;
  logic          w_hold;
  logic          w_reexec;
  logic          w_free;
  logic          w_pass;

  // A completion is offered to F while the response queue has room for it
  // behind W. A completion held in W for the queue would hold every
  // execution behind it, and the slave would run dry while the responses of
  // a burst leave one every five cycles. Once four finished entries wait, a
  // completion is offered anyway and waits in W, so executions never run far
  // ahead of the responses that a congested router takes.
  logic cpl_offer;

  assign cpl_offer = cpl_valid_i && (rsp_spare_i || cpl_backlog_i);

  // W is free for a new operation when it is empty or finishes now. F passes
  // one only when W does not re-execute, which claims the issue and the
  // allocation for itself in this cycle.
  assign w_free = !w_valid_q || !w_hold;
  assign w_pass = w_free && !w_reexec;

  // LIFETIME AND ANSWER SPAN
  // A copy is alive while its send tick lies in the last lifetime ticks, up
  // to the current one, and may still execute while it lies in the last
  // answer span ticks. The bounds come from registers, so a late header
  // meets two comparisons rather than a subtraction and a comparison.
  logic [TickW:0] alive_low;  // one bit more, for a window that wraps below zero
  logic [TickW:0] answer_low;

  assign alive_low = {1'b0, tick_i} - (TickW + 1)'(lifetime_i) + 1'b1;
  assign answer_low = {1'b0, tick_i} - (TickW + 1)'(answer_span_i) + 1'b1;

  // Difference of two sequence numbers, modulo the sequence space
  // The carries are formed by a parallel prefix, because both differences of F
  // start from the expected of the copy's source, which arrives late through
  // the front select and the source lookup, and a rippled carry across all
  // sequence bits did not fit behind it.
  function automatic logic [SeqW-1:0] seq_diff(logic [SeqW-1:0] a, logic [SeqW-1:0] b);
    logic [SeqW-1:0] generate_bits;
    logic [SeqW-1:0] propagate_bits;
    logic [SeqW-1:0] group_generate;
    logic [SeqW-1:0] group_propagate;
    logic [SeqW-1:0] next_generate;
    logic [SeqW-1:0] next_propagate;
    logic [SeqW-1:0] carry;

    // a - b as a + ~b + 1, with the carry in folded into bit 0
    generate_bits = a & ~b;
    propagate_bits = a ^ ~b;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    group_generate[0] = generate_bits[0] || propagate_bits[0];
    for (int span = 1; span < SeqW; span = 2 * span) begin
      next_generate = group_generate;
      next_propagate = group_propagate;
      for (int i = span; i < SeqW; i++) begin
        next_generate[i] = group_generate[i] || (group_propagate[i] && group_generate[i-span]);
        next_propagate[i] = group_propagate[i] && group_propagate[i-span];
      end
      group_generate = next_generate;
      group_propagate = next_propagate;
    end
    carry = {group_generate[SeqW-2:0], 1'b1};
    return propagate_bits ^ carry;
  endfunction

  function automatic logic alive(logic [TickW-1:0] send_tick, logic [TickW-1:0] now,
                                 logic [TickW:0] low, logic [TimeoutW-1:0] lifetime);
    logic above;
    logic below;
    above = send_tick >= low[TickW-1:0];
    below = send_tick <= now;
    return lifetime != '0 && (low[TickW] ? above || below : above && below);
  endfunction

  // STAGE F: CHOICE
  // A complete packet in a buffer goes first, chosen round robin between the
  // VCs from registers alone, and is classified in full. Only when neither
  // buffer has one does F look at a single-flit packet arriving in this
  // cycle, and it takes that packet only as a plain execution (below).
  logic     rr_q;
  logic     any_front;
  logic     front_sel;
  logic     sel;
  logic     req_valid;
  logic     both_valid;
  // The class reads the fields it needs of the front packet and its header
  /* verilator lint_off UNUSEDSIGNAL */
  req_pkt_t front;
  req_pkt_t pkt;
  head_t    front_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  head_t    hdr;

  assign any_front = |front_valid_i;
  assign front_sel = front_valid_i[rr_q] ? rr_q : !rr_q;
  assign sel = any_front ? front_sel : single_vc_i;
  assign req_valid = any_front || single_valid_i;
  assign both_valid = (front_valid_i[0] || (single_valid_i && !single_vc_i))
      && (front_valid_i[1] || (single_valid_i && single_vc_i));
  assign front = front_i[front_sel];
  assign front_hdr = head_t'(front.head.payload);
  assign pkt = any_front ? front : single_i;
  assign hdr = head_t'(pkt.head.payload);

  // STAGE F: CLASS OF A BUFFERED PACKET
  typedef enum logic [3:0] {
    FateDropBad     = 4'd0,
    FateDropExpired = 4'd1,
    FateDropStale   = 4'd2,
    FateExec        = 4'd3,
    FateRefuse      = 4'd4,
    FateNackLost    = 4'd5,
    FateNackEarly   = 4'd6,
    FateNackUnreach = 4'd7,
    FateWindow      = 4'd8,
    FateSync        = 4'd9,
    FateDropLate    = 4'd10   // would execute, but too old to be answered in time
  } fate_e;

  logic             expired;
  logic             late;
  logic             sync;
  logic             bad;
  logic [BaseW-1:0] base_offset;
  logic [ SeqW-1:0] low;
  logic [ SeqW-1:0] front_expected;
  logic [ SeqW-1:0] front_floor;
  logic             front_moves;
  logic             is_next;
  logic             is_early;
  logic             is_window;
  fate_e            front_fate;

  assign expired = !alive(front_hdr.send_tick, tick_i, alive_low, lifetime_i);
  assign late = !alive(front_hdr.send_tick, tick_i, answer_low, answer_span_i);
  assign sync = front_hdr.opcode == OpSync;

  // A sync ejected here as unreachable was meant for another tile, so it
  // is dropped like a copy with a foreign destination. Its source sends it
  // again.
  assign bad = front.status == PktBad || front_hdr.instance_id != instance_id_i
      || !(front_hdr.opcode == OpRead || front_hdr.opcode == OpWrite || sync)
      || (!front.unreachable && front_hdr.dst != Tile) || (sync && front.unreachable);

  // The base (seq - base_offset) moves expected up to it when it lies
  // ahead. The distance to the moved value is then base_offset itself. A
  // sync carries its base in seq. The class bits below are that rule
  // written out, so the opcode and the offset only select between results.
  // With no offset the base is seq itself, and a copy at or ahead of
  // expected is next. With an offset the base stays behind seq, and only an
  // equal seq is next. A window copy lies 1 to 32 behind, so its base never
  // moves.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SeqW-1:0] ahead;  // its low bits decide the window alone
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SeqW-1:0] lead;
  logic [SeqW-1:0] lead_offset;
  logic [SeqW-1:0] offset_low;  // seq less the base offset of the header, also for a sync
  logic            no_offset;
  logic            ahead_up;
  logic            offset_moves;

  assign base_offset = sync ? '0 : front_hdr.base_offset;
  assign no_offset = sync || front_hdr.base_offset == '0;
  assign low = front_hdr.seq - SeqW'(base_offset);
  assign front_expected = expected_now[front_hdr.src];
  assign offset_low = front_hdr.seq - SeqW'(front_hdr.base_offset);
  assign ahead = seq_diff(front_hdr.seq, front_expected);
  assign lead_offset = seq_diff(offset_low, front_expected);
  assign lead = sync ? ahead : lead_offset;
  // The zero tests compare the operands, beside the differences
  assign ahead_up = !ahead[SeqW-1] && front_hdr.seq != front_expected;
  assign offset_moves = !lead_offset[SeqW-1] && offset_low != front_expected;
  assign front_moves = sync ? ahead_up : offset_moves;
  assign is_next = no_offset ? !ahead[SeqW-1] : front_hdr.seq == front_expected;
  assign is_early = !no_offset && (offset_moves || ahead_up);
  assign is_window = &ahead[SeqW-1:BaseW];  // -32 to -1
  assign front_floor = front_moves ? low : front_expected;

  always_comb begin
    if (bad) front_fate = FateDropBad;
    else if (expired) front_fate = FateDropExpired;
    else if (sync) front_fate = FateSync;
    else if (front.unreachable) front_fate = FateNackUnreach;
    else if (is_next && front.status == PktPoisoned) front_fate = FateNackLost;
    else if (is_next && late) front_fate = FateDropLate;
    else if (is_next && slave_reset_i) front_fate = FateRefuse;
    else if (is_next) front_fate = FateExec;
    else if (is_early) front_fate = FateNackEarly;
    else if (is_window) front_fate = FateWindow;
    else front_fate = FateDropStale;
  end

  // The take is built from the class bits rather than from the fate, which
  // would put the priority of every class in front of it. A resent read at
  // an idempotent target may be executed again in W. F takes it only when an
  // entry and AR room are free, and nothing else allocates before W, so W
  // never waits for them.
  logic request;  // trusted, alive, neither a sync nor ejected as unreachable
  logic late_next;  // would record its sequence number, but is late
  logic needs_entry;
  logic room;
  logic front_drop;
  logic front_go;

  assign request = !bad && !expired && !sync && !front.unreachable;
  assign late_next = request && is_next && front.status != PktPoisoned && late;
  assign needs_entry = request && ((is_next && front.status != PktPoisoned && !slave_reset_i)
      || (is_window && front_hdr.opcode == OpRead && front_hdr.attempt && !NonIdempotent));
  assign room = (front_hdr.opcode == OpWrite) ? wr_room_i : ar_room_i;
  assign front_drop = bad || expired || late_next
      || (request && !is_next && !is_early && !is_window);
  assign front_go = front_drop || (w_pass && (!needs_entry || (free_valid_i && room)));

  // STAGE F: SINGLE-FLIT PACKET IN ITS ARRIVAL CYCLE
  // F executes a read at once when it is good, inside the answer span and
  // exactly the expected sequence number of its source, and the slave, W, an
  // entry and AR room are ready. Such a copy is next whatever its offset, and its base
  // never moves. Every other single-flit packet stays in its buffer and is
  // classified in full in the next cycle. The header comes straight from the
  // local output, so this check is kept to equalities and two comparisons.
  /* verilator lint_off UNUSEDSIGNAL */
  head_t                single_hdr;  // the fields of the check alone
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [  SeqW-1:0]   single_expected;
  logic  [NumTiles-1:0] single_match_of;
  logic                 single_exec;
  logic                 single_go;

  assign single_hdr = head_t'(single_i.head.payload);
  assign single_expected = expected_now[single_hdr.src];

  for (genvar t = 0; t < NumTiles; t++) begin : g_single_match
    assign single_match_of[t] = single_hdr.seq == expected_now[t];
  end

  assign single_exec = single_i.status == PktGood && !single_i.unreachable
      && single_hdr.instance_id == instance_id_i && single_hdr.opcode == OpRead
      && single_hdr.dst == Tile && single_match_of[single_hdr.src] && !slave_reset_i
      && alive(single_hdr.send_tick, tick_i, answer_low, answer_span_i);
  assign single_go = single_exec && w_pass && free_valid_i && ar_room_i;

  // STAGE F: RESULT
  fate_e           fate;
  logic            go;
  logic            fate_drop;
  logic            fate_drop_bad;  // header not trusted, expired or late: nothing applied
  logic            applies;        // moves expected or applies the base
  logic            advances;       // expected moves past the copy's own seq
  logic            base_moves;
  logic [SeqW-1:0] floor;
  logic [SeqW-1:0] expected;

  assign fate = any_front ? front_fate : FateExec;
  assign go = any_front ? front_go : single_go;
  assign fate_drop = any_front && front_drop;
  assign fate_drop_bad = any_front && (front_fate == FateDropBad || front_fate == FateDropExpired
      || front_fate == FateDropLate);

  // The expected update is taken from the class bits rather than from the
  // fate, which keeps the priority of every class off the update register.
  // A late copy and one in a slave reset are next alike, and only the first
  // of them is kept from the update by applies.
  assign applies = !any_front || !(bad || expired || late_next || front.unreachable);
  assign advances = !any_front || (request && is_next && front.status != PktPoisoned);
  assign base_moves = any_front && front_moves;
  assign floor = any_front ? front_floor : single_expected;
  assign expected = any_front ? front_expected : single_expected;

  // F OUTCOME
  logic  pick_cpl;
  logic  req_go;
  logic  f_exec;
  logic  f_work;
  work_t f_work_q;

  assign pick_cpl = cpl_offer && w_pass;
  assign req_go = req_valid && !pick_cpl && go;
  assign f_exec = req_go && fate == FateExec;
  assign f_work = pick_cpl || (req_go && !fate_drop);

  assign cpl_take_o = pick_cpl;
  assign take_o[0] = req_go && !sel;
  assign take_o[1] = req_go && sel;

  always_comb begin
    f_work_q = '0;
    f_work_q.head = hdr;
    f_work_q.alg = pkt.alg;
    f_work_q.entry = free_entry_i;
    f_work_q.nack = NackLost;
    unique case (fate)
      FateExec:     f_work_q.kind = WorkExec;
      FateRefuse:   f_work_q.kind = WorkRefuse;
      FateNackLost: f_work_q.kind = WorkNack;
      FateNackEarly: begin
        f_work_q.kind = WorkNack;
        f_work_q.nack = NackEarly;
      end
      FateNackUnreach: begin
        f_work_q.kind = WorkNack;
        f_work_q.nack = NackUnreachable;
      end
      FateSync:     f_work_q.kind = WorkSync;
      default:      f_work_q.kind = WorkWindow;
    endcase
    if (pick_cpl) begin
      f_work_q.kind = WorkComplete;
      f_work_q.entry = cpl_entry_i;
      f_work_q.head.src = cpl_src_i;
      f_work_q.head.seq = cpl_seq_i;
    end
  end

  // WINDOW CLEARING
  // A base that moves expected skips sequence numbers that never executed.
  // Their entries may still hold an execution from a whole sequence lap
  // earlier, so their written bits are cleared. F records the jump, and the
  // mask is built from the record in the next cycle, when the clear is
  // applied.
  logic                    base_applied;
  logic                    clear_q;
  tile_t                   clear_src_q;
  logic                    clear_all_q;  // a jump of a whole window or more
  logic [       BaseW-1:0] clear_run_q;
  logic [WindowIndexW-1:0] clear_start_q;
  logic [ WindowDepth-1:0] clear_run;
  logic [ WindowDepth-1:0] clear_mask;

  assign base_applied = req_go && base_moves && applies;

  always_comb begin
    if (clear_all_q) clear_run = '1;
    else clear_run = WindowDepth'(((WindowDepth + 1)'(1) << clear_run_q) - 1'b1);
    // Rotated up to the entry of the old expected
    clear_mask = WindowDepth'({clear_run, clear_run} >> (WindowDepth - 32'(clear_start_q)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      clear_src_q <= '0;
      clear_all_q <= 1'b0;
      clear_run_q <= '0;
      clear_start_q <= '0;
    end else begin
      clear_q <= base_applied;
      clear_src_q <= hdr.src;
      clear_all_q <= lead >= SeqW'(WindowDepth);
      clear_run_q <= lead[BaseW-1:0];
      clear_start_q <= expected[WindowIndexW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      update_q <= 1'b0;
      update_src_q <= '0;
      update_advances_q <= 1'b0;
      update_next_q <= '0;
      update_base_q <= '0;
      rr_q <= 1'b0;
    end else begin
      // A held request gives way to the other VC in the next cycle, so the
      // head of each VC has its age checked while F stalls
      if (req_go || (req_valid && !pick_cpl && both_valid)) rr_q <= !sel;
      expected_q <= expected_now;
      // A copy that neither advances nor moves the base leaves expected as it is
      update_q <= req_go && applies && (advances || base_moves);
      update_src_q <= hdr.src;
      update_advances_q <= advances;
      update_next_q <= hdr.seq + 1'b1;
      update_base_q <= low;
    end
  end

  // WINDOW RAM
  // Stage F starts the read of every request it looks at, again in each
  // cycle that it holds.
  logic                            ram_we;
  logic          [WindowAddrW-1:0] ram_waddr;
  window_entry_t                   ram_wdata;
  window_entry_t                   ram_rdata;
  logic                            ram_write;
  logic          [WindowAddrW-1:0] ram_raddr;

  // A completion reads the entry of its own execution
  assign ram_raddr = cpl_offer ? {cpl_src_i, cpl_seq_i[WindowIndexW-1:0]}
      : {hdr.src, hdr.seq[WindowIndexW-1:0]};

  tmw_ram_1r1w #(
    .Depth(NumTiles * WindowDepth),
    .Width($bits(window_entry_t))
  ) u_window (
    .clk_i       (clk_i),
    .write_i     (ram_write),
    .write_addr_i(ram_waddr),
    .write_data_i(ram_wdata),
    .read_i      (req_valid || cpl_offer),
    .read_addr_i (ram_raddr),
    .read_data_o (ram_rdata)
  );

  // Entries written since reset; the RAM contents mean nothing without
  logic          [   NumTiles-1:0][WindowDepth-1:0] written_q;

  // The RAM returns the old contents in the cycle of a write, so the last
  // write is kept for one cycle and taken in its place.
  logic                                             bypass_valid_q;
  logic          [WindowAddrW-1:0]                  bypass_addr_q;
  window_entry_t                                    bypass_data_q;

  // STAGE W: ENTRY
  logic          [WindowAddrW-1:0]                  w_addr;
  window_entry_t                                    entry;
  logic                                             written;
  logic          [      BaseW-1:0]                  clear_distance;
  logic                                             cleared;
  logic                                             owned;
  entry_view_t                                      view;

  // W tests its own index against the run being cleared rather than
  // selecting from the rotated mask, so the mask stays off W's decision
  assign w_addr = {w_q.head.src, w_q.head.seq[WindowIndexW-1:0]};
  assign clear_distance = BaseW'(w_q.head.seq[WindowIndexW-1:0] - clear_start_q);
  assign cleared = clear_q && clear_src_q == w_q.head.src
      && (clear_all_q || clear_distance < clear_run_q);
  assign written = written_q[w_q.head.src][w_q.head.seq[WindowIndexW-1:0]] && !cleared;

  always_comb begin
    if (!w_first_q) entry = held_entry_q;
    else if (bypass_valid_q && bypass_addr_q == w_addr) entry = bypass_data_q;
    else entry = ram_rdata;
  end

  assign owned = written && entry.seq == w_q.head.seq;
  assign view_entry_o = w_q.entry;
  assign view = view_i;

  // STAGE W: DECISION
  logic      need_rsp;
  rsp_desc_t rsp;
  logic      park;
  logic      retire;
  logic      ev_stale;
  logic      ev_dup;
  logic      ev_slverr;
  logic      ev_nonidem;
  logic      ev_nack;
  logic      ev_unreach;
  head_t     cpl_head;
  logic      cpl_dual;

  assign cpl_head = head_of(view.ctx);
  assign cpl_dual = view.parked || view.ctx.critical;

  always_comb begin
    ram_we = 1'b0;
    ram_waddr = w_addr;
    ram_wdata = '0;
    ram_wdata.seq = w_q.head.seq;
    ram_wdata.write = w_q.head.opcode == OpWrite;
    need_rsp = 1'b0;
    rsp = '0;
    rsp.dual = w_q.head.critical;
    rsp.entry = w_q.entry;
    park = 1'b0;
    retire = 1'b0;
    w_reexec = 1'b0;
    ev_stale = 1'b0;
    ev_dup = 1'b0;
    ev_slverr = 1'b0;
    ev_nonidem = 1'b0;
    ev_nack = 1'b0;
    ev_unreach = 1'b0;

    if (w_valid_q) begin
      unique case (w_q.kind)
        WorkExec: begin
          ram_we = 1'b1;
          ram_wdata.pending = 1'b1;
          ram_wdata.info = InfoW'(w_q.entry);
        end

        WorkRefuse: begin
          need_rsp = 1'b1;
          rsp.head = answer(
            w_q.head,
            answer_opcode(
              w_q.head
            ),
            RespSlvErr,
            w_q.head.send_tick,
            w_q.alg,
            1'b0,
            instance_id_i
          );
          ram_we = 1'b1;
          ram_wdata.info = InfoW'(RespSlvErr);
          ev_slverr = 1'b1;
        end

        WorkNack: begin
          need_rsp = 1'b1;
          rsp.dual = 1'b0;
          rsp.head =
              answer(w_q.head, OpNack, w_q.nack, w_q.head.send_tick, w_q.alg, 1'b0, instance_id_i);
          ev_nack = 1'b1;
          ev_unreach = w_q.nack == NackUnreachable;
        end

        WorkSync: begin
          need_rsp = 1'b1;
          rsp.dual = 1'b0;
          rsp.head = answer(w_q.head, OpSyncAck, RespOkay, w_q.head.send_tick, w_q.alg, 1'b0,
                            instance_id_i);
        end

        WorkWindow: begin
          if (!owned) begin
            ev_stale = 1'b1;
          end else if (!w_q.head.attempt) begin
            ev_dup = 1'b1;
          end else if (entry.pending) begin
            park = 1'b1;
          end else if (entry.write) begin
            need_rsp = 1'b1;
            rsp.head = answer(
              w_q.head,
              OpWriteRsp,
              entry.info[1:0],
              w_q.head.send_tick,
              w_q.alg,
              1'b0,
              instance_id_i
            );
          end else if (NonIdempotent || slave_reset_i) begin
            need_rsp = 1'b1;
            rsp.head = answer(w_q.head, OpReadRsp, RespSlvErr, w_q.head.send_tick, w_q.alg, 1'b0,
                              instance_id_i);
            ev_slverr = 1'b1;
            ev_nonidem = NonIdempotent;
          end else begin
            w_reexec = 1'b1;
            ram_we = 1'b1;
            ram_wdata.pending = 1'b1;
            ram_wdata.info = InfoW'(free_entry_i);
          end
        end

        // A completion marks its entry done only while the entry still
        // records this execution. A newer execution or a base may have
        // taken it since, and then the response alone is sent.
        default: begin
          need_rsp = 1'b1;
          retire = 1'b1;
          ram_we = written && entry.pending && EntryW'(entry.info) == w_q.entry;
          ram_wdata.seq = view.ctx.seq;
          ram_wdata.write = view.ctx.write;
          ram_wdata.info = InfoW'(view.resp);
          rsp.dual = cpl_dual;
          rsp.rows = (view.ctx.write || view.nodata) ? '0 :
              piece_rows(view.ctx.addr[OffsetW-1:0], view.ctx.len, view.ctx.size, view.ctx.burst);
          rsp.head = answer(
            cpl_head,
            view.ctx.write ? OpWriteRsp : OpReadRsp,
            view.resp,
            view.parked ? view.parked_tick : view.ctx.tick,
            view.parked ? view.parked_alg : view.ctx.alg,
            view.ctx.reexec && !view.ctx.write && !view.nodata,
            instance_id_i
          );
          ev_slverr = view.swept;
        end
      endcase
    end
  end

  assign w_hold = need_rsp && !rsp_room_i;
  assign ram_write = ram_we && !w_hold;

  // W OUTCOME
  assign park_o = park;
  assign park_entry_o = EntryW'(entry.info);
  assign park_tick_o = w_q.head.send_tick;
  assign park_alg_o = w_q.alg;
  assign retire_o = retire && !w_hold;
  assign retire_entry_o = w_q.entry;
  assign rsp_push_o = need_rsp && rsp_room_i;
  assign rsp_o = rsp;

  // ISSUE AND ALLOCATION
  // A re-execution in W and an execution in F never meet, because F holds
  // while W re-executes.
  assign alloc_o = f_exec || w_reexec;
  assign alloc_entry_o = free_entry_i;
  assign alloc_ctx_o = w_reexec ? context_of(
      w_q.head, w_q.alg, 1'b1
  ) : context_of(
      hdr, pkt.alg, 1'b0
  );
  assign ar_push_o = (f_exec && hdr.opcode == OpRead) || w_reexec;
  assign ar_o = w_reexec ? slave_ax(w_q.head) : slave_ax(hdr);
  assign wr_push_o = f_exec && hdr.opcode == OpWrite;
  assign wr_o.ax = slave_ax(hdr);
  assign wr_o.data = pkt.data;

  // STAGE REGISTERS
  // The clear of a base is applied one cycle late, in the cycle its operation
  // is in W. It goes before W's own write of that cycle, which belongs to the
  // same operation, and after every write of an older one.
  logic [NumTiles-1:0][WindowDepth-1:0] written_next;

  always_comb begin
    written_next = written_q;
    if (clear_q) written_next[clear_src_q] = written_next[clear_src_q] & ~clear_mask;
    if (ram_write) begin
      written_next[ram_waddr[WindowAddrW-1:WindowIndexW]][ram_waddr[WindowIndexW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_q <= '0;
      w_valid_q <= 1'b0;
      w_first_q <= 1'b0;
      held_entry_q <= '0;
      bypass_valid_q <= 1'b0;
      bypass_addr_q <= '0;
      bypass_data_q <= '0;
      written_q <= '0;
    end else begin
      if (w_free) begin
        w_q <= f_work_q;
        w_valid_q <= f_work;
      end
      w_first_q <= f_work;
      if (w_first_q) held_entry_q <= entry;

      bypass_valid_q <= ram_write;
      bypass_addr_q  <= ram_waddr;
      bypass_data_q  <= ram_wdata;
      written_q <= written_next;
    end
  end

  // EVENTS
  logic f_crc_drop;
  logic f_stale_drop;
  logic f_late_drop;

  assign f_crc_drop   = req_go && fate == FateDropBad;
  assign f_stale_drop = req_go && fate == FateDropExpired;
  assign f_late_drop  = req_go && (fate == FateDropStale || fate == FateDropLate);

  // Registered here, because the drop decision is the last of F's cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_events_o <= '0;
    end else begin
      f_events_o <= '0;
      f_events_o.crc_drop <= f_crc_drop;
      f_events_o.stale_drop <= f_stale_drop;
      f_events_o.late_drop <= f_late_drop;
      f_events_o.seq <= hdr.seq;
      f_events_o.addr <= hdr.addr;
    end
  end

  always_comb begin
    w_events_o = '0;
    if (w_valid_q && !w_hold) begin
      // A skipped write is an error, a skipped read copy normal operation
      w_events_o.stale_drop = ev_stale && w_q.head.opcode == OpWrite;
      w_events_o.late_drop = ev_stale && w_q.head.opcode != OpWrite;
      w_events_o.dup_drop = ev_dup;
      w_events_o.slverr = ev_slverr;
      w_events_o.non_idempotent = ev_nonidem;
      w_events_o.nack = ev_nack;
      w_events_o.unreachable = ev_unreach;
    end
    w_events_o.seq  = (w_q.kind == WorkComplete) ? view.ctx.seq : w_q.head.seq;
    w_events_o.addr = (w_q.kind == WorkComplete) ? view.ctx.addr : w_q.head.addr;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  a_cleared_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cleared == (clear_q && clear_src_q == w_q.head.src && clear_mask[w_q.head.seq[WindowIndexW-1:0]]));
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(f_exec && w_reexec));
  a_reexec_resources :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_reexec |-> free_valid_i && ar_room_i);
  a_exec_resources :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_exec |-> free_valid_i && (hdr.opcode == OpWrite ? wr_room_i : ar_room_i));
  a_take_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({take_o, cpl_take_o}));
  a_w_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_q && w_hold |=> w_valid_q && $stable(w_q) && !w_first_q);
  // One execution per source and sequence number: an execution never finds
  // its own sequence number recorded
  a_exec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_q && w_q.kind == WorkExec |-> !owned);
  a_reexec_done_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_reexec |-> owned && !entry.pending && !entry.write);
  a_park_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_o |-> owned && entry.pending);
  logic [SeqW-1:0] floor_step;
  assign floor_step = floor - expected;
  a_expected_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_go && !fate_drop_bad |-> !floor_step[SeqW-1]);
  // An execution in F always has the answer span left
  a_exec_answerable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_exec |-> alive(hdr.send_tick, tick_i, answer_low, answer_span_i));
  // The settings registers still hold zero in the first cycle after reset
  a_span_in_lifetime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lifetime_i != '0 |-> answer_span_i != '0 && answer_span_i <= lifetime_i);
  // The class bits give the same update as the fate
  a_applies_fate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_go |-> applies == (!fate_drop_bad && fate != FateNackUnreach));
  a_advances_fate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_go && applies |-> advances == (fate == FateExec || fate == FateRefuse));
  // The update against the new expected worked out in F in one piece
  logic [SeqW-1:0] expected_ref_q;

  always_ff @(posedge clk_i) expected_ref_q <= advances ? hdr.seq + 1'b1 : floor;

  a_seq_diff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_front |-> ahead == SeqW'(front_hdr.seq - front_expected)
        && lead_offset == SeqW'(front_hdr.seq - SeqW'(front_hdr.base_offset) - front_expected));
  a_update_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_go && applies |=> expected_now[$past(hdr.src)] == expected_ref_q);
  a_cpl_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl_take_o |-> !take_o[0] && !take_o[1]);
  // verilog_format: on
`endif

endmodule
