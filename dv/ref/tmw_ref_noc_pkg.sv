// Transaction-level reference model of the fabric: address map, memory images, responses.
package tmw_ref_noc_pkg;
  import tb_axi_pkg::*;
  import tmw_ref_route_pkg::*;
  import tmw_pkg::NumTiles;
  import tmw_pkg::PieceBytes;
  import tmw_pkg::RespOkay;
  import tmw_pkg::RespExOkay;
  import tmw_pkg::RespSlvErr;
  import tmw_pkg::RespDecErr;

  localparam tmw_pkg::tmw_cfg_t Cfg = tmw_pkg::TmwCfgDefault;

  // Response sets, one bit per AXI code
  localparam logic [3:0] AllowOkay = 4'b0001;
  localparam logic [3:0] AllowExOkay = 4'b0010;
  localparam logic [3:0] AllowSlvErr = 4'b0100;
  localparam logic [3:0] AllowDecErr = 4'b1000;

  function automatic logic [3:0] resp_bit(logic [1:0] resp);
    return 4'b0001 << resp;
  endfunction

  function automatic string resp_name(logic [1:0] resp);
    case (resp)
      RespOkay: return "OKAY";
      RespExOkay: return "EXOKAY";
      RespSlvErr: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic string allowed_text(logic [3:0] allowed);
    string text = "";
    for (int r = 0; r < 4; r++) begin
      if (allowed[r]) text = {text, (text == "") ? "" : "|", resp_name(2'(r))};
    end
    return (text == "") ? "none" : text;
  endfunction

  // ADDRESS MAP AND CONFIGURATION
  function automatic int target_of(addr_t a);
    for (int t = 0; t < NumTiles; t++) begin
      if ((a & Cfg.tgt_mask[t]) == Cfg.tgt_base[t]) return t;
    end
    return -1;
  endfunction

  function automatic addr_t target_base(int tile);
    return Cfg.tgt_base[tile];
  endfunction

  function automatic int unsigned width_bytes(tmw_pkg::width_e w);
    case (w)
      tmw_pkg::Width64: return 8;
      tmw_pkg::Width128: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned ini_bytes(int tile);
    return width_bytes(Cfg.ini_width[tile]);
  endfunction

  function automatic int unsigned tgt_bytes(int tile);
    return width_bytes(Cfg.tgt_width[tile]);
  endfunction

  function automatic bit non_idempotent(int tile);
    return Cfg.tgt_non_idempotent[tile];
  endfunction

  function automatic bit slave_error(addr_t a);
    return a[31:0] >= SlaveErrorOffset;
  endfunction

  function automatic int hops(int src, int dst);
    return abs_diff(x_of(src), x_of(dst)) + abs_diff(y_of(src), y_of(dst));
  endfunction

  // Zero-load latency target from AR at the initiator to AR at the target, in fabric cycles
  function automatic int latency_limit(int hop_count);
    return 10 + 4 * hop_count;
  endfunction

  // Pieces of a burst: INCR and WRAP split at 64-byte boundaries, FIXED every four beats
  localparam int unsigned FixedPieceBeats = 4;

  function automatic int unsigned num_pieces(axi_txn t);
    int unsigned pieces = 0;
    addr_t last_piece = '1;
    if (t.burst == BurstFixed) return (t.len + FixedPieceBeats) / FixedPieceBeats;
    for (int unsigned beat = 0; beat <= t.len; beat++) begin
      addr_t piece = beat_addr(t.addr, t.len, t.size, t.burst, beat) / PieceBytes;
      if (piece != last_piece) pieces++;
      last_piece = piece;
    end
    return pieces;
  endfunction

  // Strobed bytes of a write in beat order
  function automatic void write_bytes(axi_txn t, ref byte unsigned bytes[$], ref addr_t where[$]);
    bytes.delete();
    where.delete();
    for (int unsigned i = 0; i < t.data.size(); i++) begin
      if (t.strb[i] && txn_byte_used(t, i)) begin
        bytes.push_back(t.data[i]);
        where.push_back(byte_addr(t, i));
      end
    end
  endfunction

  // MEMORY IMAGE
  // A byte is known, or unknown after a write that may or may not have executed.
  class ref_memory;
    byte unsigned value[addr_t];
    bit           unknown[addr_t];

    function byte unsigned get(addr_t a, output bit known);
      known = !unknown.exists(a);
      return value.exists(a) ? value[a] : init_byte(a);
    endfunction

    function void put(addr_t a, byte unsigned v);
      value[a] = v;
      if (unknown.exists(a)) unknown.delete(a);
    endfunction

    function void forget(addr_t a);
      unknown[a] = 1'b1;
    endfunction

    function void write_txn(axi_txn t);
      byte unsigned bytes[$];
      addr_t where[$];
      write_bytes(t, bytes, where);
      foreach (bytes[i]) put(where[i], bytes[i]);
    endfunction

    function void forget_txn(axi_txn t);
      byte unsigned bytes[$];
      addr_t where[$];
      write_bytes(t, bytes, where);
      foreach (where[i]) forget(where[i]);
    endfunction
  endclass

  // EXCLUSIVE MONITOR
  // One reservation per target and slave-side ID, which is {source tile, master ID}
  class ref_exclusive;
    bit    valid[int];
    addr_t lo[int];
    addr_t hi[int];

    function int key(int target, int src, int id);
      return (target << 8) | (src << tmw_pkg::IdW) | id;
    endfunction

    function void reserve(int target, int src, int id, addr_t span_lo, addr_t span_hi);
      int k = key(target, src, id);
      valid[k] = 1'b1;
      lo[k] = span_lo;
      hi[k] = span_hi;
    endfunction

    function bit holds(int target, int src, int id, addr_t span_lo, addr_t span_hi);
      int k = key(target, src, id);
      return valid.exists(k) && valid[k] && lo[k] == span_lo && hi[k] == span_hi;
    endfunction

    function void clear_overlap(int target, addr_t span_lo, addr_t span_hi);
      foreach (valid[k]) begin
        if ((k >> 8) == target && valid[k] && lo[k] < span_hi && span_lo < hi[k]) valid[k] = 1'b0;
      end
    endfunction
  endclass

  // FABRIC STATE
  // Reachability of both legs of both algorithms under one fault map, and what the
  // end-to-end protocol makes of it.
  class ref_fabric;
    ref_fault_map_t map;
    ref_dr_table_t  dr;

    function new();
      set_map('0);
    endfunction

    function void set_map(ref_fault_map_t new_map);
      map = new_map;
      dr = compute_dr(map);
    endfunction

    function bit router_dead(int tile);
      return map.dead_router[tile];
    endfunction

    // The injecting NI checks the first hop with its own router's registers
    function bit first_hop_ok(int src, int dst, ref_alg_e alg);
      ref_step_t step;
      if (map.dead_router[src]) return 1'b0;
      if (src == dst) return 1'b1;
      step = route_step(x_of(src), y_of(src), dr[src], RefL, x_of(dst), y_of(dst), alg,
                        RefStateInit);
      return !step.unreachable;
    endfunction

    function bit reach(int src, int dst, ref_alg_e alg);
      ref_path_t path;
      if (map.dead_router[src] || map.dead_router[dst]) return 1'b0;
      if (src == dst) return 1'b1;
      path = walk(dr, src, dst, alg);
      return path.outcome == OutDelivered;
    endfunction

    function ref_alg_e other(ref_alg_e alg);
      return (alg == RefXy) ? RefYx : RefXy;
    endfunction

    // A non-critical response takes the algorithm opposite to that of the executed request
    // copy, or the request's own when the target router's registers rule the opposite out.
    function ref_alg_e response_alg(int src, int dst, ref_alg_e request_alg);
      return first_hop_ok(dst, src, other(request_alg)) ? other(request_alg) : request_alg;
    endfunction

    function bit attempt_ok(int src, int dst, ref_alg_e alg);
      return reach(src, dst, alg) && reach(dst, src, response_alg(src, dst, alg));
    endfunction

    // Possible outcomes of one piece: bit 0 delivered with the slave's answer, bit 1 SLVERR
    function logic [1:0] piece_outcome(int src, int dst, bit write, bit critical);
      logic [1:0] outcome = 2'b00;
      bit allowed_xy = first_hop_ok(src, dst, RefXy);
      bit allowed_yx = first_hop_ok(src, dst, RefYx);
      bit request_any;
      bit response_any;
      ref_alg_e first;
      ref_alg_e second;
      if (map.dead_router[src] || map.dead_router[dst]) return 2'b10;
      if (!allowed_xy && !allowed_yx) return 2'b10;
      if (critical) begin
        request_any = (allowed_xy && reach(src, dst, RefXy)) || (allowed_yx && reach(src, dst, RefYx));
        response_any = (first_hop_ok(dst, src, RefXy) && reach(dst, src, RefXy))
            || (first_hop_ok(dst, src, RefYx) && reach(dst, src, RefYx));
        return (request_any && response_any) ? 2'b01 : 2'b10;
      end
      // XY is preferred; a failure on XY sets its health bit, so later pieces start on YX
      for (int start = 0; start < 2; start++) begin
        first = ref_alg_e'(start);
        if (first == RefXy && !allowed_xy) continue;
        if (first == RefYx && allowed_xy && attempt_ok(src, dst, RefXy)) continue;
        if (attempt_ok(src, dst, first)) begin
          outcome[0] = 1'b1;
          continue;
        end
        second = first_hop_ok(src, dst, other(first)) ? other(first) : first;
        if (!attempt_ok(src, dst, second)) begin
          outcome[1] = 1'b1;
        end else if (!write && non_idempotent(dst) && reach(src, dst, first)) begin
          outcome[1] = 1'b1;  // executed once already, the resent read is refused
        end else begin
          outcome[0] = 1'b1;
        end
      end
      return outcome;
    endfunction

    // A leg sent on this state's route is cut by a later map that kills a router or link on it
    function bit path_cut(int src, int dst, ref_alg_e alg, ref_fault_map_t later);
      ref_path_t path;
      if (src == dst) return later.dead_router[src];
      path = walk(dr, src, dst, alg);
      if (path.outcome != OutDelivered) return 1'b0;
      if (later.dead_router[src]) return 1'b1;
      for (int hop = 0; hop < int'(path.hops); hop++) begin
        if (!hop_alive(later, int'(path.router[hop]), ref_port_e'(path.port[hop]))) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // FAULT HISTORY
  // A transaction can live under several fault maps, in the order they were in force. Each
  // attempt of a piece is sent under one of them, and its legs can be cut by any later one,
  // so a piece can fail in one map and have its resend fail in another.

  // Leg sent under states[h]: bit 0 it can arrive, bit 1 it can be lost
  function automatic logic [1:0] leg_outcome(ref_fabric states[$], int h, int src, int dst,
                                             ref_alg_e alg);
    logic [1:0] outcome = 2'b01;
    if (!states[h].reach(src, dst, alg)) return 2'b10;
    for (int j = h + 1; j < states.size(); j++) begin
      if (states[h].path_cut(src, dst, alg, states[j].map)) outcome[1] = 1'b1;
    end
    return outcome;
  endfunction

  // Attempt of a non-critical piece sent under states[i] on one algorithm: bit 0 answered,
  // bit 1 failed before it executed, bit 2 failed after it executed (its response lost)
  function automatic logic [2:0] attempt_outcome(ref_fabric states[$], int i, int src, int dst,
                                                 ref_alg_e alg);
    logic [2:0] outcome = 3'b000;
    logic [1:0] request = leg_outcome(states, i, src, dst, alg);
    outcome[1] = request[1];
    if (!request[0]) return outcome;
    for (int h = i; h < states.size(); h++) begin
      logic [1:0] response = leg_outcome(states, h, dst, src, states[h].response_alg(src, dst, alg));
      outcome[0] |= response[0];
      outcome[2] |= response[1];
    end
    return outcome;
  endfunction

  // Attempt of a critical piece under states[i]: one copy on every algorithm the source allows,
  // and the response of its execution on every algorithm the target allows
  function automatic logic [2:0] critical_outcome(ref_fabric states[$], int i, int src, int dst);
    logic [2:0] outcome = 3'b000;
    bit arrives = 1'b0;
    bit all_lost = 1'b1;
    for (int a = 0; a < 2; a++) begin
      logic [1:0] request;
      if (!states[i].first_hop_ok(src, dst, ref_alg_e'(a))) continue;
      request = leg_outcome(states, i, src, dst, ref_alg_e'(a));
      arrives |= request[0];
      all_lost &= request[1];
    end
    outcome[1] = all_lost;
    if (!arrives) return outcome;
    for (int h = i; h < states.size(); h++) begin
      bit back = 1'b0;
      bit none_back = 1'b1;
      for (int r = 0; r < 2; r++) begin
        logic [1:0] response;
        if (!states[h].first_hop_ok(dst, src, ref_alg_e'(r))) continue;
        response = leg_outcome(states, h, dst, src, ref_alg_e'(r));
        back |= response[0];
        none_back &= response[1];
      end
      outcome[0] |= back;
      outcome[2] |= none_back;
    end
    return outcome;
  endfunction

  // Possible outcomes of one piece over the states it lived under: bit 0 delivered with the
  // slave's answer, bit 1 SLVERR. xy_hint says that the source may already hold the health bit
  // of Extended-XY toward dst from a copy cut before the piece was accepted.
  //
  // With held set, one attempt of the piece may also fail before it executes without any fault,
  // because its copies waited in a congested mesh until they were late or expired at the
  // target. The other attempt is judged by the maps alone, so a held attempt ends the piece in
  // SLVERR only where a fault takes the other one.
  function automatic logic [1:0] piece_outcome_seq(ref_fabric states[$], int src, int dst,
                                                   bit write, bit critical, bit xy_hint,
                                                   bit held = 1'b0);
    logic [1:0] outcome = 2'b00;
    bit xy_failed = xy_hint || held;  // a held copy on Extended-XY times out and sets the bit
    bit refused_once = !write && non_idempotent(dst);
    for (int i = 0; i < states.size(); i++) begin
      bit allowed_xy = states[i].first_hop_ok(src, dst, RefXy);
      bit allowed_yx = states[i].first_hop_ok(src, dst, RefYx);
      logic [2:0] xy_try = 3'b000;
      if (states[i].router_dead(src) || !allowed_xy && !allowed_yx) begin
        outcome[1] = 1'b1;
        continue;
      end
      if (allowed_xy) begin
        xy_try = attempt_outcome(states, i, src, dst, RefXy);
        xy_failed |= xy_try[1] | xy_try[2];
      end
      for (int start = 0; start < 2; start++) begin
        ref_alg_e first = ref_alg_e'(start);
        logic [2:0] first_try;
        bit first_faulted;
        if (critical && start > 0) break;
        if (!critical) begin
          if (first == RefXy && !allowed_xy) continue;
          if (first == RefYx && !(allowed_yx && (!allowed_xy || xy_failed))) continue;
        end
        first_try = critical ? critical_outcome(states, i, src, dst)
            : (first == RefXy) ? xy_try : attempt_outcome(states, i, src, dst, first);
        first_faulted = first_try[1] | first_try[2];
        if (held) first_try[1] = 1'b1;
        outcome[0] |= first_try[0];
        if (!first_try[1] && !first_try[2]) continue;

        // The resend, on the other algorithm unless the source rules it out
        for (int j = i; j < states.size(); j++) begin
          ref_alg_e second = states[j].first_hop_ok(src, dst, states[j].other(first))
              ? states[j].other(first) : first;
          logic [2:0] second_try;
          if (states[j].router_dead(src)
              || !critical && !states[j].first_hop_ok(src, dst, second)) begin
            outcome[1] = 1'b1;
            continue;
          end
          second_try = critical ? critical_outcome(states, j, src, dst)
              : attempt_outcome(states, j, src, dst, second);
          if (held && first_faulted) second_try[1] = 1'b1;
          if (second_try[1] || second_try[2]) outcome[1] = 1'b1;
          if (second_try[0]) begin
            if (first_try[1]) outcome[0] = 1'b1;
            if (first_try[2]) begin
              if (refused_once) outcome[1] = 1'b1;
              else outcome[0] = 1'b1;
            end
          end
        end
      end
    end
    return outcome;
  endfunction

  // EXPECTED RESPONSE
  // What the slave answers when a piece reaches it, or DECERR outside every target's range.
  // Exclusive success is decided by the caller from its monitor.
  function automatic logic [3:0] slave_answer(axi_txn t, bit excl_holds);
    int dst = target_of(t.addr);
    int unsigned total = (t.len + 1) << t.size;
    addr_t lo, hi;
    if (dst < 0) return AllowDecErr;
    byte_span(t, lo, hi);
    if (target_of(lo) != dst || target_of(hi - 1) != dst) return AllowDecErr;
    if (slave_error(t.addr)) return AllowSlvErr;
    if (t.lock && total <= PieceBytes && !t.write) return AllowExOkay;
    if (t.lock && total <= PieceBytes && t.write) return excl_holds ? AllowExOkay : AllowOkay;
    return AllowOkay;
  endfunction

  // Responses a master may see for a transaction issued under the fabric state given
  function automatic logic [3:0] expected_resp(ref_fabric fabric, axi_txn t, bit excl_holds);
    logic [3:0] answer = slave_answer(t, excl_holds);
    logic [1:0] outcome;
    if (answer == AllowDecErr) return answer;
    outcome = fabric.piece_outcome(t.tile, target_of(t.addr), t.write, t.user);
    return (outcome[0] ? answer : 4'b0000) | (outcome[1] ? AllowSlvErr : 4'b0000);
  endfunction

  // The same over every fault state the transaction lived under, in order
  function automatic logic [3:0] expected_resp_seq(ref_fabric states[$], axi_txn t, bit excl_holds,
                                                   bit xy_hint, bit held = 1'b0);
    logic [3:0] answer = slave_answer(t, excl_holds);
    logic [1:0] outcome;
    if (answer == AllowDecErr) return answer;
    outcome = piece_outcome_seq(states, t.tile, target_of(t.addr), t.write, t.user, xy_hint,
                                held);
    return (outcome[0] ? answer : 4'b0000) | (outcome[1] ? AllowSlvErr : 4'b0000);
  endfunction

endpackage
