// Scoreboard of the top-level testbench: responses, data, executions at the slaves, hangs.
package tb_sb_pkg;
  import tb_axi_pkg::*;
  import tmw_ref_noc_pkg::*;
  import tmw_ref_route_pkg::ref_fault_map_t;
  import tmw_ref_route_pkg::RefXy;
  import tmw_pkg::NumTiles;
  import tmw_pkg::PieceBytes;
  import tmw_pkg::RespOkay;
  import tmw_pkg::RespExOkay;
  import tmw_pkg::RespSlvErr;
  import tmw_pkg::RespDecErr;

  class sb_entry;
    axi_txn       t;
    int           target;
    logic [3:0]   allowed;
    bit           excl_holds;
    byte unsigned bytes[$];   // strobed write bytes in beat order
    addr_t        where[$];
    int unsigned  consumed;   // of those, executed at the slave so far
    bit           skipped;    // a piece before the consumed ones never executed
    int unsigned  executions; // read executions matched
    int unsigned  read_need[addr_t];  // beats of the read that cover each byte
    int unsigned  read_seen[addr_t];  // of those, read at the slave so far
    addr_t        span_lo;
    addr_t        span_hi;
    longint       first_exec_valid;  // fabric cycle of the first AW or AR seen at the slave
    longint       last_exec_cycle;
    longint       cut_cycle;         // fabric reset asserted while outstanding
    bit           retired;
    ref_fabric    states[$];         // fault states lived under, from acceptance on
    bit           xy_hint;           // Extended-XY to its target may have failed before
    logic [3:0]   map_allowed;       // allowed by some single map or the change rules
    logic [3:0]   seq_allowed;       // allowed over the sequence of maps
    bit           held = 1'b0;       // open long enough for one attempt to be held past the allowance
    logic [3:0]   held_allowed = '0;  // added by that judgement
  endclass

  class tb_scoreboard;
    ref_fabric    fabric;
    ref_exclusive excl;
    ref_memory    mem[NumTiles];
    sb_entry      outstanding[$];
    sb_entry      streams[int][$];   // key {target, slave ID, write}
    byte unsigned shared_values[addr_t][$];
    int unsigned  last_write[int];    // serial of the latest write executing, per target and source
    int unsigned  next_serial = 1;
    int           errors = 0;
    int unsigned  started = 0;
    int unsigned  completed = 0;
    int unsigned  abandoned = 0;
    int unsigned  reads_checked = 0;
    int unsigned  bytes_checked = 0;
    int unsigned  bytes_unknown = 0;
    int unsigned  executions_seen = 0;
    int unsigned  resp_count[4];
    int unsigned  open_of[NumTiles];  // outstanding transactions per master
    int unsigned  corrupted = 0;   // reads with wrong data
    int unsigned  duplicated = 0;  // writes, or reads of a non-idempotent target, executed twice
    int unsigned  unmatched = 0;   // executions that match no master request
    int unsigned  wrong_resp = 0;  // responses outside the model's set
    int unsigned  missing = 0;     // transactions found without a response
    int unsigned  seq_judged = 0;  // responses that only the sequence of maps allows
    int unsigned  held_open = 0;   // transactions open past hold_after
    int unsigned  held_widened = 0;  // of those, given a response no map allowed before
    int unsigned  held_judged = 0;   // responses that only the hold judgement allows
    int unsigned  passed_over = 0;   // writes that a younger write of their ID ran ahead of
    longint       hang_limit = 6000;    // fabric cycles without a response
    bit           reset_allow = 1'b0;   // a fabric reset is in progress
    bit           restore_allow = 1'b0; // a restore is reviving dead ports
    bit [NumTiles-1:0] ep_reset_allow = '0;
    longint       fabric_cut = -1;      // fabric cycle at which the last fabric reset began
    longint       cut_margin = 4;
    ref_fabric    prior;                // fabric state before the latest fault change
    longint       settle_cycles = 0;    // after a fault change, new transactions may end as before
    longint       settle_until = -1;
    longint       hold_after = -1;      // cycles after its request at which an attempt may be held
    longint       lifetime = longint'(Cfg.limits.ni_timeout);  // a test that programs a longer one sets it
    longint       resend_copy_margin = 100;  // filter to slave AR, fabric cycles
    ref_fabric    state_cache[ref_fault_map_t];
    bit           xy_hint[NumTiles][NumTiles];  // a copy on Extended-XY may have been cut

    function new();
      fabric = new();
      excl = new();
      foreach (mem[i]) mem[i] = new();
      foreach (resp_count[i]) resp_count[i] = 0;
      foreach (open_of[i]) open_of[i] = 0;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 30) $error("scoreboard: %s", msg);
    endfunction

    // One fabric state object per fault map, shared by the transactions that lived under it
    function ref_fabric state_of(ref_fault_map_t map);
      if (!state_cache.exists(map)) begin
        state_cache[map] = new();
        state_cache[map].set_map(map);
      end
      return state_cache[map];
    endfunction

    function void live_under(sb_entry e, ref_fault_map_t map);
      ref_fabric state = state_of(map);
      if (e.states.size() > 0 && e.states[e.states.size()-1] == state) return;
      e.states.push_back(state);
    endfunction

    function int stream_key(int target, int src, int id, bit write);
      return (target << 10) | (src << (tmw_pkg::IdW + 1)) | (id << 1) | int'(write);
    endfunction

    // START
    // Called by a test before it hands the transaction to its master.
    function sb_entry start(axi_txn t);
      sb_entry e = new();
      t.serial = next_serial++;
      t.start_cycle = fabric_cycle;
      e.t = t;
      e.target = target_of(t.addr);
      e.first_exec_valid = -1;
      e.last_exec_cycle = -1;
      e.cut_cycle = -1;
      byte_span(t, e.span_lo, e.span_hi);
      if (t.write) write_bytes(t, e.bytes, e.where);
      if (!t.write) begin
        for (int unsigned i = 0; i < t.data.size(); i++) begin
          if (txn_byte_used(t, i)) e.read_need[byte_addr(t, i)]++;
        end
      end
      if (t.lock && t.write && e.target >= 0) begin
        e.excl_holds = excl.holds(e.target, t.tile, int'(t.id), e.span_lo, e.span_hi);
      end
      e.allowed = expected_resp(fabric, t, e.excl_holds);
      if (fabric_cycle <= settle_until) begin
        e.allowed |= expected_resp(prior, t, e.excl_holds);
        if (!t.write && e.target >= 0 && non_idempotent(e.target)) e.allowed |= AllowSlvErr;
        live_under(e, prior.map);
      end
      live_under(e, fabric.map);
      if (e.target >= 0) e.xy_hint = xy_hint[t.tile][e.target];
      e.map_allowed = e.allowed;
      e.seq_allowed = expected_resp_seq(e.states, t, e.excl_holds, e.xy_hint);
      e.allowed |= e.seq_allowed;
      if (reset_allow || restore_allow || e.target >= 0 && ep_reset_allow[e.target]) begin
        e.allowed |= AllowSlvErr;
        e.map_allowed |= AllowSlvErr;
      end
      if (e.target >= 0) streams[stream_key(e.target, t.tile, int'(t.id), t.write)].push_back(e);
      if (t.shared && t.write) begin
        foreach (e.bytes[i]) shared_values[e.where[i]].push_back(e.bytes[i]);
      end
      outstanding.push_back(e);
      open_of[t.tile]++;
      started++;
      return e;
    endfunction

    // FAULTS
    // A fault that appears under traffic: open transactions may end as either map allows.
    // A read in flight at the change may have executed and then lost its response, and its
    // resend is refused at a non-idempotent target.
    //
    // With settle_cycles set, transactions that start within that many cycles of the change may
    // also end as the old map allows, because their packets can leave before the routers have
    // detected and announced the fault.
    //
    // Each open transaction is also judged over the whole sequence of maps it lived under, so
    // that a piece whose first attempt is cut under one map and whose resend fails under a
    // later one may end in SLVERR. A copy on Extended-XY cut by the change may set the health
    // bit of its pair, which moves later pieces of that pair to Extended-YX.
    function void fault_change(tmw_ref_route_pkg::ref_fault_map_t map);
      ref_fabric old_state = state_of(fabric.map);
      ref_fabric new_state = state_of(map);
      if (settle_cycles > 0) begin
        prior = new();
        prior.set_map(fabric.map);
        settle_until = fabric_cycle + settle_cycles;
      end
      for (int src = 0; src < NumTiles; src++) begin
        for (int dst = 0; dst < NumTiles; dst++) begin
          if (src == dst || xy_hint[src][dst]) continue;
          xy_hint[src][dst] = old_state.path_cut(src, dst, RefXy, map)
              || old_state.path_cut(dst, src, old_state.response_alg(src, dst, RefXy), map)
              || !new_state.attempt_ok(src, dst, RefXy);
        end
      end
      fabric.set_map(map);
      foreach (outstanding[i]) begin
        sb_entry e = outstanding[i];
        e.map_allowed |= expected_resp(fabric, e.t, e.excl_holds);
        if (e.t.issued && !e.t.write && e.target >= 0 && non_idempotent(e.target)) begin
          e.map_allowed |= AllowSlvErr;
        end
        live_under(e, map);
        e.seq_allowed = expected_resp_seq(e.states, e.t, e.excl_holds, e.xy_hint);
        e.allowed |= e.map_allowed | e.seq_allowed;
        if (e.held) judge_held(e);
      end
    endfunction

    // HELD ATTEMPTS
    // A test that overloads a target sets hold_after to the lifetime less the answer allowance.
    // Congestion behind that target can then hold a copy to an idle target in the mesh until it
    // is late or expired, and its attempt fails with nothing executed. No copy is sent before
    // the request is taken, so only a transaction open for hold_after cycles can have an attempt
    // held. From then on it is judged with one attempt of each piece free to fail that way, and
    // the other attempt by the maps, so it gains SLVERR only where a fault takes the other path.
    function void judge_held(sb_entry e);
      logic [3:0] wide = expected_resp_seq(e.states, e.t, e.excl_holds, e.xy_hint, 1'b1);
      logic [3:0] added = wide & ~e.allowed;
      if (!e.held) held_open++;
      if (added != '0 && e.held_allowed == '0) held_widened++;
      e.held = 1'b1;
      e.held_allowed |= added;
      e.allowed |= wide;
    endfunction

    function void check_held();
      if (hold_after < 0) return;
      foreach (outstanding[i]) begin
        sb_entry e = outstanding[i];
        if (e.held || !e.t.issued || e.t.done || e.target < 0) continue;
        if (fabric_cycle - e.t.request_cycle >= hold_after) judge_held(e);
      end
    endfunction

    // RESETS
    // Every transaction in flight when a fabric reset begins may end in SLVERR, and none of
    // them may reach a slave after the reset has reached the target ports.
    function void fabric_reset_begin();
      reset_allow = 1'b1;
      fabric_cut = fabric_cycle;
      foreach (xy_hint[src, dst]) xy_hint[src][dst] = 1'b0;
      foreach (outstanding[i]) begin
        outstanding[i].allowed |= AllowSlvErr;
        outstanding[i].map_allowed |= AllowSlvErr;
        if (outstanding[i].cut_cycle < 0 && outstanding[i].t.issued) begin
          outstanding[i].cut_cycle = fabric_cycle;
        end
      end
    endfunction

    function void fabric_reset_end();
      reset_allow = 1'b0;
    endfunction

    // Requests of a reset master are abandoned by the model; those to a reset slave may fail
    function void ep_reset_begin(int tile);
      ep_reset_allow[tile] = 1'b1;
      foreach (outstanding[i]) begin
        if (outstanding[i].target == tile) begin
          outstanding[i].allowed |= AllowSlvErr;
          outstanding[i].map_allowed |= AllowSlvErr;
        end
      end
    endfunction

    function void ep_reset_end(int tile);
      ep_reset_allow[tile] = 1'b0;
    endfunction

    // SLAVE EXECUTIONS
    function bit match_at(sb_entry e, int unsigned pos, const ref exec_t x);
      if (pos + x.bytes.size() > e.bytes.size()) return 1'b0;
      foreach (x.bytes[i]) begin
        if (e.bytes[pos+i] != x.bytes[i] || e.where[pos+i] != x.where[i]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Writes from one initiator to one target execute in the order the port accepted them,
    // and the pieces of one write are not interleaved with another write of the same pair
    function void check_write_order(sb_entry e, const ref exec_t x, int src);
      int pair = x.tile * NumTiles + src;
      if (!last_write.exists(pair)) last_write[pair] = 0;
      if (e.consumed == 0 && e.t.serial < last_write[pair]) begin
        error($sformatf("%s executed at target %0d after a younger write of the same initiator",
                        e.t.describe(), x.tile));
      end else if (e.consumed > 0 && e.t.serial != last_write[pair]) begin
        error($sformatf("%s: its pieces were interleaved with another write at target %0d",
                        e.t.describe(), x.tile));
      end
      if (e.t.serial > last_write[pair]) last_write[pair] = e.t.serial;
    endfunction

    function bit ended_in_error(sb_entry e);
      return e.t.done && (e.t.abandoned || e.t.resp == RespSlvErr || e.t.resp == RespDecErr);
    endfunction

    function void consume_write(sb_entry e, const ref exec_t x, int src);
      check_cut(e, x);
      check_lock(e, x);
      check_write_order(e, x, src);
      if (e.first_exec_valid < 0) e.first_exec_valid = x.valid_cycle;
      e.last_exec_cycle = x.exec_cycle;
      e.consumed += x.bytes.size();
    endfunction

    // A write answered SLVERR in place of its execution, such as one that reached its target
    // during the target's endpoint reset, never runs, so a younger write of the same ID may run
    // before that SLVERR has reached the master (Interface note, Ordering and Resets, and the
    // target NI note, Resets). Every older write passed over must be free to end in SLVERR.
    // It is marked so that it may not end OKAY, and a later execution of it fails the write
    // order check.
    function void pass_over(int key, int first, int last, sb_entry younger, int tile);
      for (int j = first; j < last; j++) begin
        sb_entry e = streams[key][j];
        if (e.consumed >= e.bytes.size() || ended_in_error(e)) continue;
        if (!e.allowed[RespSlvErr]) begin
          error($sformatf("same-ID writes executed out of order at target %0d: %s ran before %s",
                          tile, younger.t.describe(), e.t.describe()));
        end
        if (!e.skipped) passed_over++;
        e.skipped = 1'b1;
      end
    endfunction

    function void take_write(const ref exec_t x, int src, int id);
      int key = stream_key(x.tile, src, id, 1'b1);
      int hit = -1;
      if (!streams.exists(key) || streams[key].size() == 0) begin
        unmatched++;
      error($sformatf("phantom write at target %0d, slave id %h, addr %h: no master write",
                        x.tile, x.slave_id, x.addr));
        return;
      end
      if (x.bytes.size() == 0) return;

      // The next write expected is the oldest that is not yet fully executed and has not
      // already ended in an error; a write that ended in an error may never execute.
      for (int i = 0; i < streams[key].size(); i++) begin
        sb_entry e = streams[key][i];
        if (e.consumed < e.bytes.size() && !ended_in_error(e)) begin
          hit = i;
          break;
        end
      end
      if (hit >= 0 && match_at(streams[key][hit], streams[key][hit].consumed, x)) begin
        consume_write(streams[key][hit], x, src);
        return;
      end
      for (int i = 0; i < streams[key].size(); i++) begin
        sb_entry e = streams[key][i];
        if (e.consumed < e.bytes.size() && match_at(e, e.consumed, x)) begin
          if (hit >= 0 && i > hit) pass_over(key, hit, i, e, x.tile);
          consume_write(e, x, src);
          return;
        end
      end
      // A piece cut by a reset of its target never executes, so a later piece of a write
      // that may end in an error can run without it. The write must not end OKAY then.
      for (int i = 0; i < streams[key].size(); i++) begin
        sb_entry e = streams[key][i];
        if (!e.allowed[RespSlvErr]) continue;
        for (int unsigned pos = e.consumed + 1; pos + x.bytes.size() <= e.bytes.size(); pos++) begin
          if (match_at(e, pos, x)) begin
            consume_write(e, x, src);
            e.consumed = pos + x.bytes.size();
            e.skipped = 1'b1;
            return;
          end
        end
      end
      for (int i = 0; i < streams[key].size(); i++) begin
        sb_entry e = streams[key][i];
        for (int unsigned pos = 0; pos < e.consumed; pos++) begin
          if (match_at(e, pos, x)) begin
            duplicated++;
            error($sformatf("write executed twice at target %0d: %s", x.tile, e.t.describe()));
            return;
          end
        end
      end
      unmatched++;
      error($sformatf("write at target %0d addr %h (%0d bytes) matches no master write of %0d/%0d",
                      x.tile, x.addr, x.bytes.size(), src, id));
    endfunction

    function void take_read(const ref exec_t x, int src, int id);
      int key = stream_key(x.tile, src, id, 1'b0);
      addr_t lo = '1;
      addr_t hi = '0;
      foreach (x.where[i]) begin
        if (x.where[i] < lo) lo = x.where[i];
        if (x.where[i] + 1 > hi) hi = x.where[i] + 1;
      end
      // The oldest read that covers the bytes and still needs them takes the execution; with
      // none left, the oldest that covers them read them again. Only then does a read that
      // ended in an error take it, as a late execution of a copy that had left before the
      // error, for example before its source router died. Last, a critical read that has been
      // answered takes it at an idempotent target, because both copies of its resend carry
      // attempt 1 and the later one executes again when it finds the entry done.
      if (streams.exists(key)) begin
        int hit = -1;
        for (int pass = 0; pass < 4 && hit < 0; pass++) begin
          for (int i = 0; i < streams[key].size(); i++) begin
            sb_entry e = streams[key][i];
            addr_t piece_lo = e.span_lo & ~addr_t'(PieceBytes - 1);
            addr_t piece_hi = (e.span_hi + addr_t'(PieceBytes - 1)) & ~addr_t'(PieceBytes - 1);
            if (x.where.size() > 0 && (lo < piece_lo || hi > piece_hi)) continue;
            if (pass < 2) begin
              if (e.t.done && !e.t.abandoned && x.valid_cycle > e.t.done_cycle) continue;
              if (pass == 0 && !still_needed(e, x) || pass == 1 && !touches(e, x)) continue;
            end else if (pass == 2 && !ended_in_error(e) || pass == 3 && !second_resend_copy(e, x)
                         || !touches(e, x)) begin
              continue;
            end
            hit = i;
            break;
          end
        end
        if (hit >= 0) begin
          sb_entry e = streams[key][hit];
          bit again = !still_needed(e, x);
          check_cut(e, x);
          check_lock(e, x);
          e.executions++;
          foreach (x.where[i]) if (e.read_need.exists(x.where[i])) e.read_seen[x.where[i]]++;
          if (e.first_exec_valid < 0) e.first_exec_valid = x.valid_cycle;
          e.last_exec_cycle = x.exec_cycle;
          if (non_idempotent(x.tile) && again) begin
            duplicated++;
            error($sformatf("read executed twice at non-idempotent target %0d: %s", x.tile,
                            e.t.describe()));
          end
          return;
        end
      end
      unmatched++;
      error($sformatf("phantom read at target %0d, slave id %h, addr %h: no master read",
                      x.tile, x.slave_id, x.addr));
    endfunction

    // The later copy of a critical resend is alive for at most a lifetime after the response
    function bit second_resend_copy(sb_entry e, const ref exec_t x);
      return e.t.done && !e.t.abandoned && e.t.user && !e.t.lock && !non_idempotent(x.tile)
          && x.valid_cycle <= e.t.done_cycle + lifetime + resend_copy_margin;
    endfunction

    // Bytes outside the read itself (the rest of a wider container) are not counted
    function bit still_needed(sb_entry e, const ref exec_t x);
      bit wanted = 1'b0;
      foreach (x.where[i]) begin
        addr_t a = x.where[i];
        if (!e.read_need.exists(a)) continue;
        if (e.read_seen.exists(a) && e.read_seen[a] >= e.read_need[a]) return 1'b0;
        wanted = 1'b1;
      end
      return wanted;
    endfunction

    function bit touches(sb_entry e, const ref exec_t x);
      foreach (x.where[i]) if (e.read_need.exists(x.where[i])) return 1'b1;
      return x.where.size() == 0;
    endfunction

    // An exclusive access of at most 64 bytes reaches the slave as an exclusive access
    function void check_lock(sb_entry e, const ref exec_t x);
      bit fits_piece = ((e.t.len + 1) << e.t.size) <= PieceBytes;
      if (e.t.lock && fits_piece && !x.lock) begin
        error($sformatf("%s reached target %0d without AxLOCK (%0d-byte %s at %h, size %0d)",
                        e.t.describe(), x.tile, (x.len + 1) << x.size, x.write ? "write" : "read",
                        x.addr, x.size));
      end
      if (!e.t.lock && x.lock) begin
        error($sformatf("%s reached target %0d with AxLOCK set", e.t.describe(), x.tile));
      end
    endfunction

    function void check_cut(sb_entry e, const ref exec_t x);
      if (e.cut_cycle >= 0 && x.valid_cycle > e.cut_cycle + cut_margin) begin
        error($sformatf("%s reached target %0d at cycle %0d, after the fabric reset at %0d",
                        e.t.describe(), x.tile, x.valid_cycle, e.cut_cycle));
      end
    endfunction

    function void take_exec(const ref exec_t x);
      int src = int'(x.slave_id >> tmw_pkg::IdW);
      int id = int'(x.slave_id & ((1 << tmw_pkg::IdW) - 1));
      executions_seen++;
      if (x.write) take_write(x, src, id);
      else take_read(x, src, id);
    endfunction

    // COMPLETIONS
    function void check_read_data(sb_entry e);
      axi_txn t = e.t;
      bit known;
      byte unsigned want;
      int mismatches = 0;
      for (int unsigned i = 0; i < t.data.size(); i++) begin
        addr_t a;
        if (!txn_byte_used(t, i)) continue;
        a = byte_addr(t, i);
        if (t.shared) begin
          bit ok = (t.data[i] == init_byte(a));
          if (shared_values.exists(a)) for (int k = 0; k < shared_values[a].size(); k++) ok |= shared_values[a][k] == t.data[i];
          if (!ok) mismatches++;
          bytes_checked++;
          continue;
        end
        want = mem[e.target].get(a, known);
        if (!known) begin
          bytes_unknown++;
          continue;
        end
        bytes_checked++;
        if (t.data[i] != want) begin
          mismatches++;
          if (mismatches <= 3) begin
            error($sformatf("%s byte at %h: read %h, expected %h", t.describe(), a, t.data[i],
                            want));
          end
        end
      end
      if (mismatches > 0) begin
        corrupted++;
        error($sformatf("%s: %0d bytes wrong", t.describe(), mismatches));
      end
      reads_checked++;
    endfunction

    function void complete(sb_entry e);
      axi_txn t = e.t;
      if (t.abandoned) begin
        abandoned++;
        if (t.write && e.target >= 0) mem[e.target].forget_txn(t);
        return;
      end
      completed++;
      resp_count[t.resp]++;
      if (e.held_allowed[t.resp] && !e.map_allowed[t.resp] && !e.seq_allowed[t.resp]) begin
        held_judged++;
        if (held_judged <= 20) begin
          $display("scoreboard: %s ended %s after %0d cycles, allowed only because one attempt may have been held past the allowance",
                   t.describe(), resp_name(t.resp), t.done_cycle - t.request_cycle);
        end
      end else if (e.allowed[t.resp] && e.seq_allowed[t.resp] && !e.map_allowed[t.resp]) begin
        seq_judged++;
        if (seq_judged <= 20) begin
          $display("scoreboard: %s ended %s, which no single map of its %0d allows", t.describe(),
                   resp_name(t.resp), e.states.size());
        end
      end
      if (!e.allowed[t.resp]) begin
        wrong_resp++;
        error($sformatf("%s: response %s, expected %s (handed over at cycle %0d, taken at %0d, answered at %0d, %0d of %0d bytes or %0d reads executed, first at %0d, last at %0d)",
                        t.describe(), resp_name(t.resp), allowed_text(e.allowed), t.start_cycle,
                        t.request_cycle, t.done_cycle, e.consumed, e.bytes.size(), e.executions,
                        e.first_exec_valid, e.last_exec_cycle));
      end
      if (!t.write) begin
        for (int unsigned b = 0; b <= t.len; b++) begin
          if (!e.allowed[t.beat_resp[b]]) begin
            if (e.allowed[t.resp]) wrong_resp++;
            error($sformatf("%s beat %0d: response %s, expected %s", t.describe(), b,
                            resp_name(t.beat_resp[b]), allowed_text(e.allowed)));
            break;
          end
        end
      end
      if (e.target < 0) return;
      if (t.write) begin
        if ((t.resp == RespOkay || t.resp == RespExOkay) && (e.consumed != e.bytes.size() || e.skipped)) begin
          error($sformatf("%s: %s after %0d of %0d bytes executed at the slave", t.describe(),
                          resp_name(t.resp), e.consumed, e.bytes.size()));
        end
        if (t.shared) return;
        case (t.resp)
          RespOkay: begin
            if (!(t.lock && ((t.len + 1) << t.size) <= PieceBytes)) mem[e.target].write_txn(t);
          end
          RespExOkay: mem[e.target].write_txn(t);
          RespSlvErr: if (!slave_error(t.addr)) mem[e.target].forget_txn(t);
          default: ;
        endcase
        if (t.resp == RespExOkay || t.resp == RespOkay && !(t.lock && ((t.len + 1) << t.size) <= PieceBytes))
        begin
          excl.clear_overlap(e.target, e.span_lo, e.span_hi);
        end
      end else begin
        if (t.resp == RespOkay || t.resp == RespExOkay) begin
          if (e.executions == 0) begin
            corrupted++;
            error($sformatf("%s: data returned but never read at the slave", t.describe()));
          end
          check_read_data(e);
        end
        if (t.lock && t.resp == RespExOkay) begin
          excl.reserve(e.target, t.tile, int'(t.id), e.span_lo, e.span_hi);
        end
      end
    endfunction

    // POLL
    // Called once a fabric cycle: held attempts first, then slave executions, then completions.
    function void poll();
      check_held();
      while (exec_log.size() > 0) begin
        exec_t x = exec_log.pop_front();
        take_exec(x);
      end
      for (int i = 0; i < outstanding.size(); i++) begin
        if (outstanding[i].t.done) begin
          open_of[outstanding[i].t.tile]--;
          complete(outstanding[i]);
          outstanding.delete(i);
          i--;
        end
      end
      if (fabric_cycle % 256 == 0) retire();
    endfunction

    // Stream entries stay a while after their response, so a late execution is still named
    function void retire();
      foreach (streams[key]) begin
        while (streams[key].size() > 0 && streams[key][0].t.done
               && fabric_cycle - streams[key][0].t.done_cycle > 4000) begin
          void'(streams[key].pop_front());
        end
      end
    endfunction

    function int hung();
      int count = 0;
      foreach (outstanding[i]) begin
        if (!outstanding[i].t.done && fabric_cycle - outstanding[i].t.start_cycle > hang_limit)
        begin
          count++;
          missing++;
          if (count <= 5) error($sformatf("%s: no response after %0d fabric cycles",
                                          outstanding[i].t.describe(), hang_limit));
        end
      end
      return count;
    endfunction

    // FINAL CHECKS
    function void compare_memory(int target);
      int mismatches = 0;
      bit known;
      byte unsigned want;
      byte unsigned seen;
      ref_memory model = mem[target];
      byte unsigned image[addr_t] = slave_mem[target];
      foreach (model.value[a]) begin
        want = model.get(a, known);
        if (!known) continue;
        seen = image.exists(a) ? image[a] : init_byte(a);
        if (seen != want) begin
          mismatches++;
          if (mismatches <= 3) begin
            error($sformatf("target %0d memory at %h holds %h, expected %h", target, a, seen,
                            want));
          end
        end
      end
      foreach (image[a]) begin
        if (model.value.exists(a) || model.unknown.exists(a)) continue;
        if (shared_values.exists(a)) begin
          bit ok = image[a] == init_byte(a);
          for (int k = 0; k < shared_values[a].size(); k++) ok |= shared_values[a][k] == image[a];
          if (!ok) error($sformatf("target %0d shared byte %h holds %h, never written", target,
                                   a, image[a]));
          continue;
        end
        if (image[a] != init_byte(a)) begin
          mismatches++;
          if (mismatches <= 3) begin
            error($sformatf("target %0d memory at %h holds %h, written by no completed write",
                            target, a, image[a]));
          end
        end
      end
      if (mismatches > 0) begin
        corrupted++;
        error($sformatf("target %0d image: %0d bytes differ", target, mismatches));
      end
    endfunction

    function void finish();
      poll();
      foreach (outstanding[i]) begin
        missing++;
        if (i < 5) error($sformatf("%s still has no response at the end", outstanding[i].t.describe()));
      end
      for (int target = 0; target < NumTiles; target++) compare_memory(target);
    endfunction

    function string summary();
      return $sformatf({"%0d started, %0d completed (OKAY %0d, EXOKAY %0d, SLVERR %0d, DECERR %0d), ",
                        "%0d abandoned, %0d reads checked, %0d bytes compared, %0d unknown, ",
                        "%0d slave executions, %0d judged over several maps, ",
                        "%0d open past the hold limit, %0d of them widened, %0d judged by it"},
                       started, completed, resp_count[0], resp_count[1], resp_count[2],
                       resp_count[3], abandoned, reads_checked, bytes_checked, bytes_unknown,
                       executions_seen, seq_judged, held_open, held_widened, held_judged);
    endfunction
  endclass

endpackage
