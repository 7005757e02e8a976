// RESETS
task automatic wait_fabric(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// The task waits on the whole clock vector and picks the rising edge of its tile, because an
// event control on ep_clk[tile] in processes that run at once for several tiles hung or
// returned on the edges of other clocks in Verilator 5.052. A comment line must not begin with
// the tool's name, which Verilator reads as a directive.
task automatic wait_ep(int tile, int cycles);
  logic [NumTiles-1:0] previous;
  repeat (cycles) begin
    do begin
      previous = ep_clk;
      @(ep_clk);
    end while (!ep_clk[tile] || previous[tile]);
  end
endtask

// The assertions stay off until every clock has had an edge in the first reset. A simulator
// without unknown values gives a register behind a reset synchronizer whose output starts low
// no reset edge, so the register keeps its random start value up to the first clock edge.
// The endpoint clocks have all ticked before the second fabric edge.
task automatic reset_all();
  $assertoff;
  rst_n = 1'b0;
  ep_rst_n = '0;
  wait_fabric(2);
  $asserton;
  wait_fabric(18);
  #(FabricPeriod / 3);
  rst_n = 1'b1;
  ep_rst_n = '1;
  wait_fabric(40);
endtask

// TRANSACTIONS
function automatic int unsigned log2_bytes(int unsigned bytes);
  return $clog2(bytes);
endfunction

// Private window of one master inside a target: 1 MiB apart, so expected data is exact
function automatic addr_t private_base(int tile, int target);
  return target_base(target) + (addr_t'(tile) << 20);
endfunction

function automatic addr_t shared_base(int target);
  return target_base(target) + addr_t'(32'h1000_0000);
endfunction

function automatic addr_t error_base(int tile, int target);
  return target_base(target) + addr_t'(SlaveErrorOffset) + (addr_t'(tile) << 12);
endfunction

function automatic addr_t unmapped_addr();
  return (addr_t'(NumTiles) + addr_t'($urandom_range(15))) << 32 | addr_t'($urandom);
endfunction

// Random data and strobes, at least one strobe in every beat
function automatic void fill_random(axi_txn t, int unsigned strobe_pct);
  int unsigned nb = t.beat_bytes();
  t.alloc();
  foreach (t.data[i]) t.data[i] = 8'($urandom);
  if (!t.write) return;
  for (int unsigned beat = 0; beat <= t.len; beat++) begin
    int first_used = -1;
    bit any = 1'b0;
    for (int unsigned k = 0; k < nb; k++) begin
      if (!txn_byte_used(t, beat * nb + k)) continue;
      if (first_used < 0) first_used = k;
      t.strb[beat*nb+k] = roll(strobe_pct);
      any |= t.strb[beat*nb+k];
    end
    if (!any) t.strb[beat*nb+first_used+$urandom_range(nb-1-first_used)] = 1'b1;
  end
endfunction

function automatic axi_txn make_txn(int tile, bit write, addr_t addr, int unsigned len,
                                   int unsigned size, int unsigned burst, int unsigned id);
  axi_txn t = new();
  t.tile = tile;
  t.write = write;
  t.addr = addr;
  t.len = len;
  t.size = size;
  t.burst = burst;
  t.id = id;
  fill_random(t, 100);
  return t;
endfunction

// Shapes handed to the masters: burst, size, write, critical
int unsigned issued_shape[3][8][2][2];

task automatic issue(axi_txn t);
  string why = illegal(t, ini_bytes(t.tile));
  if (t.burst <= BurstWrap) issued_shape[t.burst][t.size][t.write][t.user]++;
  if (why != "") $error("tb_top: test built an illegal burst (%s): %s", why, t.describe());
  void'(sb.start(t));
  ini_queue[t.tile].push_back(t);
endtask

task automatic wait_txn(axi_txn t);
  while (!t.done) @(posedge clk);
endtask

