// Routing reference model: fault maps, domain registers, both algorithms and the routing class.
package tmw_ref_route_pkg;

  // MESH
  localparam int MeshX = 4;
  localparam int MeshY = 4;
  localparam int NumRouters = MeshX * MeshY;
  localparam int NumHLinks = (MeshX - 1) * MeshY;  // (x,y)-(x+1,y), index y*(MeshX-1)+x
  localparam int NumVLinks = MeshX * (MeshY - 1);  // (x,y)-(x,y+1), index y*MeshX+x
  localparam int NumLinks = NumHLinks + NumVLinks;
  localparam int NumFaults = NumRouters + NumLinks;  // single fault sites
  localparam int MaxHops = 24;

  typedef enum logic [2:0] {
    RefN = 3'd0,
    RefE = 3'd1,
    RefS = 3'd2,
    RefW = 3'd3,
    RefL = 3'd4
  } ref_port_e;

  typedef enum logic {
    RefXy = 1'b0,
    RefYx = 1'b1
  } ref_alg_e;

  // FAULT MAP AND DOMAIN REGISTERS
  typedef struct packed {
    logic [NumVLinks-1:0]  dead_v;
    logic [NumHLinks-1:0]  dead_h;
    logic [NumRouters-1:0] dead_router;
  } ref_fault_map_t;

  typedef logic [3:0][1:0] ref_dr_t;  // indexed by N, E, S, W
  typedef ref_dr_t [NumRouters-1:0] ref_dr_table_t;

  // ROUTE STATE
  typedef enum logic [1:0] {
    PhaseApproach = 2'd0,
    PhaseDetour   = 2'd1,
    PhaseFinal    = 2'd2
  } ref_phase_e;

  typedef struct packed {
    ref_phase_e phase;
    logic [1:0] lines;  // lines still to pass on the detour line
    ref_port_e  side;   // detour side
  } ref_state_t;

  localparam ref_state_t RefStateInit = '{phase: PhaseApproach, lines: 2'd0, side: RefL};

  typedef struct packed {
    ref_port_e  port;
    logic       unreachable;
    ref_state_t state;
  } ref_step_t;

  // PATHS
  typedef enum logic [1:0] {
    OutDelivered   = 2'd0,
    OutUnreachable = 2'd1,
    OutOffMesh     = 2'd2,  // model bug: a step left the mesh
    OutOverrun     = 2'd3   // model bug: no end within MaxHops
  } ref_outcome_e;

  // Early switch rules. The naive rule lets any westbound hop take class 1 and exists only
  // to show the case that the real rule avoids.
  typedef enum logic [1:0] {
    EarlyNever = 2'd0,
    EarlyRule  = 2'd1,
    EarlyNaive = 2'd2
  } ref_early_e;

  // Hop i leaves router[i] by port[i] on class cls[i] and reaches router[i+1].
  // in_port[i] and state[i] are what router[i] saw on arrival. early[i] is set when hop i may
  // take class 1 before its turn, and east_stop when the walk ended because a class 1 packet
  // asked for an east move.
  typedef struct packed {
    ref_outcome_e                             outcome;
    logic                                     east_stop;
    logic [MaxHops-1:0]                       early;
    logic [$clog2(MaxHops+1)-1:0]             hops;
    logic [MaxHops:0][3:0]                    router;
    logic [MaxHops:0][2:0]                    in_port;
    logic [MaxHops:0][$bits(ref_state_t)-1:0] state;
    logic [MaxHops-1:0][2:0]                  port;
    logic [MaxHops-1:0]                       cls;
  } ref_path_t;

  // Functions carry a pragma that keeps Verilator from inlining them at every call, which
  // otherwise multiplies the generated code and the testbench build time.

  // GEOMETRY
  function automatic int tile_of(int x, int y);
    return y * MeshX + x;
  endfunction

  function automatic int x_of(int tile);
    return tile % MeshX;
  endfunction

  function automatic int y_of(int tile);
    return tile / MeshX;
  endfunction

  function automatic ref_port_e opposite(ref_port_e port);
    /*verilator no_inline_task*/
    case (port)
      RefN: return RefS;
      RefE: return RefW;
      RefS: return RefN;
      RefW: return RefE;
      default: return RefL;
    endcase
  endfunction

  function automatic int step_x(ref_port_e port);
    return (port == RefE) ? 1 : (port == RefW) ? -1 : 0;
  endfunction

  function automatic int step_y(ref_port_e port);
    return (port == RefN) ? 1 : (port == RefS) ? -1 : 0;
  endfunction

  function automatic bit in_mesh(int x, int y);
    return x >= 0 && x < MeshX && y >= 0 && y < MeshY;
  endfunction

  // Neighbour tile, or -1 off the mesh
  function automatic int neighbour(int tile, ref_port_e port);
    /*verilator no_inline_task*/
    int nx = x_of(tile) + step_x(port);
    int ny = y_of(tile) + step_y(port);
    if (port == RefL || !in_mesh(nx, ny)) return -1;
    return tile_of(nx, ny);
  endfunction

  function automatic string port_name(ref_port_e port);
    /*verilator no_inline_task*/
    case (port)
      RefN: return "N";
      RefE: return "E";
      RefS: return "S";
      RefW: return "W";
      default: return "L";
    endcase
  endfunction

  function automatic string alg_name(ref_alg_e alg);
    /*verilator no_inline_task*/
    return (alg == RefXy) ? "XY" : "YX";
  endfunction

  function automatic string tile_name(int tile);
    /*verilator no_inline_task*/
    return $sformatf("(%0d,%0d)", x_of(tile), y_of(tile));
  endfunction

  // LINKS
  function automatic bit link_dead(ref_fault_map_t map, int tile, ref_port_e port);
    /*verilator no_inline_task*/
    int x = x_of(tile);
    int y = y_of(tile);
    case (port)
      RefE: return map.dead_h[y*(MeshX-1)+x];
      RefW: return map.dead_h[y*(MeshX-1)+x-1];
      RefN: return map.dead_v[y*MeshX+x];
      RefS: return map.dead_v[(y-1)*MeshX+x];
      default: return 1'b1;
    endcase
  endfunction

  // One hop is usable when it stays on the mesh and both link and far router are alive
  function automatic bit hop_alive(ref_fault_map_t map, int tile, ref_port_e port);
    /*verilator no_inline_task*/
    int next = neighbour(tile, port);
    if (next < 0) return 1'b0;
    if (map.dead_router[tile] || map.dead_router[next]) return 1'b0;
    return !link_dead(map, tile, port);
  endfunction

  // FAULT SITES
  // Sites 0..15 are routers, 16..27 horizontal links, 28..39 vertical links
  function automatic ref_fault_map_t add_fault(ref_fault_map_t map, int site);
    /*verilator no_inline_task*/
    ref_fault_map_t result = map;
    if (site < 0) return result;
    if (site < NumRouters) result.dead_router[site] = 1'b1;
    else if (site < NumRouters + NumHLinks) result.dead_h[site-NumRouters] = 1'b1;
    else result.dead_v[site-NumRouters-NumHLinks] = 1'b1;
    return result;
  endfunction

  function automatic ref_fault_map_t map_of(int site_a, int site_b);
    /*verilator no_inline_task*/
    return add_fault(add_fault('0, site_a), site_b);
  endfunction

  function automatic string site_name(int site);
    /*verilator no_inline_task*/
    int link;
    if (site < NumRouters) return $sformatf("router %s", tile_name(site));
    if (site < NumRouters + NumHLinks) begin
      link = site - NumRouters;
      return $sformatf("link %s-%s", tile_name(tile_of(link % (MeshX - 1), link / (MeshX - 1))),
                       tile_name(tile_of(link % (MeshX - 1) + 1, link / (MeshX - 1))));
    end
    link = site - NumRouters - NumHLinks;
    return $sformatf("link %s-%s", tile_name(link), tile_name(link + MeshX));
  endfunction

  function automatic string map_name(ref_fault_map_t map);
    /*verilator no_inline_task*/
    string text = "";
    for (int site = 0; site < NumFaults; site++) begin
      if (add_fault(map, site) == map) text = {text, (text == "") ? "" : " + ", site_name(site)};
    end
    return (text == "") ? "no fault" : text;
  endfunction

  // DOMAIN REGISTERS
  function automatic ref_dr_table_t compute_dr(ref_fault_map_t map);
    /*verilator no_inline_task*/
    ref_dr_table_t table_out = '0;
    for (int tile = 0; tile < NumRouters; tile++) begin
      if (map.dead_router[tile]) continue;
      for (int dir = 0; dir < 4; dir++) begin
        int count = 0;
        int at = tile;
        while (hop_alive(map, at, ref_port_e'(dir))) begin
          at = neighbour(at, ref_port_e'(dir));
          count++;
        end
        table_out[tile][dir] = 2'(count);
      end
    end
    return table_out;
  endfunction

  // ROUTING FUNCTION
  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic ref_step_t route_step(int x, int y, ref_dr_t dr, ref_port_e in_port, int dst_x,
                                           int dst_y, ref_alg_e alg, ref_state_t state);
    /*verilator no_inline_task*/
    ref_step_t result;
    int p, q, dst_p, dst_q, p_size;
    ref_port_e p_plus, p_minus, q_plus, q_minus;
    ref_port_e pdir, qdir, side, back, preferred;
    int premain, qremain;
    bit in_on_p;

    result.port = RefL;
    result.unreachable = 1'b1;
    result.state = state;

    // Axes
    if (alg == RefXy) begin
      p = x;
      q = y;
      dst_p = dst_x;
      dst_q = dst_y;
      p_size = MeshX;
      p_plus = RefE;
      p_minus = RefW;
      q_plus = RefN;
      q_minus = RefS;
    end else begin
      p = y;
      q = x;
      dst_p = dst_y;
      dst_q = dst_x;
      p_size = MeshY;
      p_plus = RefN;
      p_minus = RefS;
      q_plus = RefE;
      q_minus = RefW;
    end
    pdir = (dst_p > p) ? p_plus : p_minus;
    qdir = (dst_q > q) ? q_plus : q_minus;
    premain = abs_diff(dst_p, p);
    qremain = abs_diff(dst_q, q);
    in_on_p = (in_port == p_plus) || (in_port == p_minus);

    // Destination
    if (premain == 0 && qremain == 0) begin
      result.unreachable = 1'b0;
      return result;
    end

    case (state.phase)
      PhaseApproach: begin
        if (premain > 0) begin
          if (int'(dr[pdir]) >= premain) begin
            result.port = pdir;
            result.unreachable = 1'b0;
          end
        end else if (int'(dr[qdir]) >= qremain) begin
          result.port = qdir;
          result.unreachable = 1'b0;
          result.state.phase = PhaseFinal;
        end else if (in_port == RefL || in_on_p) begin
          if (in_port == RefL) begin
            preferred = (p_size - 1 - p >= p) ? p_plus : p_minus;
            side = (dr[preferred] == 0) ? opposite(preferred) : preferred;
          end else begin
            side = opposite(in_port);
          end
          if (dr[side] >= 1) begin
            result.port = side;
            result.unreachable = 1'b0;
            result.state.phase = PhaseDetour;
            result.state.lines = dr[qdir] + 2'd1;
            result.state.side = side;
          end
        end
      end

      PhaseDetour: begin
        back = opposite(state.side);
        if (state.lines > 0) begin
          if (qremain > 0 && dr[qdir] >= state.lines) begin
            result.port = qdir;
            result.unreachable = 1'b0;
            result.state.lines = state.lines - 2'd1;
          end
        end else if (dr[back] >= 1) begin
          result.port = back;
          result.unreachable = 1'b0;
          result.state.phase = PhaseFinal;
          result.state.lines = 2'd0;
          result.state.side = RefL;
        end else if (qremain > 0 && dr[qdir] >= 1) begin
          result.port = qdir;
          result.unreachable = 1'b0;
        end
      end

      PhaseFinal: begin
        if (qremain > 0 && int'(dr[qdir]) >= qremain) begin
          result.port = qdir;
          result.unreachable = 1'b0;
        end
      end

      default: ;
    endcase

    // Never out of the input port
    if (!result.unreachable && result.port != RefL && result.port == in_port) begin
      result.port = RefL;
      result.unreachable = 1'b1;
    end
    return result;
  endfunction

  // ROUTING CLASS
  function automatic bit class_after(bit cls_in, ref_port_e in_port, ref_port_e out_port);
    return cls_in || ((in_port == RefN || in_port == RefS) && out_port == RefW);
  endfunction

  // A class 1 packet never moves east, so a route that asks for it is unreachable
  function automatic ref_step_t route_step_class(int x, int y, ref_dr_t dr, ref_port_e in_port,
                                                 int dst_x, int dst_y, ref_alg_e alg,
                                                 ref_state_t state, bit cls);
    /*verilator no_inline_task*/
    ref_step_t result = route_step(x, y, dr, in_port, dst_x, dst_y, alg, state);
    if (cls && !result.unreachable && result.port == RefE) begin
      result.port = RefL;
      result.unreachable = 1'b1;
    end
    return result;
  endfunction

  // EARLY SWITCH
  // Whether the hop that leaves by port and reaches the router at (next_x, next_y), whose
  // registers are next_dr, may take class 1 before the packet turns into west. Every move
  // left to the packet must be west, north or south under any registers it has not seen.
  // Extended-YX never moves east once its next router lies at or east of the destination
  // column. Extended-XY may still detour east of a blocked column, so it switches only where
  // the next router's registers show that the rest is one clear leg: along the destination
  // column toward the destination, or west along the destination row.
  function automatic bit early_allowed(int next_x, int next_y, ref_dr_t next_dr, ref_port_e port,
                                       int dst_x, int dst_y, ref_alg_e alg, ref_early_e rule);
    /*verilator no_inline_task*/
    ref_port_e toward_row = (dst_y > next_y) ? RefN : RefS;
    bit in_column;
    bit in_row;
    if (port == RefE || port == RefL) return 1'b0;
    case (rule)
      EarlyRule: begin
        if (alg == RefYx) return next_x >= dst_x;
        in_column = next_x == dst_x && int'(next_dr[toward_row]) >= abs_diff(dst_y, next_y);
        in_row = next_y == dst_y && next_x >= dst_x && int'(next_dr[RefW]) >= next_x - dst_x;
        return in_column || in_row;
      end
      EarlyNaive: return port == RefW;
      default: return 1'b0;
    endcase
  endfunction

  // PATH WALK
  // With switch_hop at or above 0 the packet takes class 1 at that hop when the rule allows
  // it there. The output ports do not depend on the class, except that a class 1 packet that
  // asks for an east move ends with the unreachable verdict.
  function automatic ref_path_t walk(ref_dr_table_t dr_table, int src, int dst, ref_alg_e alg,
                                     int switch_hop = -1, ref_early_e rule = EarlyRule);
    /*verilator no_inline_task*/
    ref_path_t path = '0;
    ref_state_t state = RefStateInit;
    ref_port_e in_port = RefL;
    ref_step_t step;
    bit cls = 1'b0;
    int at = src;
    int hops = 0;
    int next;

    path.outcome = OutOverrun;
    path.router[0] = 4'(src);
    for (int guard = 0; guard <= MaxHops; guard++) begin
      path.in_port[hops] = in_port;
      path.state[hops] = state;
      step = route_step_class(x_of(at), y_of(at), dr_table[at], in_port, x_of(dst), y_of(dst),
                              alg, state, cls);
      if (step.unreachable) begin
        step = route_step(x_of(at), y_of(at), dr_table[at], in_port, x_of(dst), y_of(dst), alg,
                          state);
        path.outcome = OutUnreachable;
        path.east_stop = !step.unreachable && step.port == RefE;
        break;
      end
      if (step.port == RefL) begin
        path.outcome = OutDelivered;
        break;
      end
      if (hops == MaxHops) break;
      if (neighbour(at, step.port) < 0) begin
        path.outcome = OutOffMesh;
        break;
      end
      next = neighbour(at, step.port);
      cls = class_after(cls, in_port, step.port);
      path.early[hops] = early_allowed(x_of(next), y_of(next), dr_table[next], step.port,
                                       x_of(dst), y_of(dst), alg, rule);
      if (hops == switch_hop && path.early[hops]) cls = 1'b1;
      path.port[hops] = step.port;
      path.cls[hops] = cls;
      at = next;
      hops++;
      path.router[hops] = 4'(at);
      in_port = opposite(step.port);
      state = step.state;
    end
    path.hops = hops[$bits(path.hops)-1:0];
    return path;
  endfunction

  // REACHABILITY
  function automatic bit reachable(ref_fault_map_t map, int src, int dst, ref_alg_e alg);
    /*verilator no_inline_task*/
    ref_path_t path;
    if (map.dead_router[src] || map.dead_router[dst]) return 1'b0;
    path = walk(compute_dr(map), src, dst, alg);
    return path.outcome == OutDelivered;
  endfunction

  // A pair counts as delivered with an early switch only when every class choice that the rule
  // allows delivers it, because the allocator may take either class at every such hop.
  function automatic bit delivered_any_class(ref_dr_table_t dr_table, int src, int dst,
                                             ref_alg_e alg, ref_early_e rule);
    /*verilator no_inline_task*/
    ref_path_t path = walk(dr_table, src, dst, alg, -1, rule);
    if (path.outcome != OutDelivered) return 1'b0;
    for (int hop = 0; hop < int'(path.hops); hop++) begin
      if (!path.early[hop] || path.cls[hop]) continue;
      if (walk(dr_table, src, dst, alg, hop, rule).outcome != OutDelivered) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Bit dst of entry src is set when src reaches dst
  function automatic logic [NumRouters-1:0][NumRouters-1:0] reach_matrix(ref_fault_map_t map,
                                                                         ref_alg_e alg);
    /*verilator no_inline_task*/
    logic [NumRouters-1:0][NumRouters-1:0] matrix = '0;
    ref_dr_table_t dr_table = compute_dr(map);
    ref_path_t path;
    for (int src = 0; src < NumRouters; src++) begin
      for (int dst = 0; dst < NumRouters; dst++) begin
        if (map.dead_router[src] || map.dead_router[dst]) continue;
        path = walk(dr_table, src, dst, alg);
        matrix[src][dst] = (path.outcome == OutDelivered);
      end
    end
    return matrix;
  endfunction

  function automatic string path_text(ref_path_t path);
    /*verilator no_inline_task*/
    string text = tile_name(int'(path.router[0]));
    for (int hop = 0; hop < int'(path.hops); hop++) begin
      text = {text, " ", tile_name(int'(path.router[hop+1]))};
    end
    return text;
  endfunction

  function automatic string class_text(ref_path_t path);
    /*verilator no_inline_task*/
    string text = "";
    for (int hop = 0; hop < int'(path.hops); hop++) begin
      text = {text, (hop == 0) ? "" : " ", path.cls[hop] ? "1" : "0"};
    end
    return text;
  endfunction

  // FAULT SWEEP
  // Entry n of the sweep: the single sites 0 to 39 in order, then 200 different two-fault
  // maps drawn by a 32-bit xorshift from SweepSeed. The same draw says whether the two faults
  // of a map appear in one cycle or apart. The top-level sweep and the routing model's sweep
  // both take their maps from here.
  localparam int SweepSingles = NumFaults;
  localparam int SweepDoubles = 200;
  localparam int SweepMaps = SweepSingles + SweepDoubles;
  localparam logic [31:0] SweepSeed = 32'h5EED_2026;

  typedef struct packed {
    logic [7:0] site_a;
    logic [7:0] site_b;  // 8'hff for a single fault
    logic       apart;   // second fault injected later than the first
  } ref_sweep_t;

  function automatic logic [31:0] xorshift32(logic [31:0] state);
    logic [31:0] next = state;
    next ^= next << 13;
    next ^= next >> 17;
    next ^= next << 5;
    return next;
  endfunction

  function automatic ref_sweep_t sweep_entry(int n);
    /*verilator no_inline_task*/
    logic [31:0] state = SweepSeed;
    bit taken[NumFaults][NumFaults];
    int found = SweepSingles - 1;
    ref_sweep_t entry = '{site_a: 8'(n), site_b: 8'hff, apart: 1'b0};
    if (n < SweepSingles) return entry;
    while (found < n) begin
      int a;
      int b;
      state = xorshift32(state);
      a = int'(state % NumFaults);
      b = int'((state >> 8) % NumFaults);
      if (a == b) continue;
      if (a > b) begin
        int swap = a;
        a = b;
        b = swap;
      end
      if (taken[a][b]) continue;
      taken[a][b] = 1'b1;
      found++;
      entry = '{site_a: 8'(a), site_b: 8'(b), apart: state[24]};
    end
    return entry;
  endfunction

  function automatic ref_fault_map_t sweep_map(int n);
    /*verilator no_inline_task*/
    ref_sweep_t entry = sweep_entry(n);
    return map_of(int'(entry.site_a), (entry.site_b == 8'hff) ? -1 : int'(entry.site_b));
  endfunction

endpackage
