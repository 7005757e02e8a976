// Initiator NI against an AXI master, a fabric model and target models that decode its packets.
module tb_ini_ni;
  import tmw_pkg::*;
  import tmw_axi_pkg::*;
  import tmw_ref_route_pkg::*;
  import tb_ini_pkg::*;

  localparam tile_t    Tile = 5;
  localparam tmw_cfg_t Cfg = TmwCfgDefault;
  localparam int       NumIds = 1 << IdW;
  localparam longint   WatchdogCycles = 400_000;
  localparam int       ReadArea = 32'h0010_0000;
  localparam int       ReadAreaSize = 32'h0010_0000;
`ifdef TB_INI_CAP
  localparam int unsigned Cap = `TB_INI_CAP;
`else
  localparam int unsigned Cap = (1 << (SeqW - 1)) - 1;
`endif

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  ini128_req_t axi_req;
  ini128_rsp_t axi_rsp;
  logic        ep_reset;
  flit_bus_t   inj;
  logic        inj_ready;
  logic [1:0]  inj_credit;
  flit_bus_t   ej;
  logic [1:0]  ej_credit;
  dr_set_t     dr;
  logic        local_dead;
  logic        restore;
  ni_ctrl_t    ctrl;
  ni_events_t  events;

  tmw_ini_ni #(
    .Cfg       (Cfg),
    .Tile      (Tile),
    .ConfirmCap(Cap)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .instance_id_i(2'd2),
    .axi_req_i    (axi_req),
    .axi_rsp_o    (axi_rsp),
    .ep_reset_i   (ep_reset),
    .inj_o        (inj),
    .inj_ready_i  (inj_ready),
    .inj_credit_i (inj_credit),
    .ej_i         (ej),
    .ej_credit_o  (ej_credit),
    .dr_i         (dr),
    .local_dead_i (local_dead),
    .restore_i    (restore),
    .ctrl_i       (ctrl),
    .events_o     (events)
  );

  // ERROR MANAGER
  // The counters and the first-error record of the register block, fed by
  // this NI alone and read through the word offsets of the register note
  localparam logic [9:0] OffErrFirst = 10'h000;
  localparam logic [9:0] OffErrFirstSeq = 10'h001;
  localparam logic [9:0] OffErrFirstAddrLo = 10'h002;
  localparam logic [9:0] OffErrFirstAddrHi = 10'h003;
  localparam logic [9:0] OffCntIni = 10'h050;
  localparam int         UnitIniCode = 1;
  localparam int         CodeSlverr = 2;

  router_events_t [NumTiles-1:0] err_router_events;
  ni_events_t     [NumTiles-1:0] err_ini_events;
  ni_events_t     [NumTiles-1:0] err_tgt_events;
  logic [9:0]                    err_offset;
  logic                          err_hit;
  logic [31:0]                   err_data;
  logic                          irq_fault;
  logic                          irq_corr;

  always_comb begin
    err_router_events = '0;
    err_tgt_events = '0;
    err_ini_events = '0;
    err_ini_events[Tile] = events;
  end

  tmw_err_mgr #(
    .Cfg(Cfg)
  ) u_err_mgr (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .instance_id_i  (2'd2),
    .router_events_i(err_router_events),
    .ini_events_i   (err_ini_events),
    .tgt_events_i   (err_tgt_events),
    .rd_offset_i    (err_offset),
    .rd_hit_o       (err_hit),
    .rd_data_o      (err_data),
    .wr_valid_i     (1'b0),
    .wr_offset_i    ('0),
    .wr_data_i      ('0),
    .wr_strb_i      ('0),
    .irq_fault_o    (irq_fault),
    .irq_corr_o     (irq_corr)
  );

  task automatic err_read(logic [9:0] offset, output logic [31:0] data);
    @(negedge clk);
    err_offset = offset;
    #0.5;
    if (!err_hit) fail($sformatf("error manager offset %h is not mapped", offset));
    data = err_data;
  endtask

  // KNOBS
  string  test_name;
  int     seed;
  int     p_ready = 90;         // percent of cycles with inj_ready
  int     p_r_ready = 80;
  int     p_b_ready = 80;
  int     p_ax_valid = 70;
  int     p_w_valid = 80;
  int     p_noise = 5;          // request-VC flits on the local output
  int     lat_min = 8;
  int     lat_max = 40;
  int     svc_max = 12;
  int     p_drop_req = 0;       // per mille, first attempt only
  int     p_drop_rsp = 0;
  int     p_corrupt_rsp = 0;
  int     p_poison_req = 0;
  int     p_unreach = 0;
  int     blackhole_dst = -1;   // every copy to this tile is lost
  int     hold_rsp_dst = -1;    // responses from this tile wait hold_rsp_cycles
  int     hold_rsp_cycles = 0;
  int     hold_rsp_count = 0;
  int     p_late_req = 0;       // a copy held in the fabric past the lifetime
  int     p_late_rsp = 0;
  int     p_slow_svc = 0;       // the slave answers after the timeout
  int     versioned_dst = -1;   // reads there return the version of the data at execution
  int     drop_rsp_dst = -1;    // the next response from this tile is lost
  int     hold_sync_cycles = 0; // the next sync waits this long in the fabric
  bit     x_fill = 1'b0;        // unknown values wherever AXI leaves a field open
  bit     exec_trace = 1'b0;

  // MODEL STATE
  longint cycle = 0;
  logic [TickW-1:0] tick;
  int     errors = 0;
  int     serial = 0;
  txn_c   ar_queue[$];
  txn_c   aw_queue[$];
  txn_c   w_queue[$];
  int     w_beat = 0;
  txn_c   rd_expect[NumIds][$];
  txn_c   wr_expect[NumIds][$];
  txn_c   active[$];
  txn_c   all_txns[$];
  logic [7:0] ref_mem[logic [AddrW-1:0]];
  logic [7:0] tgt_mem[logic [AddrW-1:0]];
  bit         tgt_written[logic [AddrW-1:0]];
  logic [AddrW-1:0] write_ptr[NumTiles];
  logic [AddrW-1:0] read_ptr[NumTiles];
  int     ev_timeout, ev_resend, ev_slverr, ev_decerr, ev_nack, ev_crc, ev_stale, ev_dup, ev_unreach;
  int     slverr_most;  // SLVERR events of the busiest cycle
  bit     slverr_addr[logic [AddrW-1:0]];  // addresses the SLVERR events reported

  // What the NI reports with an event, and the first error as the error
  // manager would capture it for this NI: the lowest code of the first cycle
  // with an event whose cause is an error
  typedef struct {
    longint           cycle;
    logic [SeqW-1:0]  seq;
    logic [AddrW-1:0] addr;
  } event_report_t;

  event_report_t    timeout_reports[$];
  event_report_t    slverr_reports[$];
  bit               record_valid;
  int               record_code;
  logic [SeqW-1:0]  record_seq;
  logic [AddrW-1:0] record_addr;
  int     nacks_sent[3];
  int     resends_seen, copies_seen, executions, reexecutions, parked, cache_answers, drops_done;
  int     requests_taken;
  int     late_done;
  int     version_checks;
  longint first_head_cycle;
  txn_c   abandoned[$];
  int     last_version[NumIds];
  bit     version_seen[NumIds];

  // Confirmation as the testbench sees it: what the answers delivered to the NI confirm
  logic [SeqW-1:0] tb_next[NumTiles];       // one past the newest sequence number drawn
  logic [SeqW-1:0] tb_confirmed[NumTiles];
  longint last_sync[NumTiles];
  int     syncs_seen, sync_acks, syncs_behind, syncs_moved, unexecuted_reads;
  longint stale_after_sync;
  txn_c   seq_owner[logic [SeqW+TileW-1:0]];
  logic [TickW-1:0] last_sync_tick[NumTiles];
  logic [SeqW-1:0] conf_before[NumTiles][$];  // values replaced lately, with the cycle
  longint conf_changed[NumTiles][$];
  int     exec_count[logic [SeqW+TileW-1:0]];

  // Faults aimed at one copy: the n-th copy (from 0) that matches is hit
  typedef enum int {
    RuleDrop,
    RuleHold,
    RuleUnreach
  } rule_action_e;

  class rule_c;
    bit           response;
    int           dst;
    logic [SeqW-1:0] seq;
    int           attempt = -1;  // any
    int           alg = -1;      // any
    int           skip = 0;
    rule_action_e action;
    longint       hold;
    bit           used;
  endclass

  rule_c  rules[$];
  alg_e   last_alg[NumTiles];  // of the latest request copy to each tile
  bit     dead_seen = 1'b0;
  longint last_old_answer = -1;  // an answer of a transaction cut by an endpoint reset
  alg_e   first_sync_alg;

  always @(posedge clk) if (local_dead) dead_seen <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick <= '0;
    else tick <= tick + 1'b1;
  end

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  // REFERENCE MEMORY
  function automatic logic [7:0] ref_byte(logic [AddrW-1:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : init_byte(a);
  endfunction

  function automatic logic [7:0] tgt_byte(logic [AddrW-1:0] a);
    return tgt_mem.exists(a) ? tgt_mem[a] : init_byte(a);
  endfunction

  // TRANSACTION GENERATOR
  typedef struct {
    int p_write;
    int p_unmapped;
    int p_critical;
    int p_exclusive;
    int max_len;
    int id_count;
    int dst_mask;
    int strobe_mode;  // 0 random, 1 full
  } mix_t;

  mix_t mix;

  function automatic tile_t pick_dst();
    int choices[$];
    for (int t = 0; t < NumTiles; t++) if (mix.dst_mask[t]) choices.push_back(t);
    return tile_t'(choices[$urandom_range(choices.size() - 1)]);
  endfunction

  // Bytes taken from an allocation pointer, without crossing a 4 KB page
  function automatic logic [AddrW-1:0] take_range(ref logic [AddrW-1:0] ptr, input int bytes, input int align,
                                                  input logic [AddrW-1:0] base, input int size);
    logic [AddrW-1:0] a;
    a = ptr + AddrW'($urandom_range(3) * 16 + $urandom_range(15));
    a = (a + AddrW'(align - 1)) & ~AddrW'(align - 1);
    if ((a & 40'hFFF) + AddrW'(bytes) > 40'h1000) a = ((a >> 12) + 1) << 12;
    if (a + AddrW'(bytes) > base + AddrW'(size)) a = base;
    ptr = a + AddrW'(bytes);
    return a;
  endfunction

  function automatic txn_c make_txn(bit write, int forced_burst = -1);
    txn_c t = new();
    int kind;
    int step;
    int total;
    int span;
    logic [AddrW-1:0] start;
    tile_t d;

    t.serial = serial++;
    t.write = write;
    t.id = IdW'($urandom_range(mix.id_count - 1));
    t.size = 3'($urandom_range(4));
    kind = (forced_burst >= 0) ? forced_burst : $urandom_range(9);
    if (forced_burst < 0) kind = (kind < 6) ? 1 : (kind < 8) ? 2 : 0;
    t.burst = 2'(kind);
    step = 1 << t.size;
    case (t.burst)
      2'b00: t.len = 8'($urandom_range(mix.max_len > 15 ? 15 : mix.max_len));
      2'b10: t.len = 8'((2 << $urandom_range(3)) - 1);
      default: begin
        t.len = 8'($urandom_range(mix.max_len));
        if ($urandom_range(9) == 0) t.len = 8'($urandom_range(mix.max_len > 63 ? 63 : mix.max_len));
      end
    endcase
    t.lock = 1'b0;
    t.cache = 4'($urandom);
    t.prot = 3'($urandom);
    t.qos = 4'($urandom);
    t.user = $urandom_range(99) < mix.p_critical;
    t.mapped = $urandom_range(99) >= mix.p_unmapped;
    d = pick_dst();
    t.dst = d;
    total = step * (int'(t.len) + 1);

    // Exclusive accesses are aligned to their size, within the AXI limit of 128 bytes
    if ($urandom_range(99) < mix.p_exclusive && t.burst == 2'b01 && total <= 128
        && (total & (total - 1)) == 0) begin
      t.lock = 1'b1;
    end

    span = (t.burst == 2'b00) ? step : total;
    if (t.burst == 2'b10 || t.lock) begin
      if (write) start = take_range(write_ptr[d], span, span, 40'h0, ReadArea);
      else start = take_range(read_ptr[d], span, span, 40'(ReadArea), ReadAreaSize);
      if (t.burst == 2'b10) start += AddrW'($urandom_range(int'(t.len)) * step);
    end else begin
      if (write) start = take_range(write_ptr[d], span + step, step, 40'h0, ReadArea);
      else start = take_range(read_ptr[d], span + step, step, 40'(ReadArea), ReadAreaSize);
      // Unaligned start inside the first beat
      if (t.burst == 2'b01 && $urandom_range(3) == 0) start += AddrW'($urandom_range(step - 1));
    end
    t.addr = (AddrW'(d) << 32) | (start & 40'hFFFF_FFFF);
    if (!t.mapped) t.addr = 40'hA0_0000_0000 | AddrW'($urandom_range(32'hFFFF) << 4);

    if (!t.mapped) t.exp_resp = RespDecErr;
    else if (t.lock && total <= 64) t.exp_resp = RespExOkay;
    else t.exp_resp = RespOkay;

    if (write) begin
      for (int i = 0; i < int'(t.len) + 1; i++) begin
        int lo;
        int hi;
        logic [15:0] strb;
        logic [127:0] data;
        t.lanes(i, lo, hi);
        strb = '0;
        for (int b = lo; b <= hi; b++) begin
          if (mix.strobe_mode == 1 || $urandom_range(3) != 0) strb[b] = 1'b1;
        end
        for (int w = 0; w < 4; w++) data[32*w+:32] = $urandom;
        t.wdata.push_back(data);
        t.wstrb.push_back(strb);
      end
    end
    return t;
  endfunction

  function automatic void issue(txn_c t);
    all_txns.push_back(t);
    if (t.write) begin
      aw_queue.push_back(t);
      w_queue.push_back(t);
    end else begin
      ar_queue.push_back(t);
    end
  endfunction

  // The reference memory takes a write when it is issued: write ranges never overlap
  function automatic void apply_ref_write(txn_c t);
    if (!t.mapped) return;
    for (int i = 0; i < int'(t.len) + 1; i++) begin
      logic [AddrW-1:0] a;
      int lo;
      int hi;
      t.lanes(i, lo, hi);
      a = t.beat_addr(i) & ~40'hF;
      for (int b = lo; b <= hi; b++) if (t.wstrb[i][b]) ref_mem[a+AddrW'(b)] = t.wdata[i][8*b+:8];
    end
  endfunction

  // A request counts as outstanding from the cycle it is presented, because the
  // slave may act on a valid request before its handshake
  function automatic void present(txn_c t);
    foreach (active[i]) if (active[i] == t) return;
    active.push_back(t);
    if (t.write) apply_ref_write(t);
  endfunction

  // Bytes without a strobe are unknown, as a master may leave them
  function automatic logic [127:0] x_lanes(logic [127:0] data, logic [15:0] strb);
    logic [127:0] d = data;
    for (int b = 0; b < 16; b++) if (!strb[b]) d[8*b+:8] = 'x;
    return d;
  endfunction

  // AXI MASTER
  // A channel keeps VALID with the next transfer right after a handshake, so
  // back-to-back transfers are possible.
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_req <= '0;
    end else if (ep_reset) begin
      // The clock crossing holds every VALID low while the endpoint is in reset
      axi_req.ar_valid <= 1'b0;
      axi_req.aw_valid <= 1'b0;
      axi_req.w_valid <= 1'b0;
      axi_req.r_ready <= 1'b0;
      axi_req.b_ready <= 1'b0;
    end else begin
      bit ar_taken;
      bit aw_taken;
      bit w_taken;
      ar_taken = axi_req.ar_valid && axi_rsp.ar_ready;
      aw_taken = axi_req.aw_valid && axi_rsp.aw_ready;
      w_taken = axi_req.w_valid && axi_rsp.w_ready;

      // AR
      if (ar_taken) begin
        txn_c t;
        t = ar_queue.pop_front();
        t.issued = cycle;
        rd_expect[t.id].push_back(t);
      end
      if (!axi_req.ar_valid || ar_taken) begin
        if (ar_queue.size() != 0 && !ep_reset && $urandom_range(99) < p_ax_valid) begin
          txn_c t;
          t = ar_queue[0];
          present(t);
          axi_req.ar_valid <= 1'b1;
          axi_req.ar <= '{id: t.id, addr: t.addr, len: t.len, size: t.size, burst: t.burst,
                          lock: t.lock, cache: t.cache, prot: t.prot, qos: t.qos, user: t.user};
        end else begin
          axi_req.ar_valid <= 1'b0;
          if (x_fill) axi_req.ar <= 'x;
        end
      end

      // AW
      if (aw_taken) begin
        txn_c t;
        t = aw_queue.pop_front();
        t.issued = cycle;
        wr_expect[t.id].push_back(t);
      end
      if (!axi_req.aw_valid || aw_taken) begin
        if (aw_queue.size() != 0 && !ep_reset && $urandom_range(99) < p_ax_valid) begin
          txn_c t;
          t = aw_queue[0];
          present(t);
          axi_req.aw_valid <= 1'b1;
          axi_req.aw <= '{id: t.id, addr: t.addr, len: t.len, size: t.size, burst: t.burst,
                          lock: t.lock, cache: t.cache, prot: t.prot, qos: t.qos, user: t.user};
        end else begin
          axi_req.aw_valid <= 1'b0;
          if (x_fill) axi_req.aw <= 'x;
        end
      end

      // W, in AW order
      if (w_taken) begin
        w_beat++;
        if (w_beat == int'(w_queue[0].len) + 1) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (!axi_req.w_valid || w_taken) begin
        if (w_queue.size() != 0 && !ep_reset && cycle >= w_queue[0].w_hold_until
            && $urandom_range(99) < p_w_valid) begin
          axi_req.w_valid <= 1'b1;
          axi_req.w.data <= x_fill ? x_lanes(w_queue[0].wdata[w_beat], w_queue[0].wstrb[w_beat])
              : w_queue[0].wdata[w_beat];
          axi_req.w.strb <= w_queue[0].wstrb[w_beat];
          axi_req.w.last <= w_beat == int'(w_queue[0].len);
        end else begin
          axi_req.w_valid <= 1'b0;
          if (x_fill) axi_req.w <= 'x;
        end
      end
      axi_req.r_ready <= $urandom_range(99) < p_r_ready;
      axi_req.b_ready <= $urandom_range(99) < p_b_ready;
    end
  end

  // RESPONSE CHECKS
  always @(posedge clk) begin
    if (rst_n && ep_reset && (axi_rsp.r_valid || axi_rsp.b_valid)) fail("response while the endpoint is in reset");
    if (rst_n && ep_reset && (axi_rsp.ar_ready || axi_rsp.aw_ready || axi_rsp.w_ready)) begin
      fail("request channel ready while the endpoint is in reset");
    end
    if (rst_n && !ep_reset) begin
      if (axi_rsp.r_valid && axi_req.r_ready) check_r(axi_rsp.r);
      if (axi_rsp.b_valid && axi_req.b_ready) check_b(axi_rsp.b);
    end
  end

  function automatic void finish_txn(txn_c t);
    t.completed = 1'b1;
    t.done_at = cycle;
    foreach (active[i]) begin
      if (active[i] == t) begin
        active.delete(i);
        break;
      end
    end
  endfunction

  function automatic bit resp_ok(txn_c t, logic [1:0] resp);
    if (resp == t.exp_resp) return 1'b1;
    return t.slverr_ok && resp == RespSlvErr;
  endfunction

  function automatic void check_r(ini128_r_t r);
    txn_c t;
    int lo;
    int hi;
    logic [AddrW-1:0] a;
    if (rd_expect[r.id].size() == 0) begin
      fail($sformatf("R beat for id %0d with no read outstanding", r.id));
      return;
    end
    t = rd_expect[r.id][0];
    if (!resp_ok(t, r.resp)) fail($sformatf("%s beat %0d resp %0d, expected %0d", t.text(), t.beats_seen,
                                          r.resp, t.exp_resp));
    if (t.beats_seen == 0) t.got_resp = r.resp;
    else if (r.resp == RespSlvErr) t.got_resp = RespSlvErr;
    if (t.dst == versioned_dst && (r.resp == RespOkay || r.resp == RespExOkay)) begin
      logic [15:0] diff;
      diff = r.data[15:0] - 16'(last_version[r.id]);
      if (version_seen[r.id] && diff[15]) begin
        fail($sformatf("%s beat %0d: data version %0d after version %0d on the same ID", t.text(), t.beats_seen,
                       r.data[15:0], last_version[r.id]));
      end
      last_version[r.id] = int'(r.data[15:0]);
      version_seen[r.id] = 1'b1;
      version_checks++;
    end else if (r.resp == RespOkay || r.resp == RespExOkay) begin
      t.lanes(t.beats_seen, lo, hi);
      a = t.beat_addr(t.beats_seen) & ~40'hF;
      for (int b = lo; b <= hi; b++) begin
        if (r.data[8*b+:8] !== ref_byte(a + AddrW'(b))) begin
          fail($sformatf("%s beat %0d byte %0d: %h, expected %h", t.text(), t.beats_seen, b,
                         r.data[8*b+:8], ref_byte(a + AddrW'(b))));
          break;
        end
      end
    end
    if (r.last != (t.beats_seen == int'(t.len))) begin
      fail($sformatf("%s beat %0d RLAST %0d", t.text(), t.beats_seen, r.last));
    end
    t.beats_seen++;
    if (r.last || t.beats_seen > int'(t.len)) begin
      void'(rd_expect[r.id].pop_front());
      finish_txn(t);
    end
  endfunction

  function automatic void check_b(ini128_b_t b);
    txn_c t;
    if (wr_expect[b.id].size() == 0) begin
      fail($sformatf("B for id %0d with no write outstanding", b.id));
      return;
    end
    t = wr_expect[b.id].pop_front();
    if (!resp_ok(t, b.resp)) fail($sformatf("%s B resp %0d, expected %0d", t.text(), b.resp, t.exp_resp));
    t.got_resp = b.resp;
    finish_txn(t);
  endfunction

  // FABRIC: REQUEST SIDE
  packet_c req_pkt;
  packet_c late_requests[$];
  packet_c req_path[NumTiles][2][$];
  longint  req_last_due[NumTiles][2];
  longint  credit_due[$];
  int      req_vc_used = 0;
  longint  req_hold_until = 0;  // the router's VC keeps its flits until then
  bit      req_dead_q = 1'b0;
  int      req_tails = 0;       // cut packets closed by the router
  bit      faulted[logic [SeqW+TileW-1:0]];  // pieces that met their one fault already

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // The router's local VC takes a flit only while the router is alive. It
  // keeps its flits through a kill and returns a credit for each, and a kill
  // closes an open packet with a poisoned tail in the spare slot of the VC.
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_ready <= 1'b0;
      inj_credit <= '0;
      req_vc_used = 0;
      req_dead_q = 1'b0;
      credit_due.delete();
    end else begin
      logic [1:0] credit;
      credit = '0;
      if (inj.ctrl.valid && inj_ready && !local_dead) take_flit(inj);
      if (credit_due.size() != 0 && credit_due[0] <= cycle && cycle >= req_hold_until) begin
        void'(credit_due.pop_front());
        credit[0] = 1'b1;
        req_vc_used--;
      end
      if (local_dead && !req_dead_q && req_pkt != null) begin
        req_vc_used++;
        req_tails++;
        if (req_vc_used > VcDepth + 1) fail("no slot left for the tail of a cut request packet");
        credit_due.push_back(cycle + longint'($urandom_range(4, 1)));
      end
      if (local_dead) req_pkt = null;
      req_dead_q = local_dead;
      inj_credit <= credit;
      inj_ready <= $urandom_range(99) < p_ready;
    end
  end

  function automatic void take_flit(flit_bus_t f);
    if (f.ctrl.vc != VcReq0) fail($sformatf("request flit on VC %0d", f.ctrl.vc));
    if (f.ctrl.poison || f.ctrl.unreachable) fail("request flit marked poisoned or unreachable");
    req_vc_used++;
    if (req_vc_used > VcDepth) fail("request VC overrun, credits not respected");
    credit_due.push_back(cycle + longint'($urandom_range(4, 1)));
    if (is_head(f.ctrl.ftype)) begin
      if (req_pkt != null) fail("head inside a packet");
      req_pkt = new();
      req_pkt.head = f.flit.payload;
      req_pkt.check = f.flit.check;
      req_pkt.alg = f.ctrl.alg;
      req_pkt.made = cycle;
      req_pkt.made_tick = tick;
      check_source_route(f);
      last_alg[req_pkt.head.dst] = f.ctrl.alg;
      if (first_head_cycle < 0) first_head_cycle = cycle;
    end else begin
      if (req_pkt == null) begin
        fail("data flit without a head");
        return;
      end
      if (f.ctrl.alg != req_pkt.alg) fail("data flit changes algorithm");
      req_pkt.data.push_back(f.flit.payload);
      req_pkt.strb.push_back(f.flit.check[15:0]);
      req_pkt.poison.push_back(1'b0);
      if (f.flit.check[31:16] != '0) fail("write data check field bits 31:16 set");
    end
    if (is_tail(f.ctrl.ftype)) begin
      request_copy(req_pkt);
      req_pkt = null;
    end
  endfunction

  // The head's routing fields against the routing model, with the registers of
  // one of the last cycles: the interface takes them one cycle late and a head
  // may wait in its output register
  dr_set_t dr_history[$];

  always @(posedge clk) begin
    dr_history.push_back(dr);
    if (dr_history.size() > 64) void'(dr_history.pop_front());
  end

  function automatic void check_source_route(flit_bus_t f);
    ref_step_t step;
    ref_dr_t   regs;
    head_t     h;
    bit        matched;
    h = f.flit.payload;
    matched = 1'b0;
    foreach (dr_history[k]) begin
      for (int d = 0; d < 4; d++) regs[d] = dr_history[k][d];
      step = route_step(x_of(int'(Tile)), y_of(int'(Tile)), regs, RefL, x_of(int'(h.dst)), y_of(int'(h.dst)),
                        ref_alg_e'(f.ctrl.alg), RefStateInit);
      if (!step.unreachable && int'(step.port) == int'(f.ctrl.out_port)) matched = 1'b1;
    end
    if (!matched) fail($sformatf("packet to %0d on alg %0d by port %0d, which no recent register set allows",
                                 h.dst, f.ctrl.alg, f.ctrl.out_port));
  endfunction

  // Window rows of an INCR or WRAP piece, and the row of its data flit j.
  // The flits of a WRAP piece start at the row of its address and go back to
  // the container's first row after its last.
  function automatic int piece_row_count(head_t h);
    logic [AddrW-1:0] step;
    logic [AddrW-1:0] total;
    logic [AddrW-1:0] last;
    step = AddrW'(1) << h.size;
    total = step * (AddrW'(h.len) + 1);
    if (h.burst == 2'b10) return (int'(total) + 15) / 16;
    last = (h.addr & ~(step - 1)) + total - 1;
    return int'(last[5:4]) - int'(h.addr[5:4]) + 1;
  endfunction

  function automatic int piece_row(head_t h, int j);
    int total;
    int base;
    int count;
    if (h.burst != 2'b10) return int'(h.addr[5:4]) + j;
    total = (int'(h.len) + 1) << h.size;
    count = piece_row_count(h);
    base = (int'(h.addr[5:0]) & ~(total - 1)) / 16;
    return base + (int'(h.addr[5:4]) - base + j) % count;
  endfunction

  // Header, layout and CRC of one request copy as injected
  function automatic void request_copy(packet_c p);
    head_t h;
    txn_c t;
    logic [SeqW+TileW-1:0] key;
    int rows;
    int step;
    logic [AddrW-1:0] first;
    logic [AddrW-1:0] last;
    bit found;
    h = p.head;
    copies_seen++;
    requests_taken++;
    if ($isunknown(p.check) || $isunknown(p.head) || p.crc_value() != p.check) begin
      fail($sformatf("request seq %0d to %0d (op %0d addr %h len %0d size %0d burst %0d, %0d data flits): CRC %h, model %h",
                     h.seq, h.dst, h.opcode, h.addr, h.len, h.size, h.burst, p.data.size(), p.check, p.crc_value()));
    end
    if (h.src != Tile || h.instance_id != 2'd2) fail("request source or instance wrong");
    if (h.opcode == OpSync) begin
      sync_copy(p);
      return;
    end
    if (h.opcode != OpRead && h.opcode != OpWrite) fail($sformatf("request opcode %0d", h.opcode));
    if (h.status != '0 || h.spare != '0 || h.copy_alg != AlgXy) fail("request status or spare bits set");
    if (h.size > 3'd4 || h.burst == 2'b11) fail("piece burst or size not legal");
    if (p.made_tick - h.send_tick > 16'd64) begin
      fail($sformatf("send tick %0d, head reached the router at tick %0d", h.send_tick, p.made_tick));
    end
    step = 1 << h.size;
    first = h.addr;
    if (h.burst == 2'b00) begin
      last = (h.addr & ~AddrW'(step - 1)) + AddrW'(step - 1);
      rows = int'(h.len) + 1;
      if (h.len > 8'd3) fail("FIXED piece over four beats");
    end else if (h.burst == 2'b10) begin
      last = AddrW'(step) * (AddrW'(h.len) + 1);
      first = h.addr & ~(last - 1);
      last = first + last - 1;
      rows = piece_row_count(h);
      if (!(h.len inside {8'd1, 8'd3, 8'd7, 8'd15}) || (h.addr & AddrW'(step - 1)) != '0) begin
        fail($sformatf("WRAP piece addr %h len %0d size %0d not legal", h.addr, h.len, h.size));
      end
      if ((first >> 6) != (last >> 6)) fail($sformatf("WRAP piece %h..%h over a 64-byte window", first, last));
    end else begin
      last = (h.addr & ~AddrW'(step - 1)) + AddrW'(step) * (AddrW'(h.len) + 1) - 1;
      rows = int'(last[5:4]) - int'(first[5:4]) + 1;
      if ((first >> 6) != (last >> 6)) fail($sformatf("piece %h..%h crosses a 64-byte window", first, last));
    end
    if (h.opcode == OpWrite && p.data.size() != rows) begin
      fail($sformatf("write piece with %0d data flits, %0d expected", p.data.size(), rows));
    end
    if (h.opcode == OpRead && p.data.size() != 0) fail("read request with data flits");

    // The piece belongs to one outstanding transaction of its ID
    t = find_txn(h.opcode == OpWrite, h.axi_id, first, last);
    found = t != null;
    if (found) begin
      if (h.critical != (t.user || ctrl.force_critical)) fail("critical bit wrong");
      if (h.qos != ctrl.qos_map[t.qos]) fail("QoS level wrong");
      if (h.lock && !t.lock) fail("lock set on a normal access");
      if (h.cache != t.cache || h.prot != t.prot) fail("cache or prot wrong");
      if (h.dst != t.dst) fail("destination wrong");
    end
    if (!found) begin
      foreach (active[i]) $display("  active: %s low %h high %h", active[i].text(), active[i].low_addr(),
                                   active[i].high_addr());
      fail($sformatf("piece %s addr %h len %0d id %0d seq %0d matches no transaction",
                     (h.opcode == OpWrite) ? "W" : "R", h.addr, h.len, h.axi_id, h.seq));
      return;
    end
    if (h.attempt) resends_seen++;
    t.copies++;
    t.tag = int'(h.tag);

    // First sends draw in sequence order, and never more than the cap past the confirmed number
    key = {h.dst, h.seq};
    // A head in the output register when the router died is lost, and its number with it
    if (dead_seen && h.seq != tb_next[h.dst] && !(tb_next[h.dst] - h.seq <= SeqW'(WindowDepth))) begin
      tb_next[h.dst] = h.seq;
    end
    if (h.seq == tb_next[h.dst]) begin
      logic [SeqW-1:0] ahead;
      if (h.attempt) fail($sformatf("seq %0d to %0d first seen on a resend", h.seq, h.dst));
      tb_next[h.dst] = h.seq + 1'b1;
      t.piece_heads.push_back(h);
      ahead = h.seq - tb_confirmed[h.dst];
      if (ahead >= SeqW'(Cap)) fail($sformatf("seq %0d to %0d drawn %0d past the confirmed %0d, cap %0d", h.seq,
                                              h.dst, ahead, tb_confirmed[h.dst], Cap));
      seq_owner[key] = t;
    end else begin
      logic [SeqW-1:0] behind;
      behind = tb_next[h.dst] - h.seq;
      if (behind[SeqW-1]) fail($sformatf("seq %0d to %0d ahead of the next one, %0d", h.seq, h.dst,
                                         tb_next[h.dst]));
    end
    route_request(p);
  endfunction

  // A sync: no data, one copy, and a base that passes no sequence number of a
  // one-piece transaction that has not run yet
  function automatic void sync_copy(packet_c p);
    head_t h;
    head_t z;
    logic [SeqW-1:0] ahead;
    h = p.head;
    z = h;
    z.dst = '0;
    z.src = '0;
    z.instance_id = '0;
    z.opcode = OpRead;
    z.seq = '0;
    z.send_tick = '0;
    syncs_seen++;
    if (z != '0) fail("sync with fields other than dst, src, instance, seq and tick set");
    if (p.data.size() != 0) fail("sync with data flits");
    // The interface sees an answer some cycles after the testbench hands it over
    begin
      bit capped = tb_next[h.dst] - tb_confirmed[h.dst] >= SeqW'(Cap);
      foreach (conf_before[h.dst][i]) begin
        if (cycle - conf_changed[h.dst][i] < 64 && tb_next[h.dst] - conf_before[h.dst][i] >= SeqW'(Cap)) begin
          capped = 1'b1;
        end
      end
      if (!capped) fail($sformatf("sync to %0d while only %0d are drawn past the confirmed number", h.dst,
                                  tb_next[h.dst] - tb_confirmed[h.dst]));
    end
    ahead = tb_next[h.dst] - h.seq;
    if (ahead[SeqW-1]) fail($sformatf("sync base %0d to %0d ahead of the next number %0d", h.seq, h.dst,
                                      tb_next[h.dst]));
    foreach (seq_owner[k]) begin
      logic [SeqW-1:0] behind;
      behind = h.seq - k[SeqW-1:0];
      if (tile_t'(k >> SeqW) == h.dst && behind != '0 && !behind[SeqW-1] && !seq_owner[k].completed
          && !seq_owner[k].abandoned && seq_owner[k].pieces() == 1 && !exec_count.exists(k)) begin
        fail($sformatf("sync base %0d to %0d passes seq %0d of %s, which has not run", h.seq, h.dst,
                       k[SeqW-1:0], seq_owner[k].text()));
      end
    end
    if (last_sync[h.dst] >= 0 && h.send_tick - last_sync_tick[h.dst] < TickW'(ctrl.timeout)) begin
      fail($sformatf("second sync to %0d after %0d ticks, within one lifetime", h.dst,
                     h.send_tick - last_sync_tick[h.dst]));
    end
    last_sync[h.dst] = cycle;
    last_sync_tick[h.dst] = h.send_tick;
    if (syncs_seen == 1) first_sync_alg = p.alg;
    if (int'(h.dst) == blackhole_dst) return;
    p.due = cycle + latency();
    if (hold_sync_cycles != 0) begin
      p.due = cycle + longint'(hold_sync_cycles);
      hold_sync_cycles = 0;
    end
    late_requests.push_back(p);
  endfunction

  // The directed rule that hits this copy, if any
  function automatic rule_c match_rule(bit response, int d, head_t h, alg_e alg);
    foreach (rules[i]) begin
      rule_c r = rules[i];
      if (!r.used && r.response == response && r.dst == d && r.seq == h.seq
          && (r.attempt < 0 || r.attempt == int'(h.attempt)) && (r.alg < 0 || r.alg == int'(alg))) begin
        if (r.skip > 0) begin
          r.skip--;
          continue;
        end
        r.used = 1'b1;
        return r;
      end
    end
    return null;
  endfunction

  function automatic txn_c find_txn(bit write, logic [IdW-1:0] id, logic [AddrW-1:0] first,
                                    logic [AddrW-1:0] last);
    foreach (active[i]) begin
      if (active[i].write == write && active[i].id == id && active[i].mapped && first >= active[i].low_addr()
          && last <= active[i].high_addr()) begin
        return active[i];
      end
    end
    foreach (abandoned[i]) begin
      if (abandoned[i].write == write && abandoned[i].id == id && abandoned[i].mapped
          && first >= abandoned[i].low_addr() && last <= abandoned[i].high_addr()) begin
        return abandoned[i];
      end
    end
    return null;
  endfunction

  // Fate of a request copy in the fabric
  function automatic void route_request(packet_c p);
    head_t h;
    logic [SeqW+TileW-1:0] key;
    rule_c r;
    h = p.head;
    key = {h.dst, h.seq};
    if (int'(h.dst) == blackhole_dst) return;
    r = match_rule(1'b0, int'(h.dst), h, p.alg);
    if (r != null) begin
      faulted[key] = 1'b1;
      case (r.action)
        RuleDrop: drops_done++;
        RuleUnreach: send_response(nack_for(p, NackUnreachable), p.alg, h.dst, cycle + latency());
        default: begin
          p.due = cycle + r.hold;
          late_requests.push_back(p);
        end
      endcase
      return;
    end
    if (!h.attempt && !faulted.exists(key) && $urandom_range(999) < p_drop_req) begin
      faulted[key] = 1'b1;
      drops_done++;
      return;
    end
    if (!h.attempt && !faulted.exists(key) && $urandom_range(999) < p_unreach) begin
      packet_c n;
      faulted[key] = 1'b1;
      n = nack_for(p, NackUnreachable);
      send_response(n, p.alg, h.dst, cycle + latency());
      return;
    end
    if (p.data.size() != 0 && !h.attempt && !faulted.exists(key) && $urandom_range(999) < p_poison_req) begin
      faulted[key] = 1'b1;
      p.poison[$urandom_range(p.data.size() - 1)] = 1'b1;
    end
    p.due = cycle + latency();
    if (p.due < req_last_due[h.dst][p.alg]) p.due = req_last_due[h.dst][p.alg];
    // A late copy leaves its path, so it does not hold up the ones behind it
    if (!faulted.exists(key) && $urandom_range(999) < p_late_req) begin
      faulted[key] = 1'b1;
      late_done++;
      p.due = cycle + longint'(ctrl.timeout) + 100;
      late_requests.push_back(p);
      return;
    end
    req_last_due[h.dst][p.alg] = p.due;
    req_path[h.dst][p.alg].push_back(p);
  endfunction

  // TARGETS
  class exec_c;
    packet_c request;
    longint  finish;
    logic [1:0] status;
    bit      reexec;
    bit      parked;
    logic [TickW-1:0] parked_tick;
    logic [127:0] rows[$];
  endclass

  class entry_c;
    logic [SeqW-1:0]  seq;
    bit               write;
    exec_c            pending;  // execution whose slave response is still owed
    logic [1:0]       cached;
  endclass

  logic [SeqW-1:0] expected[NumTiles];
  entry_c          window[NumTiles][WindowDepth];
  exec_c           execs[$];
  int              expired_at_target;
  int              stale_at_target;
  int              refusals;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < NumTiles; d++) begin
        expected[d] = '0;
        for (int i = 0; i < WindowDepth; i++) window[d][i] = null;
      end
    end else begin
      for (int d = 0; d < NumTiles; d++) begin
        for (int a = 0; a < 2; a++) begin
          while (req_path[d][a].size() != 0 && req_path[d][a][0].due <= cycle) begin
            target_receive(d, req_path[d][a].pop_front());
          end
        end
      end
      for (int i = 0; i < late_requests.size(); i++) begin
        if (late_requests[i].due <= cycle) begin
          target_receive(int'(late_requests[i].head.dst), late_requests[i]);
          late_requests.delete(i);
          i--;
        end
      end
      for (int i = 0; i < late_responses.size(); i++) begin
        if (late_responses[i].due <= cycle) begin
          rsp_path[late_responses[i].head.src][late_responses[i].alg].push_back(late_responses[i]);
          late_responses.delete(i);
          i--;
        end
      end
      for (int i = 0; i < execs.size(); i++) begin
        if (execs[i].finish <= cycle) begin
          complete_exec(execs[i]);
          execs.delete(i);
          i--;
        end
      end
    end
  end

  function automatic packet_c nack_for(packet_c p, nack_e reason);
    packet_c n = new();
    n.head = p.head;
    n.head.src = p.head.dst;
    n.head.dst = p.head.src;
    n.head.opcode = OpNack;
    n.head.status = reason;
    n.head.attempt = 1'b0;
    n.head.base_offset = '0;
    n.head.copy_alg = p.alg;
    nacks_sent[reason]++;
    return n;
  endfunction

  function automatic void target_receive(int d, packet_c p);
    head_t h;
    logic [SeqW-1:0] diff;
    logic [SeqW-1:0] base;
    logic [SeqW-1:0] back;
    int idx;
    h = p.head;
    if (p.crc_value() != p.check) return;
    if (tick - h.send_tick >= TickW'(ctrl.timeout)) begin
      expired_at_target++;
      return;
    end
    if (h.opcode == OpSync) begin
      target_sync(d, p);
      return;
    end

    // Apply the base, then classify
    base = h.seq - SeqW'(h.base_offset);
    diff = base - expected[d];
    if (!diff[SeqW-1] && diff != 0) expected[d] = base;
    diff = h.seq - expected[d];
    idx = int'(h.seq[BaseW-1:0]);
    if (exec_trace || $test$plusargs("trace_target")) $display("%0d: target %0d seq %0d alg %0d att %0d expected %0d", cycle, d, h.seq, p.alg,
                             h.attempt, expected[d]);

    if (diff == 0) begin
      if (p.any_poison()) begin
        send_response(nack_for(p, NackLost), p.alg, d, cycle + latency());
        return;
      end
      expected[d] = expected[d] + 1'b1;
      execute(d, p, 1'b0);
      return;
    end
    if (!diff[SeqW-1]) begin
      send_response(nack_for(p, NackEarly), p.alg, d, cycle + latency());
      return;
    end
    back = expected[d] - h.seq;
    if (back > SeqW'(WindowDepth)) begin
      stale_at_target++;
      return;
    end
    if (window[d][idx] == null || window[d][idx].seq != h.seq) begin
      // A read copy left behind by a repeat may get here, a write copy never
      if (h.opcode == OpWrite) fail($sformatf("write copy of seq %0d to %0d hits a window entry that never ran",
                                              h.seq, d));
      else unexecuted_reads++;
      return;
    end
    if (!h.attempt) return;
    if (window[d][idx].pending != null) begin
      window[d][idx].pending.parked = 1'b1;
      window[d][idx].pending.parked_tick = h.send_tick;
      parked++;
      if ($test$plusargs("trace_target")) $display("%0d: parked seq %0d at %0d", cycle, h.seq, d);
      return;
    end
    if (window[d][idx].write) begin
      packet_c r = response_for(p, window[d][idx].cached, 1'b0);
      cache_answers++;
      if ($test$plusargs("trace_target")) $display("%0d: cache answer seq %0d to %0d", cycle, h.seq, d);
      send_both(r, d, cycle + latency());
      return;
    end
    if (Cfg.tgt_non_idempotent[d]) begin
      txn_c owner;
      owner = find_txn(1'b0, h.axi_id, h.addr, h.addr);
      if (owner != null) owner.slverr_ok = 1'b1;
      refusals++;
      send_response(response_for(p, RespSlvErr, 1'b0), p.alg, d, cycle + latency());
      return;
    end
    reexecutions++;
    execute(d, p, 1'b1);
  endfunction

  // A sync applies its base like a request, runs nothing and is acknowledged
  function automatic void target_sync(int d, packet_c p);
    packet_c a;
    logic [SeqW-1:0] diff;
    diff = p.head.seq - expected[d];
    if (diff != '0 && !diff[SeqW-1]) begin
      expected[d] = p.head.seq;
      syncs_moved++;
    end else if (diff != '0) begin
      syncs_behind++;
    end
    if ($test$plusargs("trace_target")) $display("%0d: sync base %0d at %0d, expected %0d", cycle, p.head.seq, d,
                                                 expected[d]);
    a = new();
    a.head = '0;
    a.head.src = tile_t'(d);
    a.head.dst = p.head.src;
    a.head.instance_id = p.head.instance_id;
    a.head.opcode = OpSyncAck;
    a.head.seq = p.head.seq;
    a.head.send_tick = p.head.send_tick;
    a.head.copy_alg = p.alg;
    send_response(a, p.alg, d, cycle + latency());
  endfunction

  function automatic void execute(int d, packet_c p, bit reexec);
    head_t h;
    exec_c e;
    logic [SeqW+TileW-1:0] key;
    int step;
    int idx;
    txn_c owner;
    h = p.head;
    key = {tile_t'(d), h.seq};
    exec_count[key] = exec_count.exists(key) ? exec_count[key] + 1 : 1;
    if (h.opcode == OpWrite && exec_count[key] > 1) fail($sformatf("write seq %0d to %0d ran twice", h.seq, d));
    executions++;
    step = 1 << h.size;

    // Account the beats to the transaction once per sequence number
    if (exec_count[key] == 1) begin
      owner = find_txn(h.opcode == OpWrite, h.axi_id, h.addr, h.addr);
      if (owner != null) owner.exec_beats += int'(h.len) + 1;
    end

    e = new();
    e.request = p;
    e.finish = cycle + longint'($urandom_range(svc_max));
    if (!exec_count.exists(key) || exec_count[key] == 1) begin
      if ($urandom_range(999) < p_slow_svc) e.finish = cycle + longint'(ctrl.timeout) + 50;
    end
    e.status = h.lock ? RespExOkay : RespOkay;
    e.reexec = reexec;
    if (h.opcode == OpWrite) begin
      foreach (p.data[j]) begin
        logic [AddrW-1:0] a;
        int row;
        row = (h.burst == 2'b00) ? 0 : piece_row(h, j);
        a = (h.burst == 2'b00) ? (h.addr & ~40'hF) : ((h.addr & ~40'h3F) + AddrW'(16 * row));
        for (int b = 0; b < 16; b++) begin
          if (p.strb[j][b]) begin
            tgt_mem[a+AddrW'(b)] = p.data[j][8*b+:8];
            tgt_written[a+AddrW'(b)] = 1'b1;
          end
        end
      end
    end else begin
      int rows;
      rows = (h.burst == 2'b00) ? int'(h.len) + 1 : piece_row_count(h);
      for (int j = 0; j < rows; j++) begin
        logic [127:0] row_data;
        logic [AddrW-1:0] a;
        a = (h.burst == 2'b00) ? (h.addr & ~40'hF) : ((h.addr & ~40'h3F) + AddrW'(16 * piece_row(h, j)));
        for (int b = 0; b < 16; b++) row_data[8*b+:8] = tgt_byte(a + AddrW'(b));
        if (d == versioned_dst) row_data = {112'h0, 16'(cycle >> 3)};
        e.rows.push_back(row_data);
      end
    end
    idx = int'(h.seq[BaseW-1:0]);
    window[d][idx] = new();
    window[d][idx].seq = h.seq;
    window[d][idx].write = h.opcode == OpWrite;
    window[d][idx].pending = e;
    execs.push_back(e);
  endfunction

  function automatic packet_c response_for(packet_c p, logic [1:0] status, bit reexec);
    packet_c r = new();
    r.head = p.head;
    r.head.src = p.head.dst;
    r.head.dst = p.head.src;
    r.head.opcode = (p.head.opcode == OpWrite) ? OpWriteRsp : OpReadRsp;
    r.head.status = status;
    r.head.attempt = reexec;
    r.head.base_offset = '0;
    r.head.copy_alg = p.alg;
    return r;
  endfunction

  function automatic void complete_exec(exec_c e);
    packet_c r;
    head_t h;
    int d;
    int idx;
    h = e.request.head;
    d = int'(h.dst);
    idx = int'(h.seq[BaseW-1:0]);
    r = response_for(e.request, e.status, e.reexec);
    if ($test$plusargs("trace_target")) $display("%0d: response seq %0d from %0d tick %0d reexec %0d", cycle, h.seq, d,
                                                 h.send_tick, e.reexec);
    if (h.opcode == OpRead) r.data = e.rows;
    if (h.critical) send_both(r, d, cycle + latency());
    else send_response(r, e.request.alg, d, cycle + latency());
    if (e.parked) begin
      packet_c q = r.copy();
      q.head.send_tick = e.parked_tick;
      send_both(q, d, cycle + latency());
    end
    if (window[d][idx] != null && window[d][idx].pending == e) begin
      window[d][idx].pending = null;
      window[d][idx].cached = e.status;
    end
  endfunction

  // FABRIC: RESPONSE SIDE
  packet_c rsp_path[NumTiles][2][$];
  packet_c late_responses[$];
  longint  rsp_last_due[NumTiles][2];
  int      rsp_held = 0;

  // Non-critical answers go back on the other algorithm, through the request's corner
  function automatic void send_response(packet_c r, alg_e request_alg, int d, longint due);
    alg_e alg;
    alg = (request_alg == AlgXy) ? AlgYx : AlgXy;
    queue_response(r, alg, d, due);
  endfunction

  function automatic void send_both(packet_c r, int d, longint due);
    queue_response(r.copy(), AlgXy, d, due);
    queue_response(r.copy(), AlgYx, d, due);
  endfunction

  function automatic void queue_response(packet_c r, alg_e alg, int d, longint due);
    logic [SeqW+TileW-1:0] key;
    rule_c rule;
    r.alg = alg;
    key = {tile_t'(d), r.head.seq};
    if (d == blackhole_dst) return;
    rule = (r.head.opcode == OpReadRsp || r.head.opcode == OpWriteRsp) ? match_rule(1'b1, d, r.head, alg) : null;
    if (rule != null) begin
      faulted[key] = 1'b1;
      if (rule.action != RuleHold) begin
        drops_done++;
        return;
      end
      r.seal();
      r.due = cycle + rule.hold;
      late_responses.push_back(r);
      return;
    end
    if (d == drop_rsp_dst && r.head.opcode != OpNack) begin
      drop_rsp_dst = -1;
      faulted[key] = 1'b1;
      drops_done++;
      return;
    end
    if (d == hold_rsp_dst && rsp_held < hold_rsp_count && r.head.opcode != OpNack) begin
      rsp_held++;
      due += hold_rsp_cycles;
    end
    if (r.head.opcode != OpNack && !faulted.exists(key) && $urandom_range(999) < p_drop_rsp) begin
      faulted[key] = 1'b1;
      drops_done++;
      return;
    end
    r.seal();
    if (r.head.opcode != OpNack && !faulted.exists(key) && $urandom_range(999) < p_corrupt_rsp) begin
      faulted[key] = 1'b1;
      if (r.data.size() != 0) r.data[$urandom_range(r.data.size() - 1)][$urandom_range(127)] ^= 1'b1;
      else r.head.addr[0] ^= 1'b1;
    end
    r.due = due;
    if (r.due < rsp_last_due[d][alg]) r.due = rsp_last_due[d][alg];
    if (r.head.opcode != OpNack && !faulted.exists(key) && $urandom_range(999) < p_late_rsp) begin
      faulted[key] = 1'b1;
      late_done++;
      r.due = cycle + longint'(ctrl.timeout) + 100;
      late_responses.push_back(r);
      return;
    end
    rsp_last_due[d][alg] = r.due;
    rsp_path[d][alg].push_back(r);
    if ($test$plusargs("trace_target")) $display("%0d: queued seq %0d from %0d alg %0d due %0d", cycle, r.head.seq, d,
                                                 alg, r.due);
  endfunction

  // What an answer handed to the NI confirms. Every answer with a good CRC
  // counts, young or not, so the testbench never confirms less than the NI.
  function automatic void note_answer(packet_c p);
    head_t h;
    logic [SeqW-1:0] value;
    logic [SeqW-1:0] ahead_new;
    logic [SeqW-1:0] ahead_old;
    bit confirms;
    h = p.head;
    if (p.crc_value() != p.check || h.dst != Tile) return;
    if (seq_owner.exists({h.src, h.seq}) && seq_owner[{h.src, h.seq}].abandoned) last_old_answer = cycle;
    confirms = 1'b1;
    value = h.seq;
    case (h.opcode)
      OpReadRsp, OpWriteRsp: value = h.seq + 1'b1;
      OpNack: confirms = h.status == NackLost;
      OpSyncAck: sync_acks++;
      default: confirms = 1'b0;
    endcase
    if (!confirms) return;
    ahead_new = tb_next[h.src] - value;
    ahead_old = tb_next[h.src] - tb_confirmed[h.src];
    if (ahead_new < ahead_old) begin
      conf_before[h.src].push_back(tb_confirmed[h.src]);
      conf_changed[h.src].push_back(cycle);
      if (conf_before[h.src].size() > 16) begin
        void'(conf_before[h.src].pop_front());
        void'(conf_changed[h.src].pop_front());
      end
      tb_confirmed[h.src] = value;
    end
  endfunction

  // Ejection: responses of one path stay on one VC, the two VCs interleave flit by flit.
  // A dead router sends nothing and drops the rest of a packet it was sending,
  // and it counts the credits that come back meanwhile.
  packet_c lane_pkt[2];
  int      lane_pos[2];
  int      ej_credits[2];
  int      rsp_cut = 0;  // packets cut after their head
  int      rr_path = 0;
  int      ready[$];
  flit_bus_t f;

  always @(posedge clk) begin
    if (!rst_n) begin
      ej <= '0;
      ej_credits[0] = VcDepth;
      ej_credits[1] = VcDepth;
      lane_pkt[0] = null;
      lane_pkt[1] = null;
    end else begin
      ready.delete();
      for (int v = 0; v < 2; v++) begin
        if (local_dead && lane_pkt[v] != null && lane_pos[v] > 0) begin
          rsp_cut++;
          lane_pkt[v] = null;
        end
        if (ej_credit[v]) ej_credits[v]++;
        if (ej_credits[v] > VcDepth) fail("NI returned more response credits than it had");
      end
      for (int v = 0; v < 2; v++) begin
        if (lane_pkt[v] == null) begin
          for (int k = 0; k < NumTiles; k++) begin
            int d;
            d = (rr_path + k) % NumTiles;
            if (rsp_path[d][v].size() != 0 && rsp_path[d][v][0].due <= cycle) begin
              lane_pkt[v] = rsp_path[d][v].pop_front();
              lane_pos[v] = 0;
              rr_path = d + 1;
              break;
            end
          end
        end
        if (lane_pkt[v] != null && ej_credits[v] > 0) ready.push_back(v);
      end
      f = '0;
      if (!local_dead && $urandom_range(99) < p_noise) begin
        f.ctrl.valid = 1'b1;
        f.ctrl.vc = VcReq0;
        f.ctrl.ftype = FlitHeadTail;
        f.flit.payload = {$urandom, $urandom, $urandom, $urandom};
      end else if (!local_dead && ready.size() != 0) begin
        int v;
        packet_c p;
        v = ready[$urandom_range(ready.size() - 1)];
        p = lane_pkt[v];
        f.ctrl.valid = 1'b1;
        f.ctrl.vc = (v == 0) ? VcRsp0 : VcRsp1;
        f.ctrl.alg = p.alg;
        if (lane_pos[v] == 0) begin
          note_answer(p);
          f.flit.payload = p.head;
          f.flit.check = p.check;
          f.ctrl.ftype = (p.data.size() == 0) ? FlitHeadTail : FlitHead;
        end else begin
          f.flit.payload = p.data[lane_pos[v]-1];
          f.ctrl.ftype = (lane_pos[v] == p.data.size()) ? FlitTail : FlitBody;
        end
        ej_credits[v]--;
        lane_pos[v]++;
        if (lane_pos[v] > p.data.size()) lane_pkt[v] = null;
      end
      ej <= f;
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace_release") && rst_n) begin
      if (dut.u_reorder.u_release.rd_load) $display("%0d load id %0d slot %0d cont %0d info last %0d beats %0d", cycle,
          dut.u_reorder.u_release.rd_load_id, dut.u_reorder.u_release.rd_load_slot, dut.u_reorder.u_release.rd_cont,
          dut.u_reorder.u_release.info_q[dut.u_reorder.u_release.rd_load_slot].last,
          dut.u_reorder.u_release.info_q[dut.u_reorder.u_release.rd_load_slot].beats_m1);
      if (dut.u_reorder.u_release.rd_piece_end) $display("%0d end id %0d slot %0d", cycle, dut.u_reorder.u_release.rd_id_q, dut.u_reorder.u_release.rd_slot_q);
      if (dut.u_reorder.rd_append_i) $display("%0d append id %0d slot %0d last %0d", cycle, dut.u_reorder.rd_append_info_i.axi_id, dut.u_reorder.rd_append_slot_i, dut.u_reorder.rd_append_info_i.last);
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace_slots") && rst_n) begin
      if (dut.send_valid) $display("%0d SEND slot %0d seq %0d dst %0d plan %b att %0d fresh %0d early %0d floor %0d",
          cycle, dut.send.slot, dut.send.seq, dut.u_inject.pkt_piece.dst, dut.send.plan, dut.send.attempt,
          dut.send.fresh, dut.send.early, dut.send.floor);
      if (dut.rsp_valid) $display("%0d RSP tag %0d seq %0d src %0d op %0d st %0d att %0d alg %0d tick %0d accept %0d",
          cycle, dut.rsp.head.tag, dut.rsp.head.seq, dut.rsp.head.src, dut.rsp.head.opcode, dut.rsp.head.status,
          dut.rsp.head.attempt, dut.rsp.copy_alg, dut.rsp.head.send_tick, dut.rsp_accept);
      if (dut.u_slots.timeout_fire) $display("%0d TIMEOUT slot %0d", cycle, dut.u_slots.expired_slot_q);
      if (dut.noroute_valid) $display("%0d NOROUTE slot %0d", cycle, dut.noroute_slot);
      for (int k = 0; k < 32; k++) begin
        if (dut.u_slots.slot_q[k].state != dut.u_slots.slot_d[k].state || dut.u_slots.slot_q[k].copy != dut.u_slots.slot_d[k].copy
            || dut.u_slots.slot_q[k].resend != dut.u_slots.slot_d[k].resend)
          $display("%0d   slot %0d state %0d->%0d copy %b->%b failed %0d resend %0d repeat %0d resp %0d", cycle, k,
            dut.u_slots.slot_q[k].state, dut.u_slots.slot_d[k].state, dut.u_slots.slot_q[k].copy, dut.u_slots.slot_d[k].copy,
            dut.u_slots.slot_d[k].failed, dut.u_slots.slot_d[k].resend, dut.u_slots.slot_d[k].repeat_rd, dut.u_slots.slot_d[k].resp);
      end
    end
  end

  // EVENTS
  always @(posedge clk) begin
    if (rst_n) begin
      ev_timeout += int'(events.timeout);
      ev_resend += int'(events.resend);
      ev_slverr += int'(events.slverr) + int'(events.slverr_more);
      if (events.slverr && int'(events.slverr_more) + 1 > slverr_most) slverr_most = int'(events.slverr_more) + 1;
      if (!events.slverr && events.slverr_more != '0) fail("SLVERR count without its flag");
      if (events.slverr) slverr_addr[events.addr] = 1'b1;
      if (events.timeout) timeout_reports.push_back('{cycle, events.seq, events.addr});
      if (events.slverr) slverr_reports.push_back('{cycle, events.seq, events.addr});
      if (!record_valid) begin
        int code;
        code = events.timeout ? 0 : events.slverr ? 2 : events.crc_drop ? 5 : events.stale_drop ? 6
            : events.unreachable ? 8 : events.non_idempotent ? 9 : -1;
        if (code >= 0) begin
          record_valid = 1'b1;
          record_code = code;
          record_seq = events.seq;
          record_addr = events.addr;
        end
      end
      ev_decerr += int'(events.decerr);
      ev_nack += int'(events.nack);
      ev_crc += int'(events.crc_drop);
      ev_stale += int'(events.stale_drop);
      ev_dup += int'(events.dup_drop);
      ev_unreach += int'(events.unreachable);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL %s: watchdog at cycle %0d, %0d reads and %0d writes queued", test_name, cycle,
             ar_queue.size(), aw_queue.size());
    end
  end

  // SEQUENCES
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int outstanding();
    int n = ar_queue.size() + aw_queue.size() + active.size();
    return n;
  endfunction

  // Pieces sent a first time, by kind
  task automatic count_first_sends(output int reads, output int writes);
    reads = 0;
    writes = 0;
    foreach (seq_owner[k]) begin
      if (seq_owner[k].write) writes++;
      else reads++;
    end
  endtask

  task automatic drain(int limit = 200_000);
    longint start = cycle;
    while (outstanding() != 0 && cycle - start < limit) @(posedge clk);
    if (outstanding() != 0) begin
      foreach (active[i]) $display("still outstanding: %s", active[i].text());
      fail($sformatf("%0d transactions never completed", outstanding()));
    end
  endtask

  task automatic random_traffic(int count, int window_size);
    for (int i = 0; i < count; i++) begin
      while (outstanding() >= window_size) @(posedge clk);
      issue(make_txn($urandom_range(99) < mix.p_write));
      if ($urandom_range(3) == 0) @(posedge clk);
    end
  endtask

  // Reads back every completed write range with a new burst of its own
  task automatic read_back();
    txn_c writes[$];
    foreach (all_txns[i]) begin
      if (all_txns[i].write && all_txns[i].mapped && all_txns[i].completed && all_txns[i].got_resp != RespSlvErr
          && int'(all_txns[i].dst) != blackhole_dst) begin
        writes.push_back(all_txns[i]);
      end
    end
    foreach (writes[i]) begin
      txn_c w = writes[i];
      txn_c t = new();
      t.serial = serial++;
      t.write = 1'b0;
      t.id = IdW'($urandom_range(mix.id_count - 1));
      t.addr = w.addr;
      t.len = w.len;
      t.size = w.size;
      t.burst = w.burst;
      t.lock = 1'b0;
      t.cache = w.cache;
      t.prot = w.prot;
      t.qos = w.qos;
      t.user = w.user;
      t.mapped = 1'b1;
      t.dst = w.dst;
      t.exp_resp = RespOkay;
      while (outstanding() >= 24) @(posedge clk);
      issue(t);
    end
    drain();
  endtask

  function automatic void final_checks();
    // Every byte the targets wrote is the byte the master wrote there. A write
    // that ended badly may have run some of its pieces only, and a FIXED one
    // then leaves an earlier beat's byte.
    foreach (tgt_written[a]) begin
      bit partial = 1'b0;
      foreach (all_txns[i]) begin
        if (all_txns[i].write && a >= all_txns[i].low_addr() && a <= all_txns[i].high_addr()
            && (all_txns[i].got_resp == RespSlvErr || all_txns[i].abandoned)) partial = 1'b1;
      end
      if (!ref_mem.exists(a)) fail($sformatf("target wrote %h, which no strobe enabled", a));
      else if (ref_mem[a] != tgt_mem[a] && !partial) begin
        foreach (all_txns[i]) begin
          if (all_txns[i].write && a >= all_txns[i].low_addr() && a <= all_txns[i].high_addr()) begin
            $display("  written by %s abandoned %0d resp %0d", all_txns[i].text(), all_txns[i].abandoned,
                     all_txns[i].got_resp);
          end
        end
        fail($sformatf("target byte %h is %h, expected %h", a, tgt_mem[a], ref_mem[a]));
      end
    end
    foreach (ref_mem[a]) begin
      bit ended_bad = 1'b0;
      if (!tgt_written.exists(a)) begin
        foreach (all_txns[i]) begin
          if (all_txns[i].write && a >= all_txns[i].low_addr() && a <= all_txns[i].high_addr()
              && (all_txns[i].got_resp == RespSlvErr || all_txns[i].abandoned)) ended_bad = 1'b1;
        end
        if (!ended_bad) fail($sformatf("byte %h was never written", a));
      end
    end
    // Every transaction that ended well ran exactly its beats
    foreach (all_txns[i]) begin
      txn_c t = all_txns[i];
      if (t.abandoned) continue;
      if (!t.completed) fail($sformatf("%s never completed", t.text()));
      else if (t.mapped && t.got_resp != RespSlvErr && t.exec_beats != int'(t.len) + 1) begin
        fail($sformatf("%s ran %0d beats at its target", t.text(), t.exec_beats));
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      if (rd_expect[i].size() != 0 || wr_expect[i].size() != 0) fail("responses missing at the end");
    end
  endfunction

  function automatic void report();
    $display("%s: %0d transactions, %0d request copies, %0d executions, %0d re-executions, %0d resends seen",
             test_name, all_txns.size(), copies_seen, executions, reexecutions, resends_seen);
    $display("  events: timeout %0d resend %0d slverr %0d decerr %0d nack %0d crc %0d stale %0d dup %0d unreach %0d",
             ev_timeout, ev_resend, ev_slverr, ev_decerr, ev_nack, ev_crc, ev_stale, ev_dup, ev_unreach);
    $display("  NACKs sent: lost %0d unreachable %0d early %0d, parked %0d, cache answers %0d, drops %0d",
             nacks_sent[NackLost], nacks_sent[NackUnreachable], nacks_sent[NackEarly], parked, cache_answers,
             drops_done);
    $display("  late copies %0d, expired at targets %0d, version checks %0d", late_done, expired_at_target,
             version_checks);
    $display("  syncs %0d (moved expected %0d, behind %0d), acknowledges %0d, stale at targets %0d",
             syncs_seen, syncs_moved, syncs_behind, sync_acks, stale_at_target);
  endfunction

  function automatic void expect_clean();
    if (ev_timeout + ev_resend + ev_slverr + ev_nack + ev_crc + ev_stale + ev_dup + ev_unreach != 0) begin
      fail("recovery events in a fault-free run");
    end
    if (nacks_sent[NackEarly] + nacks_sent[NackLost] != 0) fail("NACKs in a fault-free run");
  endfunction

  `include "tb_ini_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "ini_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    first_head_cycle = -1;
    ep_reset = 1'b0;
    local_dead = 1'b0;
    restore = 1'b0;
    for (int t = 0; t < NumTiles; t++) begin
      write_ptr[t] = '0;
      read_ptr[t] = 40'(ReadArea);
      tb_next[t] = '0;
      tb_confirmed[t] = '0;
      last_sync[t] = -1;
    end
    for (int d = 0; d < 4; d++) dr[d] = edge_distance(tile_coord(Tile), port_e'(d));
    err_offset = '0;
    ctrl = '0;
    ctrl.timeout = TimeoutW'(600);
    for (int q = 0; q < AxQosLevels; q++) ctrl.qos_map[q] = QosW'(q / 4);
    ctrl.bucket_rate = 8'd255;
    ctrl.bucket_depth = 8'd255;
    ctrl.rd_limit = 6'd63;
    ctrl.wr_limit = 6'd63;
    mix = '{p_write: 50, p_unmapped: 3, p_critical: 0, p_exclusive: 5, max_len: 15, id_count: 4,
            dst_mask: 16'hFFFF, strobe_mode: 0};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    run_test();
    final_checks();
    report();
    if (errors == 0) $display("PASS tb_ini_ni %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