// Waits until every transaction handed over has ended
task automatic drain(int max_cycles);
  longint deadline = fabric_cycle + longint'(max_cycles);
  while (sb.outstanding.size() > 0 && fabric_cycle < deadline) @(posedge clk);
  wait_fabric(4);
  if (sb.outstanding.size() > 0) begin
    $error("tb_top: %0d transactions still open after %0d cycles of draining",
           sb.outstanding.size(), max_cycles);
  end
endtask

function automatic int open_count(int tile);
  return int'(sb.open_of[tile]) + ini_queue[tile].size();
endfunction

// RANDOM TRAFFIC
typedef struct {
  int unsigned count;         // transactions per master
  int unsigned max_open;      // per master
  int unsigned write_pct;
  int unsigned shared_pct;
  int unsigned error_pct;     // slave error region
  int unsigned unmapped_pct;
  int unsigned critical_pct;
  int unsigned max_len;       // INCR beats minus one
  int unsigned ids;           // IDs used, from 0
  int unsigned strobe_pct;
  int unsigned window;        // bytes of each private window in use
  bit          full_pieces;   // 64-byte aligned INCR only
  bit          no_self;       // never the master's own tile
  bit          strobe_mix;    // strobe density drawn per transaction
  bit [NumTiles-1:0] targets; // allowed targets
} traffic_t;

function automatic traffic_t traffic_default();
  traffic_t c;
  c.count = 200;
  c.max_open = 24;
  c.write_pct = 50;
  c.shared_pct = 5;
  c.error_pct = 2;
  c.unmapped_pct = 2;
  c.critical_pct = 10;
  c.max_len = 15;
  c.ids = 4;
  c.strobe_pct = 80;
  c.window = 8192;
  c.full_pieces = 1'b0;
  c.no_self = 1'b0;
  c.strobe_mix = 1'b0;
  c.targets = '1;
  return c;
endfunction

function automatic int pick_target(traffic_t c, int tile);
  int target;
  do target = $urandom_range(NumTiles - 1);
  while (!c.targets[target] || c.no_self && target == tile);
  return target;
endfunction

