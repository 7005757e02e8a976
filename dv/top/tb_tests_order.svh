// ORDER OF ONE PAIR'S RESPONSES UNDER THE EARLY SWITCH
// The master at (0,r) sends reads and writes to the target at (3,r) with one ID or several.
// Their responses run west along row r on either algorithm, and every hop is early (on
// Extended-XY because the row is the destination's and clear), so each may take either
// response VC. The masters at (1,r) and (2,r) read 64-byte pieces from the targets east of
// them in the other rows. Those responses turn from the column into west and must use class 1
// on the same links, to make class 1 drain slower than class 0 there. The masters of the other
// rows write to the targets at (1,r) and (2,r), which slows the local outputs there and the
// class 1 packets that wait for them. Their open writes are kept to four each. With eight or
// more, a write to those targets ended in SLVERR with nothing executed, which the scoreboard
// rejects.
//
// Monitors on the target's local input and the master's local output record the order in
// which the pair's response heads enter and leave the mesh. The test fails when no response
// was overtaken in the mesh by one of its own ID. A check at the master port takes each B and
// R beat as the answer to the oldest open request of its ID and compares it with what that
// request must return. Reads come from a region that nobody writes, so their data is the
// slave model's initial content, and a random share of the requests goes to the slave error
// region and must end in SLVERR.
localparam addr_t OrderReadOffset = addr_t'(32'h0008_0000);
localparam int OrderWriteSlots = 64;  // 256-byte slots of the write region
localparam int OrderMaxIds = 1 << IdW;

typedef struct {
  addr_t       addr;
  int unsigned beats;
  logic [1:0]  resp;
} order_expect_t;

int order_master = -1;
int order_target = -1;
int order_row = 0;
bit order_on = 1'b0;
int order_port_errors = 0;

// Master port
order_expect_t order_reads[OrderMaxIds][$];
order_expect_t order_writes[OrderMaxIds][$];
int unsigned   order_beat[OrderMaxIds];
int unsigned   order_r_beats = 0;
int unsigned   order_b_seen = 0;
int unsigned   order_r_bursts = 0;

// Mesh edges
typedef struct {
  int unsigned seq;
  int unsigned id;
  bit          route_class;
  bit          write;
} order_head_t;

order_head_t order_in[$];   // entering at the target's local input
order_head_t order_hop[$];  // on the first hop, west from the target's router
order_head_t order_out[$];  // leaving at the master's local output

function automatic void order_reset();
  foreach (order_reads[id]) order_reads[id].delete();
  foreach (order_writes[id]) order_writes[id].delete();
  foreach (order_beat[id]) order_beat[id] = 0;
  order_in.delete();
  order_hop.delete();
  order_out.delete();
endfunction

function automatic void order_port_error(string msg);
  order_port_errors++;
  if (order_port_errors <= 10) test_error(msg);
endfunction

function automatic logic [1:0] order_expected_resp(addr_t addr);
  return slave_error(addr) ? RespSlvErr : RespOkay;
endfunction

// PORT CHECK
// Every request of the test is a full-width aligned INCR burst, so byte j of beat k sits in
// lane j and comes from address addr + k * bus + j.
function automatic void order_take_request(bit write, int unsigned id, addr_t addr,
                                           int unsigned len);
  order_expect_t e;
  e.addr  = addr;
  e.beats = len + 1;
  e.resp  = order_expected_resp(addr);
  if (write) order_writes[id].push_back(e);
  else order_reads[id].push_back(e);
endfunction

function automatic void order_take_b(int unsigned id, logic [1:0] resp);
  order_expect_t e;
  order_b_seen++;
  if (order_writes[id].size() == 0) begin
    order_port_error($sformatf("B of ID %0d with no write of that ID open at the port", id));
    return;
  end
  e = order_writes[id].pop_front();
  if (resp != e.resp) begin
    string later = "";
    foreach (order_writes[id][i]) begin
      if (order_writes[id][i].resp == resp) begin
        later = $sformatf(", as the write to %h issued %0d later", order_writes[id][i].addr, i + 1);
        break;
      end
    end
    order_port_error($sformatf("B of ID %0d: %s where the oldest open write (to %h) must end %s%s",
                               id, resp_name(resp), e.addr, resp_name(e.resp), later));
  end
endfunction

