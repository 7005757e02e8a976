// Cycle-based test of the VC and switch allocators against a model of fronts, credits and arbitration.
module tb_alloc;
  import tmw_pkg::*;

  localparam int MaxFlits = 5;
  localparam int CreditDelay = 6;
  localparam int TopQos = NumQos - 1;
  localparam int PhaseCycles = 2000;
  localparam int DrainCycles = 20000;
  localparam int WatchdogCycles = 1000000;
  localparam int MaxErrors = 10;
  // Cycles that a front eligible at the top level may go without a grant, the
  // bound of the allocator note
  localparam int ProgressSlack = NumPorts * NumVcs - 1;
  localparam int SwapPackets = 40;
  localparam int SwapLimit = 300;  // cycles a swap packet may take before the test gives up

  typedef struct {
    bit head;
    bit tail;
    int out_port;
    int out_vc;
    bit early;
    int qos;
    int packet;
  } flit_m_t;

  // DUT
  logic                                 clk = 1'b0;
  logic                                 rst_n;
  vc_front_t [NumPorts-1:0][NumVcs-1:0] front;
  logic      [NumPorts-1:0][NumVcs-1:0] has_credit;
  logic      [NumPorts-1:0]             out_dead;
  logic      [NumPorts-1:0]             cfg_pending;
  logic      [         7:0]             age_threshold;
  logic      [NumPorts-1:0][NumVcs-1:0] vc_ready;
  logic      [NumPorts-1:0][NumVcs-1:0] vc_grant;
  logic      [NumPorts-1:0]             in_grant;
  logic      [NumPorts-1:0][   VcW-1:0] in_grant_vc;
  logic      [NumPorts-1:0]             out_grant;
  logic      [NumPorts-1:0][   VcW-1:0] out_grant_vc;
  logic      [NumPorts-1:0]             xbar_sel_valid;
  port_e     [NumPorts-1:0]             xbar_sel;

  always #5 clk = ~clk;

  vc_front_t [NumPorts-1:0][NumVcs-1:0] front_chosen;
  logic      [NumPorts-1:0][NumVcs-1:0] out_class;

  // The input units give the port and message class of each front a second
  // time, one-hot
  logic [NumPorts-1:0][NumVcs-1:0][NumPorts-1:0][NumVcs/2-1:0] front_dest;

  always_comb begin
    front_dest = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (front[p][v].out_port == port_e'(o)) front_dest[p][v][o][front[p][v].out_vc[1]] = 1'b1;
        end
      end
    end
  end

  tmw_vc_alloc u_vc_alloc (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .front_i     (front),
    .dest_i      (front_dest),
    .has_credit_i(has_credit),
    .front_o     (front_chosen),
    .out_class_o (out_class),
    .vc_grant_i  (vc_grant),
    .vc_ready_o  (vc_ready)
  );

  tmw_sw_alloc u_sw_alloc (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .front_i         (front_chosen),
    .dest_i          (front_dest),
    .has_credit_i    (has_credit),
    .out_dead_i      (out_dead),
    .cfg_pending_i   (cfg_pending),
    .age_threshold_i (age_threshold),
    .vc_ready_i      (vc_ready),
    .vc_grant_o      (vc_grant),
    .in_grant_o      (in_grant),
    .in_grant_vc_o   (in_grant_vc),
    .out_grant_o     (out_grant),
    .out_grant_vc_o  (out_grant_vc),
    .xbar_sel_valid_o(xbar_sel_valid),
    .xbar_sel_o      (xbar_sel)
  );

  // MODEL STATE
  flit_m_t buffer[NumPorts][NumVcs][$];
  int gen_left[NumPorts][NumVcs];  // flits still to arrive of the current packet
  int gen_len[NumPorts][NumVcs];
  int gen_port[NumPorts][NumVcs];
  int gen_vc[NumPorts][NumVcs];
  int gen_qos[NumPorts][NumVcs];
  bit gen_early[NumPorts][NumVcs];
  int choice[NumPorts][NumVcs];  // class offered to an early head, from the previous cycle
  bit refused[NumPorts][NumVcs];  // early head at the front and not granted in the last cycle
  int taken_vc[NumPorts][NumVcs];  // output VC of the packet whose head was granted
  int gen_packet[NumPorts][NumVcs];
  int owner[NumPorts][NumVcs];  // [output][out vc]: input VC id or -1
  int credits[NumPorts][NumVcs];
  int credit_due[$];  // cycle * 64 + output * 8 + out vc
  bit dead[NumPorts];
  bit cfg[NumPorts];
  int age_m[NumPorts][NumVcs];  // cycles valid and not granted
  int eligible_wait[NumPorts][NumVcs];  // cycles eligible at the top level
  int last_in[NumPorts][NumQos];  // last winner per input and level
  int last_out[NumPorts][NumQos];
  int threshold_prev;
  int next_packet;
  int cyc;

  // Stimulus knobs, set per phase
  int arrive_pct;
  int new_packet_pct;
  int credit_extra;
  int cfg_pct;
  int top_qos_pct;
  int early_pct;
  bit generate_on;

  // Results
  int errors;
  longint grants;
  longint head_grants;
  longint dead_grants;
  longint cfg_blocks;
  longint aged_grants;
  longint packets_done;
  longint early_grants[2];  // early heads granted in class 0 and class 1
  int max_eligible_wait;
  int max_wait;
  bit last_out_grant[NumPorts];
  int last_out_input[NumPorts];
  string test_name;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= MaxErrors) $fatal(1, "FAIL %s: too many errors", test_name);
  endtask

  function automatic int vc_id(int p, int v);
    return p * NumVcs + v;
  endfunction

  // RESET
  task automatic reset_all();
    rst_n = 1'b0;
    front = '0;
    has_credit = '0;
    out_dead = '0;
    cfg_pending = '0;
    age_threshold = 8'd8;
    threshold_prev = 8;
    for (int p = 0; p < NumPorts; p++) begin
      dead[p] = 1'b0;
      cfg[p] = 1'b0;
      last_out_grant[p] = 1'b0;
      last_out_input[p] = 0;
      for (int l = 0; l < NumQos; l++) begin
        last_in[p][l]  = -1;
        last_out[p][l] = -1;
      end
      for (int v = 0; v < NumVcs; v++) begin
        buffer[p][v].delete();
        gen_left[p][v] = 0;
        owner[p][v] = -1;
        credits[p][v] = VcDepth;
        age_m[p][v] = 0;
        eligible_wait[p][v] = 0;
        choice[p][v] = 1;
        refused[p][v] = 1'b0;
        taken_vc[p][v] = 0;
      end
    end
    credit_due.delete();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // FRONT GENERATION
  task automatic start_packet(int p, int v, int out_port, int out_vc, int qos, int len);
    gen_left[p][v] = len;
    gen_len[p][v] = len;
    gen_port[p][v] = out_port;
    gen_vc[p][v] = out_vc;
    gen_qos[p][v] = qos;
    gen_packet[p][v] = next_packet++;
    // Only a class-0 head toward N, S or W may switch early
    gen_early[p][v] = out_vc % 2 == 0 && out_port inside {int'(PortN), int'(PortS), int'(PortW)}
        && $urandom_range(99) < early_pct;
  endtask

  task automatic arrive(int p, int v);
    flit_m_t f;
    f.head = gen_left[p][v] == gen_len[p][v];
    f.tail = gen_left[p][v] == 1;
    f.out_port = gen_port[p][v];
    f.out_vc = gen_vc[p][v];
    f.early = f.head && gen_early[p][v];
    f.qos = gen_qos[p][v];
    f.packet = gen_packet[p][v];
    buffer[p][v].push_back(f);
    gen_left[p][v]--;
  endtask

  task automatic random_arrivals();
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (gen_left[p][v] == 0 && generate_on && $urandom_range(99) < new_packet_pct) begin
          start_packet(p, v, $urandom_range(NumPorts - 1), $urandom_range(NumVcs - 1),
                       ($urandom_range(99) < top_qos_pct) ? TopQos : $urandom_range(TopQos),
                       $urandom_range(MaxFlits, 1));
        end
        if (gen_left[p][v] > 0 && buffer[p][v].size() < VcDepth && $urandom_range(
                99
            ) < arrive_pct) begin
          arrive(p, v);
        end
      end
    end
  endtask

  // DRIVE
  task automatic drive();
    for (int i = credit_due.size() - 1; i >= 0; i--) begin
      if (credit_due[i] / 64 <= cyc) begin
        credits[(credit_due[i]/8)%8][credit_due[i]%8]++;
        credit_due.delete(i);
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      out_dead[o] = dead[o];
      cfg_pending[o] = cfg[o];
      for (int w = 0; w < NumVcs; w++) begin
        if (credits[o][w] > VcDepth || credits[o][w] < 0) fail($sformatf("credit model broken"));
        // A dead output's counters are stale, the allocator must not look at them
        has_credit[o][w] = dead[o] ? 1'($urandom()) : credits[o][w] > 0;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        front[p][v] = '0;
        if (buffer[p][v].size() > 0) begin
          front[p][v].valid = 1'b1;
          front[p][v].head = buffer[p][v][0].head;
          front[p][v].tail = buffer[p][v][0].tail;
          front[p][v].out_port = port_e'(buffer[p][v][0].out_port);
          front[p][v].out_vc = VcW'(buffer[p][v][0].out_vc);
          front[p][v].early = buffer[p][v][0].early;
          front[p][v].qos = QosW'(buffer[p][v][0].qos);
        end else begin
          // Idle fronts carry noise in every field but valid
          front[p][v].head = 1'($urandom());
          front[p][v].tail = 1'($urandom());
          front[p][v].out_port = port_e'($urandom_range(NumPorts - 1));
          front[p][v].out_vc = VcW'($urandom());
          front[p][v].early = 1'($urandom());
          front[p][v].qos = QosW'($urandom());
        end
      end
    end
  endtask

  // REFERENCE ALLOCATION
  // The output VC that the front of an input VC asks for: an early head the
  // class of the choice, a body or tail flit the VC its head took
  function automatic int model_vc(int p, int v);
    flit_m_t f = buffer[p][v][0];
    if (!f.head) return taken_vc[p][v];
    if (f.early) return f.out_vc / 2 * 2 + choice[p][v];
    return f.out_vc;
  endfunction

  // The choice of the next cycle: class 1 when its VC is free with a credit
  // in this cycle, else class 0 when that one is, else unchanged. An empty
  // VC and an early head refused in the last cycle keep the choice they have.
  function automatic int model_choice(int p, int v);
    int o = int'(front[p][v].out_port);
    int base = int'(front[p][v].out_vc) / 2 * 2;
    if (!front[p][v].valid || refused[p][v]) return choice[p][v];
    if (o >= NumPorts) return choice[p][v];
    if (owner[o][base+1] < 0 && has_credit[o][base+1]) return 1;
    if (owner[o][base] < 0 && has_credit[o][base]) return 0;
    return choice[p][v];
  endfunction

  function automatic bit model_eligible(int p, int v);
    flit_m_t f;
    int      w;
    if (buffer[p][v].size() == 0) return 1'b0;
    f = buffer[p][v][0];
    w = model_vc(p, v);
    if (cfg[f.out_port]) return 1'b0;
    if (!dead[f.out_port] && credits[f.out_port][w] == 0) return 1'b0;
    if (f.head) return owner[f.out_port][w] < 0;
    return owner[f.out_port][w] == vc_id(p, v);
  endfunction

  function automatic int model_level(int p, int v);
    if (age_m[p][v] > threshold_prev) return TopQos;
    return buffer[p][v][0].qos;
  endfunction

  // Highest level among requesters, then the first requester after the
  // last winner of that level, in circular order.
  function automatic int round_robin(int n, bit req[NumPorts], int lvl[NumPorts], int last[NumQos],
                                     output int top);
    top = -1;
    for (int i = 0; i < n; i++) if (req[i] && lvl[i] > top) top = lvl[i];
    if (top < 0) return -1;
    for (int k = 1; k <= n; k++) begin
      int i = (last[top] + k) % n;
      if (req[i] && lvl[i] == top) return i;
    end
    return -1;
  endfunction

  // CHECK AND UPDATE
  task automatic check_cycle();
    bit elig    [NumPorts] [NumVcs];
    int lvl     [NumPorts] [NumVcs];
    int pick    [NumPorts];
    int pick_top[NumPorts];
    int win     [NumPorts];
    int win_top [NumPorts];
    bit granted [NumPorts] [NumVcs];
    int taker   [NumPorts];
    int want_vc [NumPorts] [NumVcs];
    int choice_next[NumPorts][NumVcs];

    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        elig[p][v] = model_eligible(p, v);
        lvl[p][v] = elig[p][v] ? model_level(p, v) : 0;
        granted[p][v] = 1'b0;
        want_vc[p][v] = buffer[p][v].size() > 0 ? model_vc(p, v) : 0;
        choice_next[p][v] = model_choice(p, v);
      end
    end

    // reference input stage
    for (int p = 0; p < NumPorts; p++) begin
      bit req[NumPorts];
      int l  [NumPorts];
      for (int v = 0; v < NumPorts; v++) begin
        req[v] = (v < NumVcs) ? elig[p][v] : 1'b0;
        l[v]   = (v < NumVcs) ? lvl[p][v] : 0;
      end
      pick[p] = round_robin(NumVcs, req, l, last_in[p], pick_top[p]);
    end

    // reference output stage
    for (int o = 0; o < NumPorts; o++) begin
      bit req[NumPorts];
      int l  [NumPorts];
      for (int p = 0; p < NumPorts; p++) begin
        req[p] = pick[p] >= 0 && buffer[p][pick[p]][0].out_port == o;
        l[p]   = (pick[p] >= 0) ? lvl[p][pick[p]] : 0;
      end
      win[o] = round_robin(NumPorts, req, l, last_out[o], win_top[o]);
    end

    // crossbar select is the previous cycle's grant
    for (int o = 0; o < NumPorts; o++) begin
      if (xbar_sel_valid[o] !== last_out_grant[o]) begin
        fail($sformatf(
             "output %0d: xbar_sel_valid %0b, expected %0b", o, xbar_sel_valid[o], last_out_grant[o]
             ));
      end else if (last_out_grant[o] && int'(xbar_sel[o]) != last_out_input[o]) begin
        fail($sformatf("output %0d: xbar_sel %0d, expected %0d", o, xbar_sel[o], last_out_input[o]
             ));
      end
    end

    // grant legality, independent of the reference arbitration
    for (int o = 0; o < NumPorts; o++) taker[o] = -1;
    for (int p = 0; p < NumPorts; p++) begin
      int v;
      flit_m_t f;
      if (in_grant[p] !== 1'b1) begin
        if (in_grant[p] !== 1'b0) fail($sformatf("input %0d: grant is %b", p, in_grant[p]));
        if (vc_grant[p] != '0) fail($sformatf("input %0d: vc_grant without in_grant", p));
        continue;
      end
      v = int'(in_grant_vc[p]);
      if (buffer[p][v].size() == 0) begin
        fail($sformatf("input %0d vc %0d: granted with no front", p, v));
        continue;
      end
      if (vc_grant[p] != (NumVcs'(1) << v)) fail($sformatf("input %0d: vc_grant mismatch", p));
      f = buffer[p][v][0];
      granted[p][v] = 1'b1;
      if (taker[f.out_port] >= 0) begin
        fail($sformatf("output %0d: granted to inputs %0d and %0d", f.out_port, taker[f.out_port], p
             ));
      end
      taker[f.out_port] = p;
      if (out_grant[f.out_port] !== 1'b1) begin
        fail($sformatf("input %0d granted toward output %0d without an output grant", p, f.out_port
             ));
      end else if (int'(out_grant_vc[f.out_port]) != want_vc[p][v]) begin
        fail($sformatf(
             "output %0d: out vc %0d, front wants %0d",
             f.out_port,
             out_grant_vc[f.out_port],
             want_vc[p][v]
             ));
      end
      if (cfg[f.out_port])
        fail($sformatf("output %0d: data grant with a config flit pending", f.out_port));
      if (!dead[f.out_port] && credits[f.out_port][want_vc[p][v]] <= 0) begin
        fail($sformatf("output %0d vc %0d: grant without credit", f.out_port, want_vc[p][v]));
      end
      if (f.head && owner[f.out_port][want_vc[p][v]] >= 0) begin
        fail($sformatf(
             "output %0d vc %0d: head of input %0d vc %0d while owned by %0d",
             f.out_port,
             want_vc[p][v],
             p,
             v,
             owner[f.out_port][want_vc[p][v]]
             ));
      end
      if (!f.head && owner[f.out_port][want_vc[p][v]] != vc_id(p, v)) begin
        fail($sformatf(
             "output %0d vc %0d: body of input %0d vc %0d interleaved, owner %0d",
             f.out_port,
             want_vc[p][v],
             p,
             v,
             owner[f.out_port][want_vc[p][v]]
             ));
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (out_grant[o] === 1'b1 && taker[o] < 0) begin
        fail($sformatf("output %0d: grant with no input granted toward it", o));
      end else if (out_grant[o] !== 1'b1 && out_grant[o] !== 1'b0) begin
        fail($sformatf("output %0d: grant is %b", o, out_grant[o]));
      end
    end

    // exact match with the reference arbitration
    for (int o = 0; o < NumPorts; o++) begin
      if ((win[o] >= 0) != (out_grant[o] === 1'b1)) begin
        fail($sformatf("output %0d: grant %0b, reference %0b", o, out_grant[o], win[o] >= 0));
      end else if (win[o] >= 0 && taker[o] != win[o]) begin
        fail($sformatf("output %0d: granted input %0d, reference input %0d", o, taker[o], win[o]));
      end else if (win[o] >= 0 && int'(in_grant_vc[win[o]]) != pick[win[o]]) begin
        fail(
            $sformatf(
            "input %0d: granted vc %0d, reference vc %0d", win[o], in_grant_vc[win[o]], pick[win[o]]
            ));
      end
    end

    // update from the design's grants, which are legal if no error was raised
    for (int o = 0; o < NumPorts; o++) begin
      last_out_grant[o] = out_grant[o];
      last_out_input[o] = taker[o];
      if (win[o] >= 0) last_out[o][win_top[o]] = win[o];
      if (cfg[o]) cfg_blocks++;
    end

    // an input pick that lost stays first at its level
    for (int p = 0; p < NumPorts; p++) begin
      if (pick[p] < 0) continue;
      last_in[p][pick_top[p]] = pick[p] - 1;
      for (int o = 0; o < NumPorts; o++) if (win[o] == p) last_in[p][pick_top[p]] = pick[p];
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (granted[p][v]) begin
          flit_m_t f = buffer[p][v].pop_front();
          f.out_vc = want_vc[p][v];
          if (f.head && !f.tail) taken_vc[p][v] = f.out_vc;
          if (f.early) early_grants[f.out_vc%2]++;
          grants++;
          if (f.head) head_grants++;
          if (dead[f.out_port]) dead_grants++;
          if (age_m[p][v] > threshold_prev) aged_grants++;
          if (f.tail) packets_done++;
          if (f.head && !f.tail) owner[f.out_port][f.out_vc] = vc_id(p, v);
          if (f.tail && !f.head) owner[f.out_port][f.out_vc] = -1;
          if (!dead[f.out_port]) begin
            credits[f.out_port][f.out_vc]--;
            credit_due.push_back((cyc + CreditDelay + $urandom_range(credit_extra
                                 )) * 64 + f.out_port * 8 + f.out_vc);
          end
          age_m[p][v] = 0;
          eligible_wait[p][v] = 0;
        end else if (buffer[p][v].size() > 0) begin
          age_m[p][v]++;
          if (age_m[p][v] > max_wait) max_wait = age_m[p][v];
          if (elig[p][v] && lvl[p][v] == TopQos) eligible_wait[p][v]++;
          else eligible_wait[p][v] = 0;
          if (eligible_wait[p][v] > max_eligible_wait) max_eligible_wait = eligible_wait[p][v];
          if (eligible_wait[p][v] > ProgressSlack) begin
            fail($sformatf(
                 "input %0d vc %0d: eligible at the top level for %0d cycles",
                 p,
                 v,
                 eligible_wait[p][v]
                 ));
          end
        end else begin
          age_m[p][v] = 0;
          eligible_wait[p][v] = 0;
        end
      end
    end
    threshold_prev = int'(age_threshold);
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        choice[p][v] = choice_next[p][v];
        refused[p][v] = !granted[p][v] && buffer[p][v].size() > 0 && buffer[p][v][0].head
            && buffer[p][v][0].early;
      end
    end
  endtask

  // One clock cycle: drive after the edge, check before the next one
  task automatic step();
    drive();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #1;
    cyc++;
    if (cyc > WatchdogCycles) $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cyc);
  endtask

  function automatic bit model_idle();
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (buffer[p][v].size() > 0 || gen_left[p][v] > 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // RANDOM TEST
  task automatic random_phase();
    int thresholds[6] = '{0, 1, 3, 8, 64, 255};
    bit congested = $urandom_range(3) == 0;
    arrive_pct = $urandom_range(100, 30);
    new_packet_pct = $urandom_range(100, 5);
    credit_extra = congested ? $urandom_range(40, 4) : 0;
    cfg_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(15);
    top_qos_pct = $urandom_range(60);
    early_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(100);
    age_threshold = 8'(thresholds[$urandom_range(5)]);
    for (int o = 0; o < NumPorts; o++) begin
      bit now_dead = $urandom_range(7) == 0;
      if (dead[o] && !now_dead) begin
        // Revived output: fresh counters, credits of drained flits never return
        for (int w = 0; w < NumVcs; w++) credits[o][w] = VcDepth;
        for (int i = credit_due.size() - 1; i >= 0; i--) begin
          if ((credit_due[i] / 8) % 8 == o) credit_due.delete(i);
        end
      end
      dead[o] = now_dead;
    end
    $display(
        "phase at cycle %0d: arrive %0d%% new %0d%% credit delay +%0d cfg %0d%% top %0d%% threshold %0d dead %b",
        cyc, arrive_pct, new_packet_pct, credit_extra, cfg_pct, top_qos_pct, age_threshold, {
        dead[4], dead[3], dead[2], dead[1], dead[0]});
    repeat (PhaseCycles) begin
      random_arrivals();
      for (int o = 0; o < NumPorts; o++) begin
        // A pending config flit leaves in the cycle after the one it blocked
        cfg[o] = !cfg[o] && $urandom_range(99) < cfg_pct;
      end
      step();
    end
  endtask

  task automatic drain();
    int start = cyc;
    generate_on  = 1'b0;
    credit_extra = 0;
    arrive_pct   = 100;
    for (int o = 0; o < NumPorts; o++) cfg[o] = 1'b0;
    while (!model_idle()) begin
      random_arrivals();
      step();
      if (cyc - start > DrainCycles) begin
        fail("drain did not finish");
        break;
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        if (owner[o][w] >= 0) fail($sformatf("output %0d vc %0d still owned after drain", o, w));
      end
    end
    $display("drained in %0d cycles", cyc - start);
  endtask

  task automatic run_random(int phases);
    generate_on = 1'b1;
    for (int i = 0; i < phases; i++) random_phase();
    drain();
    $display("grants %0d heads %0d packets %0d to dead outputs %0d aged %0d config cycles %0d",
             grants, head_grants, packets_done, dead_grants, aged_grants, cfg_blocks);
    $display("early heads granted in class 0: %0d, in class 1: %0d", early_grants[0],
             early_grants[1]);
    $display(
        "longest wait %0d cycles, longest eligible wait at the top level %0d cycles (limit %0d)",
        max_wait, max_eligible_wait, ProgressSlack);
    if (head_grants < 1000 || dead_grants == 0 || aged_grants == 0 || cfg_blocks == 0
        || early_grants[0] == 0 || early_grants[1] == 0) begin
      fail("random test missed a case it is meant to reach");
    end
  endtask

  // DR-9
  // A QoS-0 packet holds output W, VC 0, from input E. Its body flits then meet a
  // saturating QoS-3 stream from the same input to the same output, and a
  // second one from input N. The tail must leave within the age bound.
  task automatic run_dr9(int threshold, int len);
    localparam int LowIn = int'(PortE);
    localparam int LowVc = 0;
    localparam int Out = int'(PortW);
    int head_cycle;
    int tail_cycle;
    int low_packet;
    int bound;
    int per_flit;

    reset_all();
    age_threshold = 8'(threshold);
    threshold_prev = threshold;
    arrive_pct = 100;
    generate_on = 1'b0;
    credit_extra = 0;
    early_pct = 0;
    start_packet(LowIn, LowVc, Out, 0, 0, len);
    low_packet = gen_packet[LowIn][LowVc];
    arrive(LowIn, LowVc);
    head_cycle = -1;
    tail_cycle = -1;
    for (int n = 0; n < 100000 && tail_cycle < 0; n++) begin
      // The head goes alone, then the streams start and refill at once.
      if (n > 0) begin
        while (gen_left[LowIn][LowVc] > 0) arrive(LowIn, LowVc);
        for (int i = 0; i < 2; i++) begin
          if (gen_left[LowIn][1] == 0) start_packet(LowIn, 1, Out, 1, TopQos, MaxFlits);
          if (gen_left[int'(PortN)][3] == 0) begin
            start_packet(int'(PortN), 3, Out, 2, TopQos, MaxFlits);
          end
          if (buffer[LowIn][1].size() < VcDepth) arrive(LowIn, 1);
          if (buffer[int'(PortN)][3].size() < VcDepth) arrive(int'(PortN), 3);
        end
      end
      drive();
      @(negedge clk);
      if (buffer[LowIn][LowVc].size() > 0 && in_grant[LowIn] === 1'b1
          && int'(in_grant_vc[LowIn]) == LowVc) begin
        if (buffer[LowIn][LowVc][0].head) head_cycle = cyc;
        if (buffer[LowIn][LowVc][0].tail) tail_cycle = cyc;
      end
      check_cycle();
      @(posedge clk);
      #1;
      cyc++;
    end
    // Every body flit waits at most threshold + 1 cycles to be raised and then
    // one round at the top level against the two streams at input and output.
    per_flit = threshold + 1 + (NumPorts - 1);
    bound = (len - 1) * per_flit;
    if (head_cycle < 0 || tail_cycle < 0) begin
      fail($sformatf("DR-9: low packet %0d never finished", low_packet));
    end else begin
      $display(
          "DR-9: threshold %0d, %0d-flit QoS-0 packet: tail left %0d cycles after its head (bound %0d)",
          threshold, len, tail_cycle - head_cycle, bound);
      if (tail_cycle - head_cycle > bound) fail("DR-9: tail left after the age bound");
      if (tail_cycle - head_cycle < (len - 1) * (threshold + 1)) begin
        fail("DR-9: low packet was not held back by the stream, the test lost its point");
      end
    end
  endtask

  // SWAP
  // One early packet at a time, alone in the allocators, while the two output
  // VCs of its message class take turns: in every cycle exactly one of them
  // has credits. Every second packet finds class 1 without credit in its
  // first cycle, so a choice that follows the VC state of the previous cycle
  // would never meet a usable VC. The head must be granted within the
  // allocator's bound of threshold + 21 cycles.
  task automatic set_swap_credits(int out_port, int base, int usable_class);
    for (int i = credit_due.size() - 1; i >= 0; i--) begin
      if ((credit_due[i] / 8) % 8 == out_port && credit_due[i] % 8 / 2 == base / 2) begin
        credit_due.delete(i);
      end
    end
    credits[out_port][base+usable_class] = VcDepth;
    credits[out_port][base+1-usable_class] = 0;
  endtask

  task automatic run_swap(int threshold);
    int inputs[4] = '{int'(PortN), int'(PortE), int'(PortS), int'(PortL)};
    int outputs[3] = '{int'(PortW), int'(PortN), int'(PortS)};
    int bound;
    int longest;
    int granted_late;
    bit stuck;

    reset_all();
    age_threshold = 8'(threshold);
    threshold_prev = threshold;
    generate_on = 1'b0;
    arrive_pct = 100;
    credit_extra = 0;
    early_pct = 100;
    bound = threshold + 1 + NumPorts * NumVcs;
    longest = 0;
    granted_late = 0;
    stuck = 1'b0;
    for (int k = 0; k < SwapPackets && !stuck; k++) begin
      int p = inputs[k%4];
      int v = $urandom_range(NumVcs - 1);
      int o = outputs[(k/4)%3];
      int base = 2 * $urandom_range(NumVcs / 2 - 1);
      int first_class = k % 2;
      int start;
      int head_cycle;
      int wait_cycles;

      start_packet(p, v, o, base, $urandom_range(TopQos), $urandom_range(MaxFlits, 1));
      if (!gen_early[p][v]) fail("swap packet is not early");
      start = cyc;
      head_cycle = -1;
      while ((buffer[p][v].size() > 0 || gen_left[p][v] > 0) && cyc - start <= SwapLimit) begin
        bit head_front;
        set_swap_credits(o, base, (cyc - start + first_class) % 2);
        if (gen_left[p][v] > 0 && buffer[p][v].size() < VcDepth) arrive(p, v);
        head_front = buffer[p][v][0].head;
        step();
        if (head_front && head_cycle < 0 && (buffer[p][v].size() == 0 || !buffer[p][v][0].head))
          head_cycle = cyc - 1;
      end
      if (head_cycle < 0) begin
        fail($sformatf("swap packet %0d (input %0d vc %0d to output %0d vc %0d): %s %0d cycles",
                       k, p, v, o, base, "head not granted in", SwapLimit));
        stuck = 1'b1;
        continue;
      end
      wait_cycles = head_cycle - start;
      if (wait_cycles > longest) longest = wait_cycles;
      if (wait_cycles > 0) granted_late++;
      if (wait_cycles + 1 > bound) begin
        fail($sformatf("swap packet %0d: head granted in cycle %0d of its wait (bound %0d)", k,
                       wait_cycles + 1, bound));
      end
      if (buffer[p][v].size() > 0 || gen_left[p][v] > 0) fail("swap packet did not finish");

      // Full credits on both VCs for a cycle before the next packet
      set_swap_credits(o, base, 0);
      credits[o][base+1] = VcDepth;
      step();
    end
    if (!stuck) begin
      $display("swap, threshold %0d: %0d early packets, %0d heads refused in their first cycle,",
               threshold, SwapPackets, granted_late);
      $display("  longest wait %0d cycles without a grant (bound %0d cycles to the grant)", longest,
               bound);
      if (granted_late == 0) fail("swap: no head was refused in its first cycle");
    end
  endtask

  // MAIN
  initial begin
    int seed;
    int phases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "alloc_random";
    if (!$value$plusargs("phases=%d", phases)) phases = 40;
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    next_packet = 0;
    max_eligible_wait = 0;
    max_wait = 0;
    reset_all();
    if (test_name == "alloc_dr9") begin
      run_dr9(64, MaxFlits);
      run_dr9(16, MaxFlits);
      run_dr9(0, MaxFlits);
    end else if (test_name == "alloc_swap") begin
      run_swap(0);
      run_swap(8);
    end else begin
      run_random(phases);
    end
    if (errors == 0) $display("PASS tb_alloc %s", test_name);
    else $error("FAIL tb_alloc %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