function automatic axi_txn random_txn(int tile, traffic_t c);
  axi_txn t = new();
  int unsigned bus = ini_bytes(tile);
  int target = pick_target(c, tile);
  int unsigned kind = $urandom_range(99);
  addr_t base;
  t.tile = tile;
  t.write = roll(c.write_pct);
  t.id = $urandom_range(c.ids - 1);
  t.user = roll(c.critical_pct);
  t.qos = 4'($urandom);
  if (c.full_pieces) begin
    t.burst = BurstIncr;
    t.size = log2_bytes(bus);
    t.len = PieceBytes / bus - 1;
    t.addr = private_base(tile, target) + addr_t'($urandom_range(c.window / PieceBytes - 1))
        * PieceBytes;
    fill_random(t, 100);
    return t;
  end

  // Burst shape
  t.size = $urandom_range(log2_bytes(bus));
  case ($urandom_range(9))
    0, 1: begin
      t.burst = BurstWrap;
      t.len = (2 << $urandom_range(3)) - 1;
    end
    2, 3: begin
      t.burst = BurstFixed;
      t.len = $urandom_range(15);
    end
    default: begin
      t.burst = BurstIncr;
      t.len = roll(20) ? $urandom_range(c.max_len) : $urandom_range(3);
    end
  endcase

  // Region
  if (kind < c.unmapped_pct) base = unmapped_addr();
  else if (kind < c.unmapped_pct + c.error_pct) base = error_base(tile, target);
  else if (kind < c.unmapped_pct + c.error_pct + c.shared_pct) begin
    base = shared_base(target);
    t.shared = 1'b1;
  end else base = private_base(tile, target);
  t.addr = base + ((t.shared ? 0 : addr_t'($urandom_range(c.window - 1))) & ~addr_t'(4095))
      + addr_t'($urandom_range(t.shared ? 255 : 4095));
  if (t.burst == BurstWrap || roll(50)) t.addr = aligned(t.addr, t.size);

  // Keep INCR inside its 4 KB page
  while (t.burst == BurstIncr && illegal(t, bus) != "") t.len = t.len / 2;
  if (t.burst == BurstIncr && illegal(t, bus) != "") t.addr = aligned(t.addr, 12);
  if (c.strobe_mix) begin
    int unsigned mix[5] = '{100, 90, 50, 10, 0};
    fill_random(t, mix[$urandom_range(4)]);
  end else begin
    fill_random(t, c.strobe_pct);
  end
  return t;
endfunction

// Reads and writes of one master never overlap in flight, so its private data is exact
function automatic bit conflicts(axi_txn t);
  if (t.shared || target_of(t.addr) < 0) return 1'b0;
  foreach (sb.outstanding[i]) begin
    axi_txn o = sb.outstanding[i].t;
    if (o.tile != t.tile || o.shared) continue;
    if ((o.write || t.write) && overlaps(o, t)) return 1'b1;
  end
  for (int i = 0; i < ini_queue[t.tile].size(); i++) begin
    axi_txn o = ini_queue[t.tile][i];
    if ((o.write || t.write) && overlaps(o, t)) return 1'b1;
  end
  return 1'b0;
endfunction

bit traffic_stop = 1'b0;
bit master_stop[NumTiles];

task automatic random_master(int tile, traffic_t c);
  int unsigned sent = 0;
  while (sent < c.count && !traffic_stop && !master_stop[tile]) begin
    axi_txn t;
    int tries = 0;
    while (open_count(tile) >= c.max_open && !traffic_stop) wait_ep(tile, 1);
    if (traffic_stop) break;
    do begin
      t = random_txn(tile, c);
      tries++;
    end while (conflicts(t) && tries < 16);
    if (conflicts(t)) begin
      wait_ep(tile, 1);
      continue;
    end
    issue(t);
    sent++;
    wait_ep(tile, 1);
  end
endtask

task automatic random_all(traffic_t c, bit [NumTiles-1:0] masters);
  for (int tile = 0; tile < NumTiles; tile++) begin
    automatic int m = tile;
    if (masters[m]) fork
      random_master(m, c);
    join_none
  end
  wait fork;
endtask

function automatic void random_knobs();
  for (int t = 0; t < NumTiles; t++) begin
    master_ready_pct[t] = 40 + $urandom_range(60);
    master_valid_pct[t] = 50 + $urandom_range(50);
    slave_ready_pct[t] = 40 + $urandom_range(60);
    slave_valid_pct[t] = 50 + $urandom_range(50);
    slave_min_latency[t] = $urandom_range(4);
    slave_max_latency[t] = slave_min_latency[t] + $urandom_range(30);
  end
endfunction

// END OF TEST
int test_errors = 0;
int unsigned test_seed = 1;

function automatic void test_error(string msg);
  test_errors++;
  $error("%s: %s", test_name, msg);
endfunction

// No port may die without a fault, which the router status registers show
bit faults_injected = 1'b0;

task automatic check_no_dead_ports();
  for (int r = 0; r < NumTiles; r++) begin
    logic [31:0] status;
    logic error;
    u_apb.read(16'h1000 + 16'(16 * r), status, error);
    if (error || status[4:0] != '0) begin
      test_error($sformatf("router %0d reports dead ports %b (router dead %b) with no fault injected",
                           r, status[3:0], status[4]));
    end
  end
endtask

task automatic finish_test();
  if (!faults_injected) check_no_dead_ports();
  sb_running = 1'b0;
  sb.finish();
  $display("scoreboard: %s", sb.summary());
  $display("tb_top: %s ran %0d fabric cycles", test_name, fabric_cycle);
  if (sb.errors == 0 && test_errors == 0 && bfm_errors == 0) begin
    $display("PASS tb_top %s seed %0d", test_name, test_seed);
  end else begin
    $error("%s: %0d scoreboard, %0d test and %0d bus model errors", test_name, sb.errors,
           test_errors, bfm_errors);
  end
  $finish;
endtask
