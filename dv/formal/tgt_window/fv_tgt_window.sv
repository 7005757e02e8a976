// Proof harness of the target NI's sequence window, with models of the sources and the outstanding table.
module fv_tgt_window
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;
#(
  parameter tile_t       Tile     = '0,
  parameter int unsigned SeqRange = 8    // sequence numbers 0 to SeqRange - 1 are sent
) (
  input logic clk_i,
  input logic rst_ni,

  // New request copy offered on each VC when it is free
  input logic [NumReqVcs-1:0]            new_valid_i,
  input logic [NumReqVcs-1:0]            new_source_i,   // one of two sources
  input logic [NumReqVcs-1:0][SeqW-1:0]  new_seq_i,
  input logic [NumReqVcs-1:0][BaseW-1:0] new_base_i,
  input logic [NumReqVcs-1:0]            new_attempt_i,
  input logic [NumReqVcs-1:0]            new_poisoned_i,
  input alg_e [NumReqVcs-1:0]            new_alg_i,

  // Opcode of every sequence number of the two sources, held from reset,
  // since every copy of one sequence number carries the same operation
  input logic [1:0][SeqRange-1:0] write_i,

  // Slave completion of an outstanding entry, with its response
  input logic             cpl_start_i,
  input logic             cpl_pick_i,
  input logic [      1:0] cpl_resp_i,
  input logic             cpl_backlog_i,  // the table's backlog flag, free

  // The endpoint takes an entry from each queue
  input logic ar_pop_i,
  input logic wr_pop_i,
  input logic rsp_pop_i
);

  localparam int unsigned NumSources = 2;
  localparam int unsigned NumModelEntries = 2;
  localparam logic NonIdempotent = TmwCfgDefault.tgt_non_idempotent[Tile];

  typedef enum logic [1:0] {
    SeqIdle    = 2'd0,  // not executed
    SeqPending = 2'd1,
    SeqDone    = 2'd2
  } seq_state_e;

  // Work kinds of stage W, as tmw_tgt_filter numbers them
  localparam logic [2:0] WorkExec = 3'd0;
  localparam logic [2:0] WorkNack = 3'd2;
  localparam logic [2:0] WorkWindow = 3'd3;

  function automatic tile_t source_tile(logic index);
    return tile_t'(index ? 4'd9 : 4'd2);
  endfunction

  function automatic logic source_index(tile_t tile);
    return tile == tile_t'(4'd9);
  endfunction

  // SOURCES
  // Each VC holds its copy until the filter takes it, then may load a new one.
  logic     [NumReqVcs-1:0] pkt_valid_q;
  head_t    [NumReqVcs-1:0] head_q;
  logic     [NumReqVcs-1:0] poisoned_q;
  alg_e     [NumReqVcs-1:0] alg_q;
  req_pkt_t [NumReqVcs-1:0] pkt;
  logic     [NumReqVcs-1:0] take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q <= '0;
    end else begin
      for (int v = 0; v < NumReqVcs; v++) begin
        if (!pkt_valid_q[v] || take[v]) pkt_valid_q[v] <= new_valid_i[v];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < NumReqVcs; v++) begin
      if (!pkt_valid_q[v] || take[v]) begin
        head_q[v] <= '0;
        head_q[v].src <= source_tile(new_source_i[v]);
        head_q[v].dst <= Tile;
        head_q[v].opcode <= write_i[new_source_i[v]][new_seq_i[v]] ? OpWrite : OpRead;
        head_q[v].seq <= new_seq_i[v];
        head_q[v].base_offset <= new_base_i[v];
        head_q[v].attempt <= new_attempt_i[v];
        poisoned_q[v] <= new_poisoned_i[v];
        alg_q[v] <= new_alg_i[v];
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NumReqVcs; v++) begin
      pkt[v] = '0;
      pkt[v].head.payload = PayloadW'(head_q[v]);
      pkt[v].alg = alg_q[v];
      pkt[v].status = poisoned_q[v] ? PktPoisoned : PktGood;
    end
  end

  // OUTSTANDING TABLE MODEL
  // Two entries. An entry is taken by an execution, completed by the slave
  // through the filter, and freed when the filter retires it.
  logic       [NumModelEntries-1:0]           busy_q;
  logic       [NumModelEntries-1:0]           done_q;     // completion handed to the filter
  logic       [NumModelEntries-1:0]           parked_q;
  logic       [NumModelEntries-1:0]           ent_source_q;
  logic       [NumModelEntries-1:0][SeqW-1:0] ent_seq_q;
  logic       [NumModelEntries-1:0]           ent_write_q;
  logic       [NumModelEntries-1:0][     1:0] ent_resp_q;
  logic                                       cpl_valid_q;
  logic                                       cpl_entry_q;

  logic                    free_valid;
  logic       [EntryW-1:0] free_entry;
  logic                    alloc;
  logic       [EntryW-1:0] alloc_entry;
  entry_ctx_t              alloc_ctx;
  logic                    park;
  logic       [EntryW-1:0] park_entry;
  logic                    cpl_take;
  logic       [EntryW-1:0] view_entry;
  entry_view_t             view;
  logic                    retire;
  logic       [EntryW-1:0] retire_entry;
  logic                    ar_push;
  logic                    wr_push;
  logic                    rsp_push;
  rsp_desc_t               rsp;

  assign free_valid = !busy_q[0] || !busy_q[1];
  assign free_entry = busy_q[0] ? EntryW'(1) : EntryW'(0);

  always_comb begin
    logic index;
    index = view_entry[0];
    view = '0;
    view.ctx.src = source_tile(ent_source_q[index]);
    view.ctx.seq = ent_seq_q[index];
    view.ctx.write = ent_write_q[index];
    view.parked = parked_q[index];
    view.resp = ent_resp_q[index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      parked_q <= '0;
      cpl_valid_q <= 1'b0;
      cpl_entry_q <= 1'b0;
    end else begin
      if (cpl_take) begin
        cpl_valid_q <= 1'b0;
        done_q[cpl_entry_q] <= 1'b1;
      end else if (!cpl_valid_q && cpl_start_i && busy_q[cpl_pick_i] && !done_q[cpl_pick_i]) begin
        cpl_valid_q <= 1'b1;
        cpl_entry_q <= cpl_pick_i;
      end
      if (park) parked_q[park_entry[0]] <= 1'b1;
      if (retire) busy_q[retire_entry[0]] <= 1'b0;
      if (alloc) begin
        busy_q[alloc_entry[0]] <= 1'b1;
        done_q[alloc_entry[0]] <= 1'b0;
        parked_q[alloc_entry[0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!cpl_valid_q && cpl_start_i) ent_resp_q[cpl_pick_i] <= cpl_resp_i;
    if (alloc) begin
      ent_source_q[alloc_entry[0]] <= source_index(alloc_ctx.src);
      ent_seq_q[alloc_entry[0]] <= alloc_ctx.seq;
      ent_write_q[alloc_entry[0]] <= alloc_ctx.write;
    end
  end

  // ENDPOINT QUEUES
  // Two places each. Room falls only by a push, which the re-execution in W
  // relies on.
  localparam int unsigned QueueDepth = 2;

  logic [1:0] ar_count_q;
  logic [1:0] wr_count_q;
  logic [1:0] rsp_count_q;
  logic       ar_room;
  logic       wr_room;
  logic       rsp_room;
  logic       rsp_spare;

  assign ar_room = ar_count_q < 2'(QueueDepth);
  assign wr_room = wr_count_q < 2'(QueueDepth);
  assign rsp_room = rsp_count_q < 2'(QueueDepth);
  assign rsp_spare = rsp_count_q < 2'(QueueDepth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_count_q  <= '0;
      wr_count_q  <= '0;
      rsp_count_q <= '0;
    end else begin
      ar_count_q  <= ar_count_q + 2'(ar_push) - 2'(ar_pop_i && ar_count_q != '0);
      wr_count_q  <= wr_count_q + 2'(wr_push) - 2'(wr_pop_i && wr_count_q != '0);
      rsp_count_q <= rsp_count_q + 2'(rsp_push) - 2'(rsp_pop_i && rsp_count_q != '0);
    end
  end

  // DESIGN
  // Events and the tick have no part in the window.
  /* verilator lint_off PINCONNECTEMPTY */
  tmw_tgt_filter #(
    .Cfg (TmwCfgDefault),
    .Tile(Tile)
  ) u_filter (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tick_i        ('0),
    .instance_id_i ('0),
    .lifetime_i    ('1),
    .answer_span_i ('1),
    .slave_reset_i (1'b0),
    .front_valid_i (pkt_valid_q),
    .front_i       (pkt),
    .single_valid_i(1'b0),
    .single_vc_i   (1'b0),
    .single_i      ('0),
    .take_o        (take),
    .free_valid_i  (free_valid),
    .free_entry_i  (free_entry),
    .alloc_o       (alloc),
    .alloc_entry_o (alloc_entry),
    .alloc_ctx_o   (alloc_ctx),
    .park_o        (park),
    .park_entry_o  (park_entry),
    .park_tick_o   (),
    .park_alg_o    (),
    .cpl_valid_i   (cpl_valid_q),
    .cpl_backlog_i (cpl_backlog_i),
    .cpl_entry_i   (EntryW'(cpl_entry_q)),
    .cpl_src_i     (source_tile(ent_source_q[cpl_entry_q])),
    .cpl_seq_i     (ent_seq_q[cpl_entry_q]),
    .cpl_take_o    (cpl_take),
    .view_entry_o  (view_entry),
    .view_i        (view),
    .retire_o      (retire),
    .retire_entry_o(retire_entry),
    .ar_room_i     (ar_room),
    .ar_push_o     (ar_push),
    .ar_o          (),
    .wr_room_i     (wr_room),
    .wr_push_o     (wr_push),
    .wr_o          (),
    .rsp_room_i    (rsp_room),
    .rsp_spare_i   (rsp_spare),
    .rsp_push_o    (rsp_push),
    .rsp_o         (rsp),
    .f_events_o    (),
    .w_events_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // REFERENCE CLASSIFICATION
  // The protocol's rule for the copy taken in this cycle: the base moves
  // expected up when it lies ahead, then the distance to expected gives the
  // class.
  logic [NumSources-1:0][SeqW-1:0] expected_q;

  logic            took;
  logic            took_vc;
  head_t           took_head;
  logic            took_poisoned;
  logic            took_source;
  logic [SeqW-1:0] base;
  logic [SeqW-1:0] lead;
  logic [SeqW-1:0] floor;
  logic [SeqW-1:0] distance;
  logic            is_next;
  logic            is_early;
  logic            is_window;
  logic            exec_expected;

  assign took = take != '0;
  assign took_vc = take[1];
  assign took_head = head_q[took_vc];
  assign took_poisoned = poisoned_q[took_vc];
  assign took_source = source_index(took_head.src);
  assign base = took_head.seq - SeqW'(took_head.base_offset);
  assign lead = base - expected_q[took_source];
  assign floor = (!lead[SeqW-1] && lead != '0) ? base : expected_q[took_source];
  assign distance = took_head.seq - floor;
  assign is_next = distance == '0;
  assign is_early = !distance[SeqW-1] && !is_next;
  assign is_window = distance >= SeqW'(-WindowDepth);
  assign exec_expected = took && is_next && !took_poisoned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (took) begin
      expected_q[took_source] <= exec_expected ? took_head.seq + 1'b1 : floor;
    end
  end

  // Kind of work the taken copy must bring to stage W in the next cycle
  logic       kind_check;
  logic [2:0] kind;
  logic       kind_check_q;
  logic [2:0] kind_q;

  assign kind_check = took && (is_next || is_early || is_window);
  assign kind = (is_next && !took_poisoned) ? WorkExec : (is_window ? WorkWindow : WorkNack);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_check_q <= 1'b0;
      kind_q <= '0;
    end else begin
      kind_check_q <= kind_check;
      kind_q <= kind;
    end
  end

  // EXECUTION SCOREBOARD
  // State of every sequence number of each source, from the issues and the
  // retirements the filter reports.
  seq_state_e [NumSources-1:0][SeqRange-1:0]      seq_state_q;
  logic       [NumSources-1:0][SeqRange-1:0]      seq_entry_q;
  logic       [NumSources-1:0][SeqRange-1:0]      seq_write_q;
  logic       [NumSources-1:0][SeqRange-1:0][1:0] seq_resp_q;

  logic            exec;
  logic            reexec;
  logic            issue_source;
  logic [SeqW-1:0] issue_seq;
  logic            issue_in_range;
  seq_state_e      issue_state;

  assign exec = alloc && !alloc_ctx.reexec;
  assign reexec = alloc && alloc_ctx.reexec;
  assign issue_source = source_index(alloc_ctx.src);
  assign issue_seq = alloc_ctx.seq;
  assign issue_in_range = issue_seq < SeqW'(SeqRange);
  assign issue_state = issue_in_range ? seq_state_q[issue_source][issue_seq] : SeqIdle;

  // The completion of an entry makes its execution done only while the
  // sequence number still records that entry
  logic            retire_index;
  logic [SeqW-1:0] retire_seq;
  logic            retire_done;

  assign retire_index = retire_entry[0];
  assign retire_seq = ent_seq_q[retire_index];
  assign retire_done = retire && retire_seq < SeqW'(SeqRange)
      && seq_state_q[ent_source_q[retire_index]][retire_seq] == SeqPending
      && seq_entry_q[ent_source_q[retire_index]][retire_seq] == retire_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q <= '0;
    end else begin
      if (retire_done) seq_state_q[ent_source_q[retire_index]][retire_seq] <= SeqDone;
      if (alloc && issue_in_range) seq_state_q[issue_source][issue_seq] <= SeqPending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_done) seq_resp_q[ent_source_q[retire_index]][retire_seq] <= ent_resp_q[retire_index];
    if (alloc && issue_in_range) begin
      seq_entry_q[issue_source][issue_seq] <= alloc_entry[0];
      seq_write_q[issue_source][issue_seq] <= alloc_ctx.write;
    end
  end

  // STAGE W DECISION
  // The operation in W decides in a cycle in which W does not hold. Its
  // header is the copy that F took.
  logic            decide;
  head_t           w_head;
  logic            w_window;
  logic            w_source;
  seq_state_e      w_state;
  logic            w_entry;
  logic            w_write;
  logic [     1:0] w_resp;
  logic            expect_park;
  logic            expect_cached;
  logic            expect_reexec;
  logic            expect_refused;
  logic            expect_silent;
  logic            answered_cached;
  logic            answered_refused;

  assign decide = u_filter.w_valid_q && !u_filter.w_hold;
  assign w_head = u_filter.w_q.head;
  assign w_window = decide && u_filter.w_q.kind == WorkWindow;
  assign w_source = source_index(w_head.src);
  assign w_state = seq_state_q[w_source][w_head.seq[$clog2(SeqRange)-1:0]];
  assign w_entry = seq_entry_q[w_source][w_head.seq[$clog2(SeqRange)-1:0]];
  assign w_write = seq_write_q[w_source][w_head.seq[$clog2(SeqRange)-1:0]];
  assign w_resp = seq_resp_q[w_source][w_head.seq[$clog2(SeqRange)-1:0]];

  assign expect_park = w_window && w_head.attempt && w_state == SeqPending;
  assign expect_cached = w_window && w_head.attempt && w_state == SeqDone && w_write;
  assign expect_reexec = w_window && w_head.attempt && w_state == SeqDone && !w_write
      && !NonIdempotent;
  assign expect_refused = w_window && w_head.attempt && w_state == SeqDone && !w_write
      && NonIdempotent;
  assign expect_silent = w_window && (!w_head.attempt || w_state == SeqIdle);

  assign answered_cached = rsp_push && rsp.head.opcode == OpWriteRsp && rsp.head.dst == w_head.src
      && rsp.head.seq == w_head.seq && rsp.head.status == w_resp;
  assign answered_refused = rsp_push && rsp.head.opcode == OpReadRsp
      && rsp.head.dst == w_head.src && rsp.head.seq == w_head.seq
      && rsp.head.status == RespSlvErr;

  logic park_ok;
  logic cached_ok;
  logic reexec_ok;
  logic refused_ok;
  logic silent_ok;
  logic exec_ok;
  logic exec_once_ok;

  assign park_ok = !expect_park
      || (park && park_entry == EntryW'(w_entry) && !rsp_push && !reexec);
  assign cached_ok = !expect_cached || (answered_cached && !park && !reexec);
  assign reexec_ok = !expect_reexec || (reexec && ar_push && alloc_ctx.src == w_head.src
      && alloc_ctx.seq == w_head.seq && !park && !rsp_push);
  assign refused_ok = !expect_refused || (answered_refused && !park && !reexec);
  assign silent_ok = !expect_silent || (!park && !rsp_push && !reexec);
  assign exec_ok = exec == exec_expected
      && (!exec || (alloc_ctx.src == took_head.src && alloc_ctx.seq == took_head.seq
          && (ar_push || wr_push)));
  assign exec_once_ok = !exec || issue_state == SeqIdle;

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only. Sources send sequence numbers below
  // SeqRange with a base at or below the sequence number.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  m_reset :
  assume property (@(posedge clk_i) init_q != rst_ni);
  m_write_held :
  assume property (@(posedge clk_i) init_q || write_i == $past(write_i));

  for (genvar v = 0; v < NumReqVcs; v++) begin : g_env
    m_seq_range :
    assume property (@(posedge clk_i) new_seq_i[v] < SeqW'(SeqRange)
        && SeqW'(new_base_i[v]) <= new_seq_i[v]);
  end

  // PROPERTIES
  a_exec_next :
  assert property (@(posedge clk_i) !rst_ni || exec_ok);
  a_exec_once :
  assert property (@(posedge clk_i) !rst_ni || exec_once_ok);
  a_work_kind :
  assert property (@(posedge clk_i) !rst_ni || !kind_check_q
      || (u_filter.w_valid_q && u_filter.w_q.kind == kind_q));
  a_resend_parked :
  assert property (@(posedge clk_i) !rst_ni || park_ok);
  a_resend_cached :
  assert property (@(posedge clk_i) !rst_ni || cached_ok);
  a_resend_reexec :
  assert property (@(posedge clk_i) !rst_ni || reexec_ok);
  a_resend_refused :
  assert property (@(posedge clk_i) !rst_ni || refused_ok);
  a_copy_silent :
  assert property (@(posedge clk_i) !rst_ni || silent_ok);
`else
  // ENVIRONMENT
  for (genvar v = 0; v < NumReqVcs; v++) begin : g_env
    m_seq_range :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
      new_seq_i[v] < SeqW'(SeqRange) && SeqW'(new_base_i[v]) <= new_seq_i[v]);
  end

  m_write_held :
  assume property (@(posedge clk_i) rst_ni && $past(rst_ni) |-> $stable(write_i));

  // PROPERTIES
  a_exec_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exec == exec_expected);
  a_exec_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    exec |-> alloc_ctx.src == took_head.src && alloc_ctx.seq == took_head.seq
        && (ar_push || wr_push));
  a_exec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exec |-> issue_state == SeqIdle);
  a_work_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kind_check |=> u_filter.w_valid_q && u_filter.w_q.kind == $past(kind));
  a_resend_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_park |-> park && park_entry == EntryW'(w_entry) && !rsp_push && !reexec);
  a_resend_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_cached |-> answered_cached && !park && !reexec);
  a_resend_reexec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_reexec |-> reexec && ar_push && alloc_ctx.src == w_head.src
        && alloc_ctx.seq == w_head.seq && !park && !rsp_push);
  a_resend_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_refused |-> answered_refused && !park && !reexec);
  a_copy_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    expect_silent |-> !park && !rsp_push && !reexec);
`endif

endmodule
