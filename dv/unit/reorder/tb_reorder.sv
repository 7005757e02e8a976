// Reorder and merge unit against a slot-table model: staging, CRC check, first good copy, ID order.
module tb_reorder;
  import tmw_pkg::*;
  import tmw_axi_pkg::*;
  import tmw_ini_pkg::*;
  import tb_ini_pkg::*;

  localparam tile_t  Tile = 6;
  localparam int     NumIds = 1 << IdW;
  localparam longint WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT
  logic                     flush;
  logic                     local_dead;
  flit_bus_t                ej;
  logic [1:0]               ej_credit;
  logic                     rsp_valid;
  rsp_offer_t               rsp;
  logic                     rsp_accept;
  logic [RowW-1:0]          rsp_first_row;
  logic [NumSlots-1:0]      done;
  logic [NumSlots-1:0][1:0] resp;
  logic                     rd_append;
  logic [SlotW-1:0]         rd_append_slot;
  release_info_t            rd_append_info;
  logic                     wr_append;
  logic [SlotW-1:0]         wr_append_slot;
  release_info_t            wr_append_info;
  logic                     rd_release;
  logic [SlotW-1:0]         rd_release_slot;
  logic                     wr_release;
  logic [SlotW-1:0]         wr_release_slot;
  ini128_r_t                r;
  logic                     r_valid;
  logic                     r_ready;
  ini128_b_t                b;
  logic                     b_valid;
  logic                     b_ready;
  logic                     crc_drop;
  logic                     ejected_drop;

  tmw_reorder #(
    .Tile(Tile)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .instance_id_i    (2'd1),
    .tick_i           ('0),
    .timeout_i        ('1),
    .flush_i          (flush),
    .local_dead_i     (local_dead),
    .ej_i             (ej),
    .ej_credit_o      (ej_credit),
    .rsp_valid_o      (rsp_valid),
    .rsp_o            (rsp),
    .rsp_accept_i     (rsp_accept),
    .rsp_first_row_i  (rsp_first_row),
    .rsp_row_mask_i   ('1),
    .done_i           (done),
    .resp_i           (resp),
    .rd_offer_i       (rd_append),
    .rd_append_i      (rd_append),
    .rd_append_slot_i (rd_append_slot),
    .rd_append_info_i (rd_append_info),
    .wr_append_i      (wr_append),
    .wr_append_slot_i (wr_append_slot),
    .wr_append_info_i (wr_append_info),
    .sender_busy_i    (1'b0),
    .sender_slot_i    ('0),
    .rd_release_o     (rd_release),
    .rd_release_slot_o(rd_release_slot),
    .wr_release_o     (wr_release),
    .wr_release_slot_o(wr_release_slot),
    .r_o              (r),
    .r_valid_o        (r_valid),
    .r_ready_i        (r_ready),
    .b_o              (b),
    .b_valid_o        (b_valid),
    .b_ready_i        (b_ready),
    .crc_drop_o       (crc_drop),
    .ejected_drop_o   (ejected_drop)
  );

  // SLOT TABLE MODEL
  typedef enum int {
    Free,
    Waiting,
    Done
  } slot_state_e;

  typedef struct {
    slot_state_e      state;
    bit               write;
    logic [SeqW-1:0]  seq;
    logic [1:0]       status;
    int               first_row;
    int               rows;
    logic [127:0]     data[4];  // rows of the answer at their window positions
    int               burst;
  } slot_t;

  // One AXI burst as the release must show it
  // Each piece keeps a copy of its slot, because the slot is freed and used
  // again before its last beats reach the R channel
  class piece_c;
    int             slot;
    release_info_t  info;
    logic [1:0]     status;
    logic [127:0]   data[4];
  endclass

  class burst_c;
    int             serial;
    bit             write;
    logic [IdW-1:0] id;
    piece_c         pieces[$];
    int             beats_seen;
    int             beats_total;
    logic [1:0]     worst;
  endclass

  string  test_name;
  int     seed;
  int     errors = 0;
  longint cycle = 0;
  slot_t  slots[NumSlots];
  int     free_slots[$];
  burst_c rd_bursts[NumIds][$];
  burst_c wr_bursts[NumIds][$];
  int     serial = 0;
  int     p_corrupt = 0;
  int     p_dup = 0;
  int     p_ready = 80;
  int     released = 0;
  int     accepted = 0;
  int     crc_drops = 0;
  int     copies_sent = 0;
  int     p_bad = 0;
  int     p_lost = 0;
  int     lost_sent = 0;
  int     kills = 0;
  int     cuts = 0;
  int     p_rest = 0;     // percent of cut copies whose rest arrives after the revival
  int     rest_sent = 0;  // flits of such rests
  bit     traffic_done = 1'b0;
  int     bad_sent[3] = '{default: 0};
  bit     good_sent[NumSlots];  // the head of the slot's good copy has been driven
  logic [SeqW-1:0] next_seq = '0;

  function automatic void fail(string text);
    errors++;
    $error("%0d: %s", cycle, text);
  endfunction

  // The model takes the first copy whose tag, sequence number and kind match
  // a waiting slot, as the slot table does
  always_comb begin
    rsp_accept = 1'b0;
    rsp_first_row = '0;
    if (rsp_valid) begin
      rsp_first_row = RowW'(slots[rsp.head.tag].first_row);
      rsp_accept = slots[rsp.head.tag].state == Waiting && slots[rsp.head.tag].seq == rsp.head.seq
          && rsp.head.opcode == (slots[rsp.head.tag].write ? OpWriteRsp : OpReadRsp)
          && rsp.data_flits == RowCountW'(slots[rsp.head.tag].write ? 0 : slots[rsp.head.tag].rows);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      done[s] = slots[s].state == Done;
      resp[s] = slots[s].status;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_accept) begin
        slots[rsp.head.tag].state <= Done;
        accepted++;
        if (!good_sent[rsp.head.tag]) fail($sformatf("slot %0d accepted before its good copy was sent",
                                                     rsp.head.tag));
        if (rsp.head.status != slots[rsp.head.tag].status) begin
          fail($sformatf("slot %0d accepted with status %0d, expected %0d", rsp.head.tag, rsp.head.status,
                         slots[rsp.head.tag].status));
        end
      end
      if (rd_release) release_slot(rd_release_slot, 1'b0);
      if (wr_release) release_slot(wr_release_slot, 1'b1);
      crc_drops += int'(crc_drop);
    end
  end

  function automatic void release_slot(int s, bit write);
    if (slots[s].state != Done) fail($sformatf("slot %0d released while not done", s));
    if (slots[s].write != write) fail($sformatf("slot %0d released on the wrong channel", s));
    slots[s].state = Free;
    answered[s] = 1'b0;
    appended[s] = 1'b0;
    good_sent[s] = 1'b0;
    free_slots.push_back(s);
    released++;
  endfunction

  // BURST GENERATOR
  // Appends go out one a cycle a channel, in the order the bursts are made
  typedef struct {
    int            slot;
    release_info_t info;
  } append_t;

  append_t rd_appends[$];
  append_t wr_appends[$];
  bit      appended[NumSlots];  // an answer can only follow the append, as in the interface

  task automatic make_burst(bit write, int pieces);
    burst_c bu = new();
    bu.serial = serial++;
    bu.write = write;
    bu.id = IdW'($urandom_range(3));
    bu.worst = RespOkay;
    if (write) wr_bursts[bu.id].push_back(bu);
    else rd_bursts[bu.id].push_back(bu);
    for (int p = 0; p < pieces; p++) begin
      int s;
      int size;
      int beats;
      int offset;
      release_info_t info;
      while (free_slots.size() == 0) @(posedge clk);
      s = free_slots.pop_front();
      size = $urandom_range(4);
      if ($urandom_range(3) == 0) begin
        info.fixed = 1'b1;
        beats = $urandom_range(4, 1);
        offset = $urandom_range(15) & ~((1 << size) - 1);
      end else begin
        info.fixed = 1'b0;
        offset = $urandom_range(63) & ~((1 << size) - 1);
        beats = $urandom_range((64 - offset) >> size, 1);
      end
      info.wrap = 1'b0;
      info.axi_id = bu.id;
      info.beats_m1 = 8'(beats - 1);
      info.offset = OffsetW'(offset);
      info.size = 3'(size);
      info.last = p == pieces - 1;
      slots[s].state = Waiting;
      slots[s].write = write;
      slots[s].seq = next_seq;
      next_seq++;
      slots[s].status = write ? 2'($urandom_range(2)) : (($urandom_range(9) == 0) ? RespSlvErr : RespOkay);
      if (slots[s].status == RespExOkay) slots[s].status = RespOkay;
      if (info.fixed) begin
        slots[s].first_row = 0;
        slots[s].rows = beats;
      end else begin
        slots[s].first_row = offset >> 4;
        slots[s].rows = ((offset + (beats << size) - 1) >> 4) - (offset >> 4) + 1;
      end
      for (int k = 0; k < 4; k++) slots[s].data[k] = {$urandom, $urandom, $urandom, $urandom};
      slots[s].burst = bu.serial;
      begin
        piece_c pc = new();
        pc.slot = s;
        pc.info = info;
        pc.status = slots[s].status;
        pc.data = slots[s].data;
        bu.pieces.push_back(pc);
      end
      bu.beats_total += beats;
      if (slots[s].status > bu.worst) bu.worst = slots[s].status;
      if (write) wr_appends.push_back('{slot: s, info: info});
      else rd_appends.push_back('{slot: s, info: info});
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_append <= 1'b0;
      wr_append <= 1'b0;
    end else begin
      rd_append <= 1'b0;
      wr_append <= 1'b0;
      if (rd_appends.size() != 0) begin
        append_t a;
        a = rd_appends.pop_front();
        appended[a.slot] = 1'b1;
        rd_append <= 1'b1;
        rd_append_slot <= SlotW'(a.slot);
        rd_append_info <= a.info;
      end
      if (wr_appends.size() != 0) begin
        append_t a;
        a = wr_appends.pop_front();
        appended[a.slot] = 1'b1;
        wr_append <= 1'b1;
        wr_append_slot <= SlotW'(a.slot);
        wr_append_info <= a.info;
      end
    end
  end

  // RESPONSE PACKETS
  typedef enum int {
    CopyGood,
    CopyBad,
    CopyNoTail  // a head whose tail is lost, so the next copy on its VC follows it directly
  } copy_e;

  // Waiting slots are answered in random order, on a random VC. A copy may be
  // doubled on the other VC, and one of the two copies corrupted. A malformed
  // copy may go ahead of the good one on the same VC. While the local router
  // is dead nothing arrives, the router counts the credits that come back,
  // and a copy cut after its head is sent again behind the others of its VC.
  // The router may still hold the rest of the cut copy when it revives. It
  // then sends what it did not discard while dead before anything else on
  // that VC, ended by the real tail or by a poisoned tail of its own.
  packet_c lane[2][$];
  flit_bus_t rest[2][$];
  packet_c current[2];
  copy_e   current_kind[2];
  copy_e   lane_kind[2][$];
  int      pos[2];
  int      credits[2];
  bit      answered[NumSlots];
  flit_bus_t f;
  int      ready[$];
  int      candidates[$];

  function automatic packet_c answer(int s);
    packet_c p = new();
    p.head = '0;
    p.head.dst = Tile;
    p.head.src = tile_t'($urandom_range(NumTiles - 1));
    p.head.instance_id = 2'd1;
    p.head.opcode = slots[s].write ? OpWriteRsp : OpReadRsp;
    p.head.status = slots[s].status;
    p.head.tag = SlotW'(s);
    p.head.seq = slots[s].seq;
    if (!slots[s].write) begin
      for (int k = 0; k < slots[s].rows; k++) p.data.push_back(slots[s].data[slots[s].first_row+k]);
    end
    p.seal();
    return p;
  endfunction

  // MALFORMED COPIES
  // Copies that reach the unit only after a fault, each of which it must drop
  // without writing a row or losing a credit:
  //   BadCut     a link died under the copy, so its rows stop early and the
  //              input unit closed it with a poisoned tail
  //   BadLong    more than four data flits with a CRC that checks, which only
  //              a fault that the link codes miss can make
  //   BadPoison  a poisoned data flit in a copy whose CRC checks
  // Each differs from the good copy in its rows or its status, so an accepted
  // malformed copy shows at the R and B checks.
  typedef enum int {
    BadCut,
    BadLong,
    BadPoison
  } bad_kind_e;

  function automatic packet_c malformed(packet_c good, output bad_kind_e kind);
    packet_c q = good.copy();
    int      count;
    if (good.data.size() == 0) kind = BadLong;
    else kind = bad_kind_e'($urandom_range(2));
    case (kind)
      BadCut: begin
        count = $urandom_range(good.data.size() - 1);
        while (q.data.size() > count) void'(q.data.pop_back());
        q.data.push_back('0);
        for (int k = 0; k <= count; k++) q.poison.push_back(k == count);
      end
      BadLong: begin
        q.data.delete();
        count = $urandom_range(MaxDataFlits + 4, MaxDataFlits + 1);
        for (int k = 0; k < count; k++) q.data.push_back({$urandom, $urandom, $urandom, $urandom});
        q.head.status = (good.head.status == RespOkay) ? RespSlvErr : RespOkay;
        q.seal();
      end
      default: begin
        count = $urandom_range(good.data.size() - 1);
        q.data[count] = ~good.data[count];
        for (int k = 0; k < good.data.size(); k++) q.poison.push_back(k == count);
        q.seal();
      end
    endcase
    return q;
  endfunction

  // The flits of the cut copy that the router still holds at the revival: a
  // random number of them is discarded while it is dead, and the rest may end
  // early in a poisoned tail when an input upstream was cut as well
  function automatic void cut_rest(int v);
    packet_c p = current[v];
    int      first;
    int      last;
    flit_bus_t r;
    first = pos[v] - 1 + $urandom_range(p.data.size() - pos[v] + 1);
    last = p.data.size() - 1;
    if ($urandom_range(1) == 0) last = $urandom_range(last, first) - 1;
    for (int k = first; k <= last; k++) begin
      r = '0;
      r.ctrl.valid = 1'b1;
      r.ctrl.vc = (v == 0) ? VcRsp0 : VcRsp1;
      r.ctrl.ftype = (k == p.data.size() - 1) ? FlitTail : FlitBody;
      r.flit.payload = p.data[k];
      rest[v].push_back(r);
    end
    if (last < p.data.size() - 1 && first <= p.data.size() - 1) begin
      r = '0;
      r.ctrl.valid = 1'b1;
      r.ctrl.vc = (v == 0) ? VcRsp0 : VcRsp1;
      r.ctrl.ftype = FlitTail;
      r.ctrl.poison = 1'b1;
      rest[v].push_back(r);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ej <= '0;
      credits[0] = VcDepth;
      credits[1] = VcDepth;
      for (int s = 0; s < NumSlots; s++) begin
        answered[s] = 1'b0;
        good_sent[s] = 1'b0;
      end
    end else begin
      ready.delete();
      for (int v = 0; v < 2; v++) begin
        if (ej_credit[v]) credits[v]++;
        if (local_dead) begin
          if (current[v] != null && pos[v] > 0) begin
            cuts++;
            if (pos[v] <= current[v].data.size() && $urandom_range(99) < p_rest) cut_rest(v);
            if (current_kind[v] == CopyGood) begin
              lane[v].push_back(current[v]);
              lane_kind[v].push_back(CopyGood);
              copies_sent++;
            end
            current[v] = null;
          end
        end
        if (credits[v] > VcDepth) fail("more credits returned than flits sent");
      end

      // Answer one waiting slot now and then
      if ($urandom_range(3) == 0) begin
        candidates.delete();
        for (int s = 0; s < NumSlots; s++) begin
          if (slots[s].state == Waiting && !answered[s] && appended[s]) candidates.push_back(s);
        end
        if (candidates.size() != 0) begin
          int s;
          int v;
          packet_c p;
          s = candidates[$urandom_range(candidates.size() - 1)];
          answered[s] = 1'b1;
          p = answer(s);
          v = $urandom_range(1);
          if (p_bad != 0 && $urandom_range(99) < p_bad) begin
            bad_kind_e kind;
            lane[v].push_back(malformed(p, kind));
            lane_kind[v].push_back(CopyBad);
            bad_sent[kind]++;
            copies_sent++;
          end
          if ($urandom_range(99) < p_dup) begin
            packet_c q;
            q = p.copy();
            // The first copy to arrive may be the bad one
            if ($urandom_range(99) < p_corrupt) begin
              if (q.data.size() != 0) q.data[0][$urandom_range(127)] ^= 1'b1;
              else q.head.seq ^= 1'b1;
            end
            lane[1-v].push_back(q);
            lane_kind[1-v].push_back(CopyGood);
            copies_sent++;
          end
          // A lost tail joins the head to the good copy behind it, so a second good copy follows
          if (p_lost != 0 && $urandom_range(99) < p_lost) begin
            lane[v].push_back(p.copy());
            lane_kind[v].push_back(CopyNoTail);
            lane[v].push_back(p.copy());
            lane_kind[v].push_back(CopyGood);
            lost_sent++;
            copies_sent += 2;
          end
          lane[v].push_back(p);
          lane_kind[v].push_back(CopyGood);
          copies_sent++;
        end
      end

      // Drive one flit of either VC, interleaving them
      for (int v = 0; v < 2; v++) begin
        if (rest[v].size() != 0) begin
          if (credits[v] > 0 && !local_dead) ready.push_back(v);
          continue;
        end
        if (current[v] == null && lane[v].size() != 0) begin
          current[v] = lane[v].pop_front();
          current_kind[v] = lane_kind[v].pop_front();
          pos[v] = 0;
        end
        if (current[v] != null && credits[v] > 0 && !local_dead) ready.push_back(v);
      end
      f = '0;
      if (ready.size() != 0 && $urandom_range(9) != 0) begin
        int v;
        packet_c p;
        v = ready[$urandom_range(ready.size() - 1)];
        p = current[v];
        f.ctrl.valid = 1'b1;
        f.ctrl.vc = (v == 0) ? VcRsp0 : VcRsp1;
        if (rest[v].size() != 0) begin
          f = rest[v].pop_front();
          rest_sent++;
          p = null;
        end else if (pos[v] == 0) begin
          f.flit.payload = p.head;
          f.flit.check = p.check;
          f.ctrl.ftype = (p.data.size() == 0 && current_kind[v] != CopyNoTail) ? FlitHeadTail : FlitHead;
          if (current_kind[v] == CopyGood) good_sent[p.head.tag] = 1'b1;
        end else begin
          f.flit.payload = p.data[pos[v]-1];
          f.ctrl.ftype = (pos[v] == p.data.size()) ? FlitTail : FlitBody;
          f.ctrl.poison = pos[v] <= p.poison.size() && p.poison[pos[v]-1];
        end
        credits[v]--;
        if (p != null) begin
          pos[v]++;
          if (pos[v] > p.data.size() || current_kind[v] == CopyNoTail) current[v] = null;
        end
      end
      ej <= f;
    end
  end

  // RELEASE CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
      b_ready <= 1'b0;
    end else begin
      r_ready <= $urandom_range(99) < p_ready;
      b_ready <= $urandom_range(99) < p_ready;
      if (r_valid && r_ready) check_r();
      if (b_valid && b_ready) check_b();
    end
  end

  // Row and lanes of beat i of a piece, from its layout alone
  function automatic void beat_place(release_info_t info, int i, output int row, output int lo, output int hi);
    int step;
    int addr;
    step = 1 << info.size;
    if (info.fixed) begin
      row = i;
      addr = int'(info.offset);
    end else begin
      addr = (i == 0) ? int'(info.offset) : (int'(info.offset) & ~(step - 1)) + i * step;
      row = addr >> 4;
    end
    lo = addr & 15;
    hi = (addr & 15 & ~(step - 1)) + step - 1;
  endfunction

  int beat_in_slot[NumIds];
  int slot_index[NumIds];

  task automatic check_r();
    burst_c bu;
    piece_c pc;
    int row;
    int lo;
    int hi;
    if (rd_bursts[r.id].size() == 0) begin
      fail($sformatf("R beat for id %0d with no burst", r.id));
      return;
    end
    bu = rd_bursts[r.id][0];
    pc = bu.pieces[slot_index[r.id]];
    if (r.resp != pc.status) fail($sformatf("burst %0d slot %0d resp %0d, expected %0d", bu.serial, pc.slot, r.resp,
                                            pc.status));
    if (pc.status == RespOkay) begin
      beat_place(pc.info, beat_in_slot[r.id], row, lo, hi);
      for (int k = lo; k <= hi; k++) begin
        if (r.data[8*k+:8] !== pc.data[row][8*k+:8]) begin
          fail($sformatf("burst %0d slot %0d beat %0d byte %0d wrong", bu.serial, pc.slot, beat_in_slot[r.id], k));
          break;
        end
      end
    end
    bu.beats_seen++;
    beat_in_slot[r.id]++;
    if (r.last != (pc.info.last && beat_in_slot[r.id] == int'(pc.info.beats_m1) + 1)) begin
      fail($sformatf("burst %0d RLAST %0d at beat %0d", bu.serial, r.last, bu.beats_seen));
    end
    if (beat_in_slot[r.id] == int'(pc.info.beats_m1) + 1) begin
      beat_in_slot[r.id] = 0;
      slot_index[r.id]++;
      if (pc.info.last) begin
        if (bu.beats_seen != bu.beats_total) fail($sformatf("burst %0d ended after %0d of %0d beats", bu.serial,
                                                            bu.beats_seen, bu.beats_total));
        void'(rd_bursts[r.id].pop_front());
        slot_index[r.id] = 0;
      end
    end
  endtask

  task automatic check_b();
    burst_c bu;
    if (wr_bursts[b.id].size() == 0) begin
      fail($sformatf("B for id %0d with no burst", b.id));
      return;
    end
    bu = wr_bursts[b.id].pop_front();
    if (b.resp != bu.worst) fail($sformatf("burst %0d B resp %0d, expected the worst %0d", bu.serial, b.resp, bu.worst));
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cycle);
  end

  function automatic int pending_bursts();
    int n = 0;
    for (int i = 0; i < NumIds; i++) n += rd_bursts[i].size() + wr_bursts[i].size();
    return n;
  endfunction

  task automatic run(int count, int max_pieces);
    for (int i = 0; i < count; i++) begin
      make_burst($urandom_range(1), $urandom_range(max_pieces, 1));
      while (pending_bursts() > 24) @(posedge clk);
    end
    while (pending_bursts() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Kill the local router while a copy is between its head and its tail, and
  // bring it back later. The flag changes on the falling edge, so the flit
  // driven last arrives together with it, as from a router killed under it.
  task automatic kill_loop();
    while (!traffic_done) begin
      int n;
      repeat ($urandom_range(400, 100)) @(negedge clk);
      n = 0;
      while (!traffic_done && n < 200 && !((current[0] != null && pos[0] > 0)
                                           || (current[1] != null && pos[1] > 0))) begin
        @(negedge clk);
        n++;
      end
      if (traffic_done || n == 200) continue;
      local_dead = 1'b1;
      kills++;
      repeat ($urandom_range(100, 20)) @(negedge clk);
      local_dead = 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reorder_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    flush = 1'b0;
    local_dead = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      slots[s].state = Free;
      free_slots.push_back(s);
    end
    for (int i = 0; i < NumIds; i++) begin
      beat_in_slot[i] = 0;
      slot_index[i] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "reorder_basic": run(300, 3);
      // Both copies of most answers, one of them often corrupted: only the
      // good copy's rows reach the master, never a mix of the two
      "reorder_copies": begin
        p_dup = 70;
        p_corrupt = 50;
        run(300, 3);
        if (crc_drops == 0) fail("no corrupted copy was dropped");
      end
      // Bursts over more pieces than there are slots
      "reorder_long": begin
        p_ready = 95;
        run(40, 48);
      end
      // A malformed copy ahead of the good one for a third of the answers
      "reorder_malformed": begin
        p_bad = 35;
        run(300, 3);
        foreach (bad_sent[k]) begin
          if (bad_sent[k] == 0) fail($sformatf("no malformed copy of kind %0d was sent", k));
        end
        if (crc_drops != bad_sent.sum()) begin
          fail($sformatf("%0d malformed copies sent, %0d dropped as bad", bad_sent.sum(), crc_drops));
        end
      end
      // A copy that lost its tail, followed by two good copies: the head of the
      // next copy closes it as bad, and the rows of a slot come from one good copy
      "reorder_lost_tail": begin
        p_lost = 20;
        run(300, 3);
        if (crc_drops != lost_sent) fail($sformatf("%0d copies without a tail, %0d dropped as bad", lost_sent,
                                                   crc_drops));
      end
      // Local router deaths under copies, each cut after its head: every cut
      // copy is dropped as bad, and the copies after it keep their own rows
      "reorder_local_cut": begin
        p_ready = 90;
        fork
          begin
            run(300, 3);
            traffic_done = 1'b1;
          end
          kill_loop();
        join
        if (cuts < 5) fail($sformatf("only %0d copies cut in %0d kills", cuts, kills));
        if (crc_drops != cuts) fail($sformatf("%0d copies cut, %0d dropped as bad", cuts, crc_drops));
      end
      // The same, with the rest of most cut copies arriving after the revival:
      // those flits are dropped and their credits come back
      "reorder_local_rest": begin
        p_ready = 90;
        p_rest = 80;
        fork
          begin
            run(300, 3);
            // Until enough packets were cut and their rests sent, as the
            // random timing of the kills decides how many
            for (int extra = 0; extra < 10 && (cuts < 5 || rest_sent < 5); extra++) run(100, 3);
            traffic_done = 1'b1;
          end
          kill_loop();
        join
        if (cuts < 5) fail($sformatf("only %0d copies cut in %0d kills", cuts, kills));
        if (rest_sent < 5) fail($sformatf("only %0d flits sent after a revival", rest_sent));
        if (crc_drops != cuts) fail($sformatf("%0d copies cut, %0d dropped as bad", cuts, crc_drops));
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (released != accepted) fail($sformatf("%0d slots accepted, %0d released", accepted, released));
    for (int v = 0; v < 2; v++) begin
      if (credits[v] != VcDepth) fail($sformatf("VC %0d holds %0d of %0d credits at the end", v, credits[v], VcDepth));
    end
    $display("%s: %0d bursts, %0d copies sent, %0d accepted, %0d CRC drops", test_name, serial, copies_sent, accepted,
             crc_drops);
    if (p_lost != 0) $display("%s: %0d copies without a tail", test_name, lost_sent);
    if (kills != 0) $display("%s: %0d local router deaths, %0d copies cut, %0d flits of their rests sent after the revival",
                             test_name, kills, cuts, rest_sent);
    if (p_bad != 0) begin
      $display("%s: malformed copies cut %0d, overlong %0d, poisoned %0d", test_name, bad_sent[BadCut],
               bad_sent[BadLong], bad_sent[BadPoison]);
    end
    if (errors == 0) $display("PASS tb_reorder %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