function automatic bit order_beat_matches(order_expect_t e, int unsigned beat, int unsigned bus,
                                          logic [255:0] data);
  for (int unsigned j = 0; j < bus; j++) begin
    if (data[8*j+:8] != init_byte(e.addr + addr_t'(beat * bus + j))) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void order_take_r(int unsigned id, logic [1:0] resp, logic last,
                                     logic [255:0] data, int unsigned bus);
  order_expect_t e;
  int unsigned beat;
  order_r_beats++;
  if (order_reads[id].size() == 0) begin
    order_port_error($sformatf("R beat of ID %0d with no read of that ID open at the port", id));
    return;
  end
  e = order_reads[id][0];
  beat = order_beat[id];
  if (resp != e.resp) begin
    order_port_error($sformatf("R beat %0d of ID %0d: %s where the oldest open read (from %h) %s",
                               beat, id, resp_name(resp), e.addr,
                               $sformatf("must end %s", resp_name(e.resp))));
  end else if (e.resp == RespOkay && !order_beat_matches(e, beat, bus, data)) begin
    string other = "";
    for (int i = 1; i < order_reads[id].size(); i++) begin
      if (order_reads[id][i].resp == RespOkay && order_beat_matches(order_reads[id][i], beat, bus,
                                                                    data)) begin
        other = $sformatf(", it holds the data of the read from %h issued %0d later",
                          order_reads[id][i].addr, i);
        break;
      end
    end
    order_port_error($sformatf("R beat %0d of ID %0d: data %h is not that of the oldest %s%s",
                               beat, id, data, $sformatf("open read (from %h)", e.addr), other));
  end
  if (last != (beat + 1 == e.beats)) begin
    order_port_error($sformatf("RLAST %0d on beat %0d of ID %0d, the read from %h has %0d beats",
                               last, beat, id, e.addr, e.beats));
  end
  if (beat + 1 == e.beats) begin
    void'(order_reads[id].pop_front());
    order_beat[id] = 0;
    order_r_bursts++;
  end else begin
    order_beat[id] = beat + 1;
  end
endfunction

for (genvar t = 0; t < NumTiles; t++) begin : g_order_port
  always @(posedge g_tile[t].g_ini.u_master.clk_i) begin
    if (order_on && order_master == t) begin
      if (g_tile[t].g_ini.u_master.req_o.ar_valid && g_tile[t].g_ini.u_master.rsp_i.ar_ready) begin
        order_take_request(1'b0, int'(g_tile[t].g_ini.u_master.req_o.ar.id),
                           g_tile[t].g_ini.u_master.req_o.ar.addr,
                           int'(g_tile[t].g_ini.u_master.req_o.ar.len));
      end
      if (g_tile[t].g_ini.u_master.req_o.aw_valid && g_tile[t].g_ini.u_master.rsp_i.aw_ready) begin
        order_take_request(1'b1, int'(g_tile[t].g_ini.u_master.req_o.aw.id),
                           g_tile[t].g_ini.u_master.req_o.aw.addr,
                           int'(g_tile[t].g_ini.u_master.req_o.aw.len));
      end
      if (g_tile[t].g_ini.u_master.req_o.b_ready && g_tile[t].g_ini.u_master.rsp_i.b_valid) begin
        order_take_b(int'(g_tile[t].g_ini.u_master.rsp_i.b.id),
                     g_tile[t].g_ini.u_master.rsp_i.b.resp);
      end
      if (g_tile[t].g_ini.u_master.req_o.r_ready && g_tile[t].g_ini.u_master.rsp_i.r_valid) begin
        order_take_r(int'(g_tile[t].g_ini.u_master.rsp_i.r.id),
                     g_tile[t].g_ini.u_master.rsp_i.r.resp, g_tile[t].g_ini.u_master.rsp_i.r.last,
                     256'(g_tile[t].g_ini.u_master.rsp_i.r.data), ini_bytes(t));
      end
    end
  end
end

// MESH EDGE MONITORS
function automatic bit order_pair_head(ctrl_t ctrl, flit_t flit, output order_head_t record);
  head_t head = head_t'(flit.payload);
  record.seq = int'(head.seq);
  record.id = int'(head.axi_id);
  record.route_class = ctrl.vc[0];
  record.write = head.opcode == OpWriteRsp;
  return ctrl.valid && ctrl.ftype inside {FlitHead, FlitHeadTail}
      && head.opcode inside {OpReadRsp, OpWriteRsp} && int'(head.src) == order_target
      && int'(head.dst) == order_master;
endfunction

always @(posedge clk) begin
  order_head_t record;
  link_ctrl_t control;
  if (order_on) begin
    if (order_pair_head(u_dut.u_mesh.local_in_i[order_target].ctrl,
                        u_dut.u_mesh.local_in_i[order_target].flit, record)) begin
      order_in.push_back(record);
    end
    control = link_ctrl_t'(u_dut.u_mesh.fwd_west[order_row][tmw_pkg::MeshX-2].ctrl[CtrlW-1:0]);
    if (order_pair_head(control.ctrl,
                        flit_t'(u_dut.u_mesh.fwd_west[order_row][tmw_pkg::MeshX-2].flit[FlitW-1:0]),
                        record)) begin
      order_hop.push_back(record);
    end
    if (order_pair_head(u_dut.u_mesh.local_out_o[order_master].ctrl,
                        u_dut.u_mesh.local_out_o[order_master].flit, record)) begin
      order_out.push_back(record);
    end
  end
end

// Overtaking in the mesh: a response leaves after one that entered after it. The first
// entry of each sequence number counts, so a copy sent again would not hide a late one.
int unsigned order_overtaken;
int unsigned order_overtaken_id;  // by a response of its own ID
int unsigned order_overtaken_class[2][2];  // [first hop class][that of the latest one ahead]
int unsigned order_hop_class[2];
int unsigned order_seq_behind;  // left behind a higher sequence number
int unsigned order_entered_behind;  // entered behind a higher sequence number
int unsigned order_entered_behind_reads;
int unsigned order_out_class[2];
int unsigned order_repeats;
int unsigned order_strays;

function automatic void order_analyse();
  int entered[int unsigned];
  bit hop_class[int unsigned];
  bit left[int unsigned];
  int latest = -1;
  int latest_of_id[OrderMaxIds];
  int unsigned latest_seq = 0;
  longint seq_high = -1;
  foreach (latest_of_id[id]) latest_of_id[id] = -1;
  order_overtaken = 0;
  order_overtaken_id = 0;
  order_overtaken_class = '{'{0, 0}, '{0, 0}};
  order_hop_class = '{0, 0};
  order_seq_behind = 0;
  order_repeats = 0;
  order_strays = 0;
  order_entered_behind = 0;
  order_entered_behind_reads = 0;
  order_out_class = '{0, 0};
  foreach (order_in[i]) begin
    if (entered.exists(order_in[i].seq)) begin
      order_repeats++;
      continue;
    end
    entered[order_in[i].seq] = entered.num();
    if (longint'(order_in[i].seq) < seq_high) begin
      order_entered_behind++;
      if (!order_in[i].write) order_entered_behind_reads++;
    end
    if (longint'(order_in[i].seq) > seq_high) seq_high = longint'(order_in[i].seq);
  end
  seq_high = -1;
  foreach (order_hop[i]) begin
    if (hop_class.exists(order_hop[i].seq)) continue;
    hop_class[order_hop[i].seq] = order_hop[i].route_class;
    order_hop_class[order_hop[i].route_class]++;
  end
  foreach (order_out[i]) begin
    order_head_t r = order_out[i];
    int index;
    if (left.exists(r.seq)) continue;
    left[r.seq] = 1'b1;
    order_out_class[r.route_class]++;
    if (!entered.exists(r.seq) || !hop_class.exists(r.seq)) begin
      order_strays++;
      continue;
    end
    index = entered[r.seq];
    if (index < latest) begin
      order_overtaken++;
      order_overtaken_class[hop_class[r.seq]][hop_class[latest_seq]]++;
    end
    if (index < latest_of_id[r.id]) order_overtaken_id++;
    if (longint'(r.seq) < seq_high) order_seq_behind++;
    if (index > latest) begin
      latest = index;
      latest_seq = r.seq;
    end
    if (index > latest_of_id[r.id]) latest_of_id[r.id] = index;
    if (longint'(r.seq) > seq_high) seq_high = longint'(r.seq);
  end
  if (left.num() != entered.num()) begin
    test_error($sformatf("%0d responses of the pair entered the mesh and %0d left it",
                         entered.num(), left.num()));
  end
endfunction

// TRAFFIC
function automatic axi_txn order_txn(int master, int target, int ids, ref int write_slot);
  int unsigned bus = ini_bytes(master);
  bit write = roll(50);
  bit error = roll(15);
  int unsigned pieces = roll(25) ? 1 + $urandom_range(3) : 1;
  addr_t addr;
  axi_txn t;
  if (error) begin
    addr = error_base(master, target) + addr_t'($urandom_range(15)) * 256;
  end else if (write) begin
    addr = private_base(master, target) + addr_t'(write_slot % OrderWriteSlots) * 256;
    write_slot++;
  end else begin
    addr = private_base(master, target) + OrderReadOffset + addr_t'($urandom_range(1023)) * 256;
  end
  t = make_txn(master, write, addr, pieces * PieceBytes / bus - 1, log2_bytes(bus), BurstIncr,
               $urandom_range(ids - 1));
  t.qos = 4'($urandom_range(3));
  return t;
endfunction

task automatic order_pair_master(int master, int target, int count, int ids, int max_open);
  int write_slot = 0;
  for (int sent = 0; sent < count; sent++) begin
    while (open_count(master) >= max_open) wait_ep(master, 1);
    issue(order_txn(master, target, ids, write_slot));
    wait_ep(master, 1);
  end
endtask

// Columns 2 and 3 for the master at (1,r), column 3 for the one at (2,r), never row r
function automatic bit [NumTiles-1:0] order_cross_targets(int column, int row);
  bit [NumTiles-1:0] mask = '0;
  for (int x = column + 1; x < tmw_pkg::MeshX; x++) begin
    for (int y = 0; y < tmw_pkg::MeshY; y++) begin
      if (y != row) mask[tile_of(x, y)] = 1'b1;
    end
  end
  return mask;
endfunction

task automatic test_pair_order();
  int row = 0;
  int ids = 1;
  int count = 300;
  int max_open = 16;
  int hot_open = 4;
  traffic_t others = traffic_default();
  watchdog_limit = fabric_cycle + 200_000;
  void'($value$plusargs("row=%d", row));
  void'($value$plusargs("ids=%d", ids));
  void'($value$plusargs("count=%d", count));
  void'($value$plusargs("hot_open=%d", hot_open));
  order_row = row;
  order_master = tile_of(0, row);
  order_target = tile_of(tmw_pkg::MeshX - 1, row);
  order_reset();

  others.count = 100_000;
  others.max_open = 24;
  others.write_pct = 10;
  others.error_pct = 0;
  others.unmapped_pct = 0;
  others.critical_pct = 0;
  others.shared_pct = 0;
  others.full_pieces = 1'b1;
  $display("pair_order: master %0d, target %0d, %0d transactions on %0d ID(s), %s %0d and %0d",
           order_master, order_target, count, ids, "cross traffic from tiles", tile_of(1, row),
           tile_of(2, row));

  order_on = 1'b1;
  traffic_stop = 1'b0;
  for (int column = 1; column <= 2; column++) begin
    automatic int m = tile_of(column, row);
    automatic traffic_t c = others;
    c.targets = order_cross_targets(column, row);
    fork
      random_master(m, c);
    join_none
  end
  for (int tile = 0; tile < NumTiles; tile++) begin
    automatic int m = tile;
    automatic traffic_t c = others;
    if (y_of(m) == row) continue;
    c.write_pct = 100;
    c.max_open = hot_open;
    c.targets = '0;
    c.targets[tile_of(1, row)] = 1'b1;
    c.targets[tile_of(2, row)] = 1'b1;
    fork
      random_master(m, c);
    join_none
  end
  order_pair_master(order_master, order_target, count, ids, max_open);
  while (open_count(order_master) > 0) @(posedge clk);
  traffic_stop = 1'b1;
  wait fork;
  drain(10_000);
  wait_fabric(20);
  order_on = 1'b0;

  // Results
  order_analyse();
  $display("pair_order: %0d responses of the pair crossed the mesh, %0d entered again, %0d strays",
           order_out.size() - order_repeats, order_repeats, order_strays);
  $display("pair_order: first hop in class 0 %0d and class 1 %0d, last hop in %s",
           order_hop_class[0], order_hop_class[1],
           $sformatf("class 0 %0d and class 1 %0d", order_out_class[0], order_out_class[1]));
  $display("pair_order: %0d overtaken in the mesh, %0d of them by a response of their own ID",
           order_overtaken, order_overtaken_id);
  $display("pair_order: overtaken by first hop class, by that of the latest response ahead: %s",
           $sformatf("0 by 0 %0d, 0 by 1 %0d, 1 by 0 %0d, 1 by 1 %0d",
                     order_overtaken_class[0][0], order_overtaken_class[0][1],
                     order_overtaken_class[1][0], order_overtaken_class[1][1]));
  $display("pair_order: %0d entered the mesh behind a higher sequence number (%0d reads), %s",
           order_entered_behind, order_entered_behind_reads,
           $sformatf("%0d left it so", order_seq_behind));
  $display("pair_order: master port %0d B, %0d R bursts in %0d beats checked in ID order",
           order_b_seen, order_r_bursts, order_r_beats);
  if (order_strays > 0) begin
    test_error($sformatf("%0d responses left the mesh unseen at its entry or on the first hop",
                         order_strays));
  end
  if (order_overtaken == 0) test_error("no response of the pair was overtaken in the mesh");
  if (order_overtaken_id == 0) begin
    test_error("no response was overtaken in the mesh by one of its own ID");
  end
  foreach (order_reads[id]) begin
    if (order_reads[id].size() > 0 || order_writes[id].size() > 0) begin
      test_error($sformatf("ID %0d: %0d reads and %0d writes taken at the port never answered", id,
                           order_reads[id].size(), order_writes[id].size()));
    end
  end
  if (order_b_seen + order_r_bursts != count) begin
    test_error($sformatf("%0d responses checked at the port, %0d transactions sent",
                         order_b_seen + order_r_bursts, count));
  end
endtask
