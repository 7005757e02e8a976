// Register block and error manager test against a model written from the register map.
module tb_regs;
  import tmw_pkg::*;
  import tb_regs_map_pkg::*;

  // RULES FROM THE REGISTER MAP NOTE
  localparam int HopCycles = 4;
  localparam int LongestLine = (MeshX > MeshY) ? MeshX : MeshY;
  localparam int BusyCycles = HopCycles * (LongestLine - 1) + HopCycles;
  localparam int CaptureLatency = 2;  // pulse in cycle n is counted and captured at the end of n+2
  localparam int CorrLatency = 4;  // pulse in cycle n sets CORR at the end of n+4
  localparam int SettleCycles = 8;  // events reach totals and both interrupts
  localparam int CounterMax = 16'hFFFF;
  localparam logic [31:0] TotalMax = 32'hFFFF_FFFF;
  localparam int NumRouterEvents = 7;
  localparam int NumNiEvents = 12;
  localparam int NumCounters = NumRouterEvents + 2 * NumNiEvents;
  localparam int UnitRouter = 0;
  localparam int UnitIni = 1;
  localparam int UnitTgt = 2;
  localparam int CorrBit = 8;
  localparam int NumCauses = 7;
  localparam int CauseNone = -1;
  localparam int NorthPort = 0;
  localparam int EastPort = 1;
  localparam int SouthPort = 2;
  localparam int WestPort = 3;
  localparam int LocalPort = 4;
  localparam logic [InstW-1:0] Strap = 2'd2;
  localparam int WatchdogCycles = 400000;
  localparam int MaxErrors = 20;

  // Interrupt cause of each event, -1 for events that are only counted
  localparam int RouterCause[NumRouterEvents] = '{-1, 0, 0, 0, 1, 5, 4};
  localparam int NiCause[NumNiEvents] = '{2, -1, 3, -1, -1, 5, 5, -1, 4, 3, 6, -1};

  // CLOCK, RESET, WATCHDOG
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;
  int    errors = 0;
  int    seed = 1;
  string test_name = "access";

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_regs: watchdog expired after %0d cycles", WatchdogCycles);
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= MaxErrors) $error("%s (cycle %0d)", msg, cycle);
  endtask

  // DUT
  router_status_t [NumTiles-1:0] status;
  router_events_t [NumTiles-1:0] router_events;
  ni_events_t     [NumTiles-1:0] ini_events;
  ni_events_t     [NumTiles-1:0] tgt_events;
  router_ctrl_t   [NumTiles-1:0] router_ctrl;
  ni_ctrl_t       [NumTiles-1:0] ni_ctrl;
  logic                          restore;
  logic                          irq_fault;
  logic                          irq_corr;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic           [        15:0] paddr;
  logic           [        31:0] pwdata;
  logic           [         3:0] pstrb;
  logic           [         2:0] pprot;
  logic           [        31:0] prdata;
  logic                          pready;
  logic                          pslverr;

  tmw_regs #(
      .Cfg(TmwCfgDefault)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .instance_id_i  (Strap),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .router_ctrl_o  (router_ctrl),
    .router_status_i(status),
    .router_events_i(router_events),
    .ni_ctrl_o      (ni_ctrl),
    .restore_o      (restore),
    .ini_events_i   (ini_events),
    .tgt_events_i   (tgt_events),
    .irq_fault_o    (irq_fault),
    .irq_corr_o     (irq_corr)
  );

  tmw_apb_bfm u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .cycle_i  (cycle),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  // MESH GEOMETRY
  // North is y+1. Horizontal link bit y*(MeshX-1)+x joins (x,y) and (x+1,y),
  // vertical link bit y*MeshX+x joins (x,y) and (x,y+1).
  function automatic int neighbor_of(int tile, int dir);
    int x = tile % MeshX;
    int y = tile / MeshX;
    case (dir)
      NorthPort: y++;
      EastPort:  x++;
      SouthPort: y--;
      default:   x--;
    endcase
    if (x < 0 || x >= MeshX || y < 0 || y >= MeshY) return -1;
    return y * MeshX + x;
  endfunction

  // Link kill bit of port dir of a tile: register 0 horizontal, 1 vertical
  function automatic void link_of(int tile, int dir, output int vertical, output int bit_index);
    int x = tile % MeshX;
    int y = tile / MeshX;
    vertical = (dir == NorthPort || dir == SouthPort);
    case (dir)
      NorthPort: bit_index = y * MeshX + x;
      SouthPort: bit_index = (y - 1) * MeshX + x;
      EastPort:  bit_index = y * (MeshX - 1) + x;
      default:   bit_index = y * (MeshX - 1) + x - 1;
    endcase
  endfunction

  // REGISTER MODEL
  logic  [31:0] model      [NumRegs];
  string        names      [NumRegs];
  logic         above_prev;

  function automatic int find_reg(string name);
    for (int i = 0; i < NumRegs; i++) if (names[i] == name) return i;
    $fatal(1, "tb_regs: no register %s in the map", name);
    return -1;
  endfunction

  function automatic int find_offset(logic [15:0] offset);
    for (int i = 0; i < NumRegs; i++) if (RegInfo[i].offset == offset) return i;
    return -1;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic logic [31:0] field_of(logic [31:0] value, int lsb, int width);
    return (value >> lsb) & ((64'd1 << width) - 1);
  endfunction

  function automatic logic [31:0] put(int lsb, int width, logic [31:0] value);
    return (value & ((64'd1 << width) - 1)) << lsb;
  endfunction

  int reg_corr_total;
  int reg_uncorr_total;
  int reg_threshold;
  int reg_irq_status;
  int reg_irq_enable;
  int reg_err_first;
  int reg_restore;
  int reg_fault_ctrl;
  int reg_kill_h;
  int reg_kill_v;
  int reg_kill_router;
  int reg_lifetime;

  function automatic int counter_reg(int k);
    if (k < NumRouterEvents) return find_offset(16'h3100 + 16'(4 * k));
    if (k < NumRouterEvents + NumNiEvents) return find_offset(16'h3140 + 16'(4 * (k - NumRouterEvents)));
    return find_offset(16'h3180 + 16'(4 * (k - NumRouterEvents - NumNiEvents)));
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NumRegs; i++) model[i] = RegInfo[i].reset;
    above_prev = 1'b0;
  endtask

  // Status registers follow the router status inputs
  function automatic logic [31:0] live_value(int index);
    logic [15:0] offset = RegInfo[index].offset;
    logic [31:0] value = '0;
    int          tile;
    if (offset == InstanceOffset) return 32'(Strap);
    tile = int'(offset[7:4]);
    case (offset & 16'hFF0F)
      RouterStatusOffset: begin
        value |= put(RouterStatusDeadLsb, RouterStatusDeadWidth, status[tile].dead);
        value |= put(RouterStatusRouterDeadLsb, 1, status[tile].router_dead);
        value |= put(RouterStatusEpochLsb, 1, status[tile].epoch);
        value |= put(RouterStatusVcsEmptyLsb, RouterStatusVcsEmptyWidth, status[tile].vcs_empty);
      end
      RouterReasonOffset: begin
        value |= put(RouterReasonNLsb, RouterReasonNWidth, status[tile].reason[NorthPort]);
        value |= put(RouterReasonELsb, RouterReasonEWidth, status[tile].reason[EastPort]);
        value |= put(RouterReasonSLsb, RouterReasonSWidth, status[tile].reason[SouthPort]);
        value |= put(RouterReasonWLsb, RouterReasonWWidth, status[tile].reason[WestPort]);
      end
      RouterDomainOffset: begin
        value |= put(RouterDomainNLsb, RouterDomainNWidth, status[tile].dr[NorthPort]);
        value |= put(RouterDomainELsb, RouterDomainEWidth, status[tile].dr[EastPort]);
        value |= put(RouterDomainSLsb, RouterDomainSWidth, status[tile].dr[SouthPort]);
        value |= put(RouterDomainWLsb, RouterDomainWWidth, status[tile].dr[WestPort]);
      end
      default: $fatal(1, "tb_regs: %s is not a status register", names[index]);
    endcase
    return value;
  endfunction

  function automatic logic [31:0] expected_read(int index);
    return RegInfo[index].live ? live_value(index) : model[index];
  endfunction

  // A correctable total that becomes greater than the threshold sets CORR
  function automatic logic update_corr();
    logic above = model[reg_corr_total] > model[reg_threshold];
    logic rose = above && !above_prev;
    if (rose) model[reg_irq_status][CorrBit] = 1'b1;
    above_prev = above;
    return rose;
  endfunction

  function automatic void model_write(int index, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask = byte_mask(strb);
    reg_info_t info = RegInfo[index];
    model[index] = (model[index] & ~(info.rw & mask)) | (data & info.rw & mask);
    model[index] = model[index] & ~(data & info.w1c & mask);
    // A cleared record reads zero
    if (index == reg_err_first && !model[index][0]) model[index] = model[index] & 32'h2;
  endfunction

  // A LIFETIME write is taken only when the allowance it leaves is below
  // the lifetime it leaves
  function automatic logic lifetime_legal(logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask = byte_mask(strb);
    logic [31:0] rw = RegInfo[reg_lifetime].rw;
    logic [31:0] next = (model[reg_lifetime] & ~(rw & mask)) | (data & rw & mask);
    return field_of(next, LifetimeAllowanceLsb, LifetimeAllowanceWidth)
        < field_of(next, LifetimeLifetimeLsb, LifetimeLifetimeWidth);
  endfunction

  function automatic logic write_refused(int index, logic [31:0] data, logic [3:0] strb);
    return index == reg_lifetime && !lifetime_legal(data, strb);
  endfunction

  // Router control and NI settings that the model registers imply
  function automatic router_ctrl_t expected_ctrl(int tile);
    router_ctrl_t ctrl = '0;
    logic [31:0] fault_ctrl = model[reg_fault_ctrl];
    ctrl.ue_threshold = 8'(field_of(fault_ctrl, FaultCtrlUeThresholdLsb, 8));
    ctrl.hb_timeout = 8'(field_of(fault_ctrl, FaultCtrlHbTimeoutLsb, 8));
    ctrl.age_threshold = 8'(field_of(fault_ctrl, FaultCtrlAgeThresholdLsb, 8));
    ctrl.kill_router = model[reg_kill_router][tile];
    for (int d = 0; d < NumDirs; d++) begin
      int neighbor = neighbor_of(tile, d);
      int vertical;
      int bit_index;
      if (neighbor < 0) continue;
      link_of(tile, d, vertical, bit_index);
      ctrl.kill_port[d] = model[vertical?reg_kill_v : reg_kill_h][bit_index];
      ctrl.neighbor_killed[d] = model[reg_kill_router][neighbor];
    end
    return ctrl;
  endfunction

  function automatic ni_ctrl_t expected_ni(int tile);
    ni_ctrl_t    ni;
    logic [31:0] ctrl = model[find_offset(NiCtrlOffset + 16'(tile) * NiCtrlStride)];
    logic [31:0] qos = model[find_offset(NiQosMapOffset + 16'(tile) * NiQosMapStride)];
    logic [31:0] bucket = model[find_offset(NiBucketOffset + 16'(tile) * NiBucketStride)];
    logic [31:0] limits = model[find_offset(NiLimitsOffset + 16'(tile) * NiLimitsStride)];
    ni.timeout = TimeoutW'(field_of(model[reg_lifetime], LifetimeLifetimeLsb,
                                    LifetimeLifetimeWidth));
    ni.allowance = TimeoutW'(field_of(model[reg_lifetime], LifetimeAllowanceLsb,
                                      LifetimeAllowanceWidth));
    ni.force_critical = ctrl[NiCtrlForceCriticalLsb];
    for (int q = 0; q < AxQosLevels; q++) ni.qos_map[q] = QosW'(field_of(qos, 2 * q, 2));
    ni.bucket_rate = 8'(field_of(bucket, NiBucketRateLsb, NiBucketRateWidth));
    ni.bucket_depth = 8'(field_of(bucket, NiBucketDepthLsb, NiBucketDepthWidth));
    ni.rd_limit = 6'(field_of(limits, NiLimitsRdLimitLsb, NiLimitsRdLimitWidth));
    ni.wr_limit = 6'(field_of(limits, NiLimitsWrLimitLsb, NiLimitsWrLimitWidth));
    return ni;
  endfunction

  function automatic logic expected_irq_fault();
    return |(model[reg_irq_status][NumCauses-1:0] & model[reg_irq_enable][NumCauses-1:0]);
  endfunction

  function automatic logic expected_irq_corr();
    return model[reg_irq_status][CorrBit] && model[reg_irq_enable][CorrBit];
  endfunction

  // APB ACCESS WITH CHECKS
  // Every transfer, read check and output check runs in one process each,
  // because one simulator inlines a task at every call and the compiled
  // testbench grows with each. A request made at the negedge where the last
  // transfer ended still runs back to back.
  logic         req_write;
  logic  [15:0] req_addr;
  logic  [31:0] req_data;
  logic  [ 3:0] req_strb;
  int           req_check = -1;  // register whose read value is checked
  string        req_where;
  logic  [31:0] rsp_data;
  logic         rsp_slverr;
  bit           req_pending = 0;

  initial begin
    forever begin
      wait (req_pending);
      u_apb.transfer(req_write, req_addr, req_data, req_strb, rsp_data, rsp_slverr);
      if (req_check >= 0) begin
        if (rsp_slverr) fail($sformatf("%s read %s: PSLVERR", req_where, names[req_check]));
        if (rsp_data !== expected_read(req_check)) begin
          fail($sformatf(
               "%s read %s: %h, expected %h",
               req_where,
               names[req_check],
               rsp_data,
               expected_read(
                   req_check
               )
               ));
        end
      end
      req_pending = 0;
    end
  end

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                     input int check = -1, input string where = "");
    req_write = write;
    req_addr = addr;
    req_data = data;
    req_strb = strb;
    req_check = check;
    req_where = where;
    req_pending = 1;
    wait (!req_pending);
    rdata  = rsp_data;
    slverr = rsp_slverr;
  endtask

  string output_where;
  bit    output_pending = 0;

  initial begin
    forever begin
      wait (output_pending);
      for (int t = 0; t < NumTiles; t++) begin
        automatic router_ctrl_t want = expected_ctrl(t);
        if (router_ctrl[t] !== want) begin
          fail($sformatf(
               "%s: router_ctrl[%0d] is %h, expected %h", output_where, t, router_ctrl[t], want));
        end
        if (ni_ctrl[t] !== expected_ni(t)) begin
          fail($sformatf(
               "%s: ni_ctrl[%0d] is %h, expected %h", output_where, t, ni_ctrl[t], expected_ni(t)));
        end
      end
      if (restore !== 1'b0) fail($sformatf("%s: restore_o high outside a restore", output_where));
      if (irq_fault !== expected_irq_fault()) begin
        fail($sformatf(
             "%s: irq_fault_o is %b, expected %b", output_where, irq_fault, expected_irq_fault()));
      end
      if (irq_corr !== expected_irq_corr()) begin
        fail($sformatf(
             "%s: irq_corr_o is %b, expected %b", output_where, irq_corr, expected_irq_corr()));
      end
      output_pending = 0;
    end
  end

  task automatic check_outputs(string where);
    output_where   = where;
    output_pending = 1;
    wait (!output_pending);
  endtask

  // A write that the register note refuses must get PSLVERR and change nothing
  task automatic reg_write(int index, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused_data;
    logic        slverr;
    logic        refused;
    refused = write_refused(index, data, strb);
    apb(1'b1, RegInfo[index].offset, data, strb, unused_data, slverr);
    if (slverr !== refused) begin
      fail($sformatf("write %h (strobes %b) of %s: PSLVERR %b, expected %b", data, strb,
                     names[index], slverr, refused));
    end
    if (!refused) model_write(index, data, strb);
  endtask

  task automatic check_reg(int index, string where = "");
    logic [31:0] data;
    logic        slverr;
    apb(1'b0, RegInfo[index].offset, '0, '0, data, slverr, index, where);
  endtask

  task automatic check_all(string where);
    for (int i = 0; i < NumRegs; i++) check_reg(i, where);
  endtask

  // EVENTS
  // One event: a unit of a tile, its code and, for a router, its port
  typedef struct {
    int               tile;
    int               unit;
    int               code;
    int               port;
    logic [SeqW-1:0]  seq;   // filled in when the event is fired
    logic [AddrW-1:0] addr;
  } event_t;

  int                     counts       [NumCounters];
  longint                 corr_total;
  longint                 uncorr_total;
  logic   [NumCauses-1:0] causes_seen;

  function automatic event_t event_of(int tile, int unit, int code, int port = 0);
    event_t made;
    made.tile = tile;
    made.unit = unit;
    made.code = code;
    made.port = port;
    made.seq  = '0;
    made.addr = '0;
    return made;
  endfunction

  function automatic int counter_index(event_t ev);
    if (ev.unit == UnitRouter) return ev.code;
    if (ev.unit == UnitIni) return NumRouterEvents + ev.code;
    return NumRouterEvents + NumNiEvents + ev.code;
  endfunction

  function automatic int cause_of(event_t ev);
    return (ev.unit == UnitRouter) ? RouterCause[ev.code] : NiCause[ev.code];
  endfunction

  function automatic int ports_of(int code);
    if (code == 5) return NumPorts;
    if (code == 6) return 1;
    return NumDirs;
  endfunction

  // Adds one event to the inputs of this cycle and tells whether its field
  // was already full. A router field holds a count per port (three bits for
  // corrected words, two for uncorrectable words and missed heartbeats, one
  // for the rest). An NI kind holds its flag and its second bit.
  function automatic logic add_event(ref int field, input int max_count);
    if (field >= max_count) return 1'b1;
    field++;
    return 1'b0;
  endfunction

  function automatic logic set_event(event_t ev);
    logic full;
    int   value;
    if (ev.unit == UnitRouter) begin
      case (ev.code)
        0: begin
          value = int'(router_events[ev.tile].corrected[ev.port]);
          full = add_event(value, (1 << CorrectedW) - 1);
          router_events[ev.tile].corrected[ev.port] = CorrectedW'(value);
        end
        1: begin
          value = int'(router_events[ev.tile].uncorrectable[ev.port]);
          full = add_event(value, (1 << WordEventW) - 1);
          router_events[ev.tile].uncorrectable[ev.port] = WordEventW'(value);
        end
        2: begin
          value = int'(router_events[ev.tile].hb_missed[ev.port]);
          full = add_event(value, (1 << WordEventW) - 1);
          router_events[ev.tile].hb_missed[ev.port] = WordEventW'(value);
        end
        3: begin
          full = router_events[ev.tile].head_swallowed[ev.port];
          router_events[ev.tile].head_swallowed[ev.port] = 1'b1;
        end
        4: begin
          full = router_events[ev.tile].port_died[ev.port];
          router_events[ev.tile].port_died[ev.port] = 1'b1;
        end
        5: begin
          full = router_events[ev.tile].drained[ev.port];
          router_events[ev.tile].drained[ev.port] = 1'b1;
        end
        default: begin
          full = router_events[ev.tile].unreachable;
          router_events[ev.tile].unreachable = 1'b1;
        end
      endcase
    end else begin
      ni_events_t ni = (ev.unit == UnitIni) ? ini_events[ev.tile] : tgt_events[ev.tile];
      logic [NumNiEvents-1:0] first;
      first = {ni.late_drop, ni.unexpected_rsp, ni.non_idempotent, ni.unreachable, ni.dup_drop,
               ni.stale_drop, ni.crc_drop, ni.nack, ni.decerr, ni.slverr, ni.resend, ni.timeout};
      full = first[ev.code] && ni.second[ev.code];
      if (first[ev.code]) ni.second[ev.code] = 1'b1;
      first[ev.code] = 1'b1;
      {ni.late_drop, ni.unexpected_rsp, ni.non_idempotent, ni.unreachable, ni.dup_drop,
       ni.stale_drop, ni.crc_drop, ni.nack, ni.decerr, ni.slverr, ni.resend, ni.timeout} = first;
      if (ev.unit == UnitIni) ini_events[ev.tile] = ni;
      else tgt_events[ev.tile] = ni;
    end
    return full;
  endfunction

  function automatic event_t random_event(int fault_only = 0);
    event_t ev;
    do begin
      ev.tile = $urandom_range(NumTiles - 1);
      ev.unit = $urandom_range(2);
      ev.code = (ev.unit == UnitRouter) ? $urandom_range(NumRouterEvents - 1) :
          $urandom_range(NumNiEvents - 1);
      ev.port = (ev.unit == UnitRouter) ? $urandom_range(ports_of(ev.code) - 1) : 0;
      ev.seq = '0;
      ev.addr = '0;
      if (ev.unit == UnitRouter && ev.code == 6) ev.port = LocalPort;
    end while (fault_only && cause_of(
        ev
    ) == CauseNone);
    return ev;
  endfunction

  // First error of the cycle: lowest tile, then router, initiator NI, target
  // NI, then lowest code and lowest port
  function automatic logic outranks(event_t a, event_t b);
    if (a.tile != b.tile) return a.tile < b.tile;
    if (a.unit != b.unit) return a.unit < b.unit;
    if (a.code != b.code) return a.code < b.code;
    return a.port < b.port;
  endfunction

  logic   first_valid;
  logic   first_overflow;
  event_t first_event;
  event_t last_pick;

  // Drives one cycle of events at the negedge and clears them one cycle later.
  // The model counts every event that found room in its input field.
  int     fire_cycle;  // cycle of the last pulse

  task automatic fire_now(event_t events[$]);
    int     faults = 0;
    int     have_first = 0;
    event_t pick;
    @(negedge clk);
    fire_cycle = cycle;
    for (int t = 0; t < NumTiles; t++) begin
      ini_events[t].seq  = SeqW'($urandom);
      ini_events[t].addr = {8'($urandom), 32'($urandom)};
      tgt_events[t].seq  = SeqW'($urandom);
      tgt_events[t].addr = {8'($urandom), 32'($urandom)};
    end
    foreach (events[i]) begin
      event_t ev = events[i];
      int     cause = cause_of(ev);
      if (ev.unit != UnitRouter) begin
        ev.seq  = (ev.unit == UnitIni) ? ini_events[ev.tile].seq : tgt_events[ev.tile].seq;
        ev.addr = (ev.unit == UnitIni) ? ini_events[ev.tile].addr : tgt_events[ev.tile].addr;
      end
      if (set_event(ev)) continue;
      counts[counter_index(ev)] = (counts[counter_index(ev)] >= CounterMax) ? CounterMax :
          counts[counter_index(ev)] + 1;
      if (ev.unit == UnitRouter && ev.code == 0) corr_total++;
      if (cause != CauseNone) begin
        uncorr_total++;
        causes_seen[cause] = 1'b1;
        faults++;
        if (!have_first || outranks(ev, pick)) pick = ev;
        have_first = 1;
      end
    end
    if (have_first) begin
      last_pick = pick;
      if (!first_valid) first_event = pick;
      if (first_valid || faults > 1) first_overflow = 1'b1;
      first_valid = 1'b1;
    end
    @(negedge clk);
    router_events = '0;
    for (int t = 0; t < NumTiles; t++) begin
      ini_events[t] = '0;
      tgt_events[t] = '0;
    end
  endtask

  event_t fire_queue       [$];
  bit     fire_pending = 0;

  initial begin
    forever begin
      wait (fire_pending);
      fire_now(fire_queue);
      fire_pending = 0;
    end
  end

  task automatic fire(event_t events[$]);
    fire_queue   = events;
    fire_pending = 1;
    wait (!fire_pending);
  endtask

  // Moves what the event model holds into the register model
  function automatic void sync_model();
    for (int k = 0; k < NumCounters; k++) model[counter_reg(k)] = 32'(counts[k]);
    model[reg_corr_total] = (corr_total > longint'(TotalMax)) ? TotalMax : 32'(corr_total);
    model[reg_uncorr_total] = (uncorr_total > longint'(TotalMax)) ? TotalMax : 32'(uncorr_total);
    model[reg_irq_status][NumCauses-1:0] = model[reg_irq_status][NumCauses-1:0] | causes_seen;
    causes_seen = '0;
    void'(update_corr());
    model[reg_err_first] = '0;
    model[reg_err_first][0] = first_valid;
    model[reg_err_first][1] = first_overflow;
    model[find_reg("ERR_FIRST_SEQ")] = '0;
    model[find_reg("ERR_FIRST_ADDR_LO")] = '0;
    model[find_reg("ERR_FIRST_ADDR_HI")] = '0;
    if (first_valid) begin
      model[reg_err_first] |= put(ErrFirstInstanceLsb, ErrFirstInstanceWidth, 32'(Strap));
      model[reg_err_first] |= put(ErrFirstUnitLsb, ErrFirstUnitWidth, first_event.unit);
      model[reg_err_first] |= put(ErrFirstTileLsb, ErrFirstTileWidth, first_event.tile);
      model[reg_err_first] |= put(ErrFirstPortLsb, ErrFirstPortWidth, first_event.port);
      model[reg_err_first] |= put(ErrFirstCodeLsb, ErrFirstCodeWidth, first_event.code);
      model[find_reg("ERR_FIRST_SEQ")] = 32'(first_event.seq);
      model[find_reg("ERR_FIRST_ADDR_LO")] = first_event.addr[31:0];
      model[find_reg("ERR_FIRST_ADDR_HI")] = 32'(first_event.addr[AddrW-1:32]);
    end
  endfunction

  // Fires events and makes a register write land in the cycle in which the
  // events reach it, latency cycles after the pulse
  task automatic write_with_events(int index, logic [31:0] data, event_t events[$], int latency);
    fork
      fire(events);
      begin
        repeat (latency - 1) @(negedge clk);
        reg_write(index, data);
      end
    join
    if (u_apb.access_cycle - fire_cycle != latency) begin
      fail($sformatf(
           "write landed %0d cycles after the events, not %0d",
           u_apb.access_cycle - fire_cycle,
           latency
           ));
    end
  endtask

  // Software side of the event model
  task automatic clear_record();
    reg_write(reg_err_first, 32'h3, 4'h1);
    first_valid = 1'b0;
    first_overflow = 1'b0;
  endtask

  task automatic preset_counter(int k, int value);
    reg_write(counter_reg(k), 32'(value));
    counts[k] = value;
  endtask

  task automatic preset_totals(longint corr, longint uncorr);
    reg_write(reg_corr_total, 32'(corr));
    reg_write(reg_uncorr_total, 32'(uncorr));
    corr_total   = corr;
    uncorr_total = uncorr;
    void'(update_corr());
  endtask

  task automatic check_event_regs(string where);
    u_apb.idle(SettleCycles);
    sync_model();
    u_apb.idle(2);
    for (int k = 0; k < NumCounters; k++) check_reg(counter_reg(k), where);
    check_reg(reg_corr_total, where);
    check_reg(reg_uncorr_total, where);
    check_reg(reg_err_first, where);
    check_reg(find_reg("ERR_FIRST_SEQ"), where);
    check_reg(find_reg("ERR_FIRST_ADDR_LO"), where);
    check_reg(find_reg("ERR_FIRST_ADDR_HI"), where);
    check_reg(reg_irq_status, where);
    check_outputs(where);
  endtask

  // MONITORS
  // Every cycle: the restore bit of every router equals restore_o, a pulse is
  // one cycle, both ends of a link agree and a killed router is flagged on
  // the facing port of every neighbour.
  int   restore_pulses = 0;
  int   restore_cycle = -1;
  logic restore_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (router_ctrl[t].restore !== restore) fail($sformatf("restore of router %0d differs", t));
        for (int d = 0; d < NumDirs; d++) begin
          automatic int neighbor = neighbor_of(t, d);
          if (neighbor < 0) begin
            if (router_ctrl[t].kill_port[d] || router_ctrl[t].neighbor_killed[d]) begin
              fail($sformatf("router %0d flags edge port %0d", t, d));
            end
          end else begin
            if (router_ctrl[t].kill_port[d] !== router_ctrl[neighbor].kill_port[(d+2)%NumDirs]) begin
              fail($sformatf("link %0d.%0d: the two ends differ", t, d));
            end
            if (router_ctrl[t].neighbor_killed[d] !== router_ctrl[neighbor].kill_router) begin
              fail($sformatf("router %0d port %0d: neighbour kill not seen", t, d));
            end
          end
        end
      end
      if (restore) begin
        restore_pulses++;
        restore_cycle = cycle;
        if (restore_prev) fail("restore pulse longer than one cycle");
      end
      restore_prev = restore;
    end else begin
      restore_prev = 1'b0;
    end
  end

  // Every cycle: every NI gets the same lifetime and allowance, and the
  // allowance is below the lifetime
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumTiles; t++) begin
        if (ni_ctrl[t].timeout !== ni_ctrl[0].timeout || ni_ctrl[t].allowance !== ni_ctrl[0].allowance) begin
          fail($sformatf("NI %0d: lifetime %0d and allowance %0d, NI 0: %0d and %0d", t,
                         ni_ctrl[t].timeout, ni_ctrl[t].allowance, ni_ctrl[0].timeout,
                         ni_ctrl[0].allowance));
        end
      end
      if (!(ni_ctrl[0].allowance < ni_ctrl[0].timeout)) begin
        fail($sformatf("allowance %0d not below the lifetime %0d", ni_ctrl[0].allowance,
                       ni_ctrl[0].timeout));
      end
    end
  end

  // RESET
  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    for (int k = 0; k < NumCounters; k++) counts[k] = 0;
    corr_total = 0;
    uncorr_total = 0;
    causes_seen = '0;
    first_valid = 1'b0;
    first_overflow = 1'b0;
  endtask

  task automatic randomize_status();
    @(negedge clk);
    for (int t = 0; t < NumTiles; t++) status[t] = $bits(router_status_t)'({$urandom, $urandom});
    @(negedge clk);
  endtask

  // TESTS

  // A restore waits while a port it revives, or the facing port at the other
  // end of that link, holds flits. Link (2,1)-(3,1) is bit 5 of LINK_KILL_H,
  // between router 6 port E and router 7 port W.
  localparam int WaitWest = 6;
  localparam int WaitEast = 7;
  localparam int WaitLinkBit = 5;
  localparam int PulseAfterEmpty = 3;  // register note, Restore
  localparam int WaitProbe = 40;

  task automatic set_wait_status(logic dead, logic west_empty, logic east_empty);
    @(negedge clk);
    status[WaitWest].dead[EastPort] = dead;
    status[WaitEast].dead[WestPort] = dead;
    status[WaitWest].vcs_empty[EastPort] = west_empty;
    status[WaitEast].vcs_empty[WestPort] = east_empty;
  endtask

  task automatic expect_no_pulse(int cycles, string where);
    int pulses_before = restore_pulses;
    repeat (cycles) @(posedge clk);
    #1;
    if (restore_pulses != pulses_before) fail($sformatf("%s: restore pulse while a port drains", where));
  endtask

  task automatic read_busy(logic expected, string where);
    logic [31:0] data;
    logic        slverr;
    apb(1'b0, RegInfo[reg_restore].offset, '0, '0, data, slverr);
    if (slverr || data !== {30'b0, expected, 1'b0}) fail($sformatf("%s: RESTORE reads %h", where, data));
  endtask

  // START while the link drains: accepted, BUSY set, no pulse
  task automatic start_waiting(string where);
    logic [31:0] data;
    logic        slverr;
    int          pulses_before = restore_pulses;
    apb(1'b1, RegInfo[reg_restore].offset, 32'h1, 4'h1, data, slverr);
    if (slverr) fail($sformatf("%s: START refused", where));
    expect_no_pulse(WaitProbe, where);
    read_busy(1'b1, where);
    apb(1'b1, RegInfo[reg_restore].offset, 32'h1, 4'h1, data, slverr);
    if (!slverr) fail($sformatf("%s: second START while waiting not refused", where));
    expect_no_pulse(4, where);
    if (restore_pulses != pulses_before) fail($sformatf("%s: pulse before the drain", where));
  endtask

  task automatic expect_pulse_after(int from, string where);
    int pulses_before = restore_pulses;
    repeat (PulseAfterEmpty + 2) @(posedge clk);
    #1;
    if (restore_pulses != pulses_before + 1) begin
      fail($sformatf("%s: %0d pulses, expected one", where, restore_pulses - pulses_before));
    end else if (restore_cycle - from > PulseAfterEmpty) begin
      fail($sformatf("%s: pulse %0d cycles after the drain, at most %0d", where, restore_cycle - from,
                     PulseAfterEmpty));
    end
  endtask

  task automatic test_restore_wait();
    int from;
    int pulse;

    @(negedge clk);
    for (int t = 0; t < NumTiles; t++) begin
      status[t].dead = '0;
      status[t].vcs_empty = '1;
    end

    // A dead, unkilled port with flits on one end, then on the other, then none
    set_wait_status(1'b1, 1'b0, 1'b1);
    u_apb.idle(4);
    start_waiting("west end full");
    set_wait_status(1'b1, 1'b1, 1'b0);
    expect_no_pulse(WaitProbe, "east end full");
    read_busy(1'b1, "east end full");
    set_wait_status(1'b1, 1'b1, 1'b1);
    from = cycle;
    expect_pulse_after(from, "both ends empty");
    pulse = restore_cycle;

    // BUSY counts from the pulse as for a restore without a wait
    for (int n = 0; n < BusyCycles + 4; n++) begin
      logic [31:0] data;
      logic        slverr;
      apb(1'b0, RegInfo[reg_restore].offset, '0, '0, data, slverr);
      if (slverr || data !== {30'b0, (u_apb.access_cycle - 1 - pulse) < BusyCycles, 1'b0}) begin
        fail($sformatf("RESTORE read %0d cycles after a held pulse: %h", u_apb.access_cycle - pulse, data));
      end
    end

    // A port that stays killed is not revived, so nothing waits for it
    set_wait_status(1'b1, 1'b0, 1'b0);
    reg_write(reg_kill_h, 32'(1) << WaitLinkBit);
    u_apb.idle(4);
    start_restore(pulse);
    u_apb.idle(BusyCycles + 2);
    reg_write(reg_kill_h, 32'h0);
    reg_write(reg_kill_router, 32'(1) << WaitEast);
    u_apb.idle(4);
    start_restore(pulse);
    u_apb.idle(BusyCycles + 2);
    reg_write(reg_kill_router, 32'h0);

    // Killing the link while the restore waits ends the wait
    u_apb.idle(4);
    start_waiting("link to be killed");
    reg_write(reg_kill_h, 32'(1) << WaitLinkBit);
    from = u_apb.access_cycle;
    expect_pulse_after(from, "kill during the wait");
    u_apb.idle(BusyCycles + 2);
    read_busy(1'b0, "after the wait");
    reg_write(reg_kill_h, 32'h0);

    set_wait_status(1'b0, 1'b1, 1'b1);
    u_apb.idle(4);
    check_all("restore wait end");
    check_outputs("restore wait end");
  endtask

  // Every register at reset, an access in the first cycle after reset, and a
  // reset in the middle of writes and events
  task automatic test_reset();
    logic [31:0] data;
    logic        slverr;

    // The first setup phase is the first cycle after the reset
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    u_apb.free_at = $time;
    apb(1'b0, IdOffset, '0, '0, data, slverr);
    if (slverr || data !== RegInfo[find_reg("ID")].reset) begin
      fail($sformatf("first access after reset: %h, slverr %b", data, slverr));
    end

    check_all("reset");
    check_outputs("reset");

    // A setup phase in the last cycle of a reset: the access phase is taken
    // as the setup, answered one cycle late, and the write holds
    begin
      int          index;
      logic [31:0] value;
      do index = $urandom_range(NumRegs - 1); while (index == reg_restore);
      value = $urandom;
      rst_n = 1'b0;
      model_reset();
      @(negedge clk);
      u_apb.free_at = $time;
      fork
        reg_write(index, value);
        begin
          @(posedge clk);
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
      check_reg(index, "write set up in reset");
      check_all("write set up in reset");
    end

    repeat (3) begin
      for (int n = 0; n < 40; n++) begin
        int index = $urandom_range(NumRegs - 1);
        if (index == reg_restore) continue;
        reg_write(index, $urandom, 4'($urandom));
      end
      repeat (5) begin
        event_t events[$];
        repeat ($urandom_range(1, 6)) events.push_back(random_event());
        fire(events);
      end
      // Reset while events are in the pipeline
      #3 rst_n = 1'b0;
      #20 rst_n = 1'b1;
      model_reset();
      for (int k = 0; k < NumCounters; k++) counts[k] = 0;
      corr_total = 0;
      uncorr_total = 0;
      first_valid = 1'b0;
      first_overflow = 1'b0;
      u_apb.idle(SettleCycles);
      check_all("after mid-run reset");
      check_outputs("after mid-run reset");
    end
  endtask

  // Random reads and writes of every register with random strobes, and
  // accesses to unmapped and misaligned addresses
  task automatic test_access();
    logic [31:0] data;
    logic        slverr;
    int          unmapped = 0;
    int          idles;

    for (int n = 0; n < 1500; n++) begin
      idles = $urandom_range(3);
      if (idles != 0) u_apb.idle(idles - 1);

      if ($urandom_range(99) < 15) begin
        logic [15:0] addr;
        logic        write;
        do addr = 16'($urandom); while (find_offset(addr) >= 0);
        // Half of them next to a mapped register
        if ($urandom_range(1)) begin
          addr = RegInfo[$urandom_range(NumRegs-1)].offset + 16'($urandom_range(1, 3));
        end
        write = $urandom_range(1);
        apb(write, addr, $urandom, 4'($urandom), data, slverr);
        if (!slverr) fail($sformatf("unmapped %h: no PSLVERR", addr));
        if (!write && data !== '0) fail($sformatf("unmapped %h: read data %h", addr, data));
        unmapped++;
      end else begin
        int index = $urandom_range(NumRegs - 1);
        if ($urandom_range(1)) begin
          logic [31:0] value = $urandom;
          case ($urandom_range(
              3
          ))
            0: value = '1;
            1: value = '0;
            default: ;
          endcase
          if (index == reg_restore) value[0] = 1'b0;
          reg_write(index, value, 4'($urandom));
          // Let CORR settle when the write made the total pass the threshold
          if (update_corr()) u_apb.idle(2);
          check_outputs($sformatf("after write of %s", names[index]));
        end else begin
          check_reg(index, "random");
        end
      end

      if (n % 300 == 299) begin
        randomize_status();
        check_all("sweep");
      end
    end
    if (unmapped == 0) fail("no unmapped access was made");
    check_all("end");
  endtask

  // Every word of the NI block that no register occupies, and every misaligned
  // address of the NI registers, with the NI registers away from their reset
  // values: PSLVERR, read data zero, and no register changes
  task automatic test_ni_unused();
    logic [31:0] data;
    logic        slverr;
    int          unused = 0;
    int          misaligned = 0;

    for (int i = 0; i < NumRegs; i++) begin
      if (RegInfo[i].offset[15:12] == 4'h2) reg_write(i, $urandom);
    end
    check_all("NI registers written");

    for (int word = 0; word < 'h400; word++) begin
      logic [15:0] addr = 16'h2000 + 16'(4 * word);
      int          index = find_offset(addr);
      if (index < 0) begin
        apb(1'b1, addr, $urandom, 4'hF, data, slverr);
        if (!slverr) fail($sformatf("write of unused NI offset %h: no PSLVERR", addr));
        apb(1'b0, addr, '0, '0, data, slverr);
        if (!slverr) fail($sformatf("read of unused NI offset %h: no PSLVERR", addr));
        if (data !== '0) fail($sformatf("read of unused NI offset %h: data %h", addr, data));
        unused++;
      end else begin
        for (int low = 1; low < 4; low++) begin
          apb(1'b1, addr + 16'(low), $urandom, 4'hF, data, slverr);
          if (!slverr) fail($sformatf("write of misaligned %h: no PSLVERR", addr + 16'(low)));
          apb(1'b0, addr + 16'(low), '0, '0, data, slverr);
          if (!slverr) fail($sformatf("read of misaligned %h: no PSLVERR", addr + 16'(low)));
          if (data !== '0) fail($sformatf("read of misaligned %h: data %h", addr + 16'(low), data));
          misaligned++;
        end
      end
      if (word % 64 == 63) check_outputs($sformatf("after NI word %0d", word));
    end

    if (unused != 'h400 - NumTiles * 4) fail($sformatf("%0d unused NI words, expected %0d", unused,
                                                        'h400 - NumTiles * 4));
    if (misaligned != NumTiles * 4 * 3) fail($sformatf("%0d misaligned NI addresses", misaligned));
    check_all("after the unused NI offsets");
  endtask

  // Kill of every link and every router, alone and in random sets
  task automatic test_kill();
    for (int vertical = 0; vertical < 2; vertical++) begin
      int links = vertical ? (MeshY - 1) * MeshX : MeshY * (MeshX - 1);
      int index = vertical ? reg_kill_v : reg_kill_h;
      for (int l = 0; l < links; l++) begin
        int flagged = 0;
        reg_write(index, 32'd1 << l);
        check_outputs($sformatf("kill of link %0d of %s", l, names[index]));
        for (int t = 0; t < NumTiles; t++) flagged += $countones(router_ctrl[t].kill_port);
        if (flagged != 2)
          fail($sformatf("link %0d of %s: %0d ports flagged", l, names[index], flagged));
        reg_write(index, 32'd0);
      end
    end

    for (int r = 0; r < NumTiles; r++) begin
      int flagged = 0;
      int neighbors = 0;
      reg_write(reg_kill_router, 32'd1 << r);
      check_outputs($sformatf("kill of router %0d", r));
      for (int d = 0; d < NumDirs; d++) neighbors += (neighbor_of(r, d) >= 0);
      for (int t = 0; t < NumTiles; t++) flagged += $countones(router_ctrl[t].neighbor_killed);
      if (flagged != neighbors) fail($sformatf("router %0d: %0d facing ports flagged", r, flagged));
    end
    reg_write(reg_kill_router, 32'd0);

    repeat (60) begin
      int index = ($urandom_range(
          2
      ) == 0) ? reg_kill_h : ($urandom_range(
          1
      ) ? reg_kill_v : reg_kill_router);
      reg_write(index, $urandom, 4'($urandom));
      check_outputs("random kill");
    end
    check_all("kill end");
  endtask

  // Restore pulse, BUSY and the refusal of a restore while busy
  task automatic start_restore(output int pulse);
    int pulses_before = restore_pulses;
    reg_write(reg_restore, 32'h1);
    @(posedge clk);
    #1;
    if (restore_pulses != pulses_before + 1) fail("accepted restore gave no pulse");
    pulse = restore_cycle;
    if (pulse != u_apb.access_cycle + 1) begin
      fail($sformatf("restore pulse in cycle %0d, access in %0d", pulse, u_apb.access_cycle));
    end
  endtask

  task automatic test_restore();
    logic [31:0] data;
    logic        slverr;
    int          pulse;
    int          pulses_before;

    // Every port empty, so no restore waits for a drain
    @(negedge clk);
    for (int t = 0; t < NumTiles; t++) status[t].vcs_empty = '1;

    // Kill state survives a restore
    reg_write(reg_kill_h, 32'h5);
    reg_write(reg_kill_router, 32'h20);

    for (int delay = 0; delay <= BusyCycles + 2; delay++) begin
      u_apb.idle(BusyCycles + 2);
      start_restore(pulse);
      pulses_before = restore_pulses;
      if (delay > 0) u_apb.idle(delay - 1);
      apb(1'b1, RegInfo[reg_restore].offset, 32'h1, 4'h1, data, slverr);
      if (u_apb.access_cycle - pulse < BusyCycles) begin
        if (!slverr)
          fail($sformatf(
               "restore %0d cycles after a restore: no PSLVERR", u_apb.access_cycle - pulse));
        @(posedge clk);
        #1;
        if (restore_pulses != pulses_before) fail("refused restore gave a pulse");
      end else begin
        if (slverr)
          fail($sformatf("restore %0d cycles after a restore: PSLVERR", u_apb.access_cycle - pulse
               ));
        @(posedge clk);
        #1;
        if (restore_pulses != pulses_before + 1 || restore_cycle != u_apb.access_cycle + 1) begin
          fail("restore after the busy window gave no pulse in the next cycle");
        end
      end
    end

    // BUSY as seen by reads, whose data is taken in the setup phase
    u_apb.idle(BusyCycles + 2);
    start_restore(pulse);
    for (int n = 0; n < BusyCycles + 4; n++) begin
      logic busy_expected;
      apb(1'b0, RegInfo[reg_restore].offset, '0, '0, data, slverr);
      busy_expected = (u_apb.access_cycle - 1 - pulse) < BusyCycles;
      if (slverr || data !== {30'b0, busy_expected, 1'b0}) begin
        fail($sformatf(
             "RESTORE read %0d cycles after the pulse: %h", u_apb.access_cycle - pulse, data));
      end
    end

    // Writes that do not start a restore are never refused
    u_apb.idle(BusyCycles + 2);
    start_restore(pulse);
    pulses_before = restore_pulses;
    apb(1'b1, RegInfo[reg_restore].offset, 32'h0, 4'hF, data, slverr);
    if (slverr) fail("RESTORE write of zero while busy: PSLVERR");
    apb(1'b1, RegInfo[reg_restore].offset, 32'h1, 4'hE, data, slverr);
    if (slverr) fail("RESTORE write without byte 0 while busy: PSLVERR");
    u_apb.idle(BusyCycles + 2);
    apb(1'b1, RegInfo[reg_restore].offset, 32'h1, 4'hE, data, slverr);
    if (slverr) fail("RESTORE write without byte 0: PSLVERR");
    if (restore_pulses != pulses_before) fail("a write without START gave a pulse");

    check_all("restore end");
    check_outputs("restore end");
  endtask

  // First-error capture: priority under simultaneous errors, hold, overflow, clear
  task automatic expect_first(event_t events[$], string where);
    clear_record();
    fire(events);
    check_event_regs(where);
  endtask

  task automatic test_first_error();
    event_t a;
    event_t b;
    event_t events[$];

    // Two tiles: the lower tile wins whatever its unit and code
    a = event_of(9, UnitRouter, 1, 2);
    b = event_of(3, UnitTgt, 9, 0);
    expect_first({a, b}, "two tiles");

    // One tile: router before initiator NI before target NI
    a = event_of(6, UnitTgt, 0, 0);
    b = event_of(6, UnitIni, 9, 0);
    expect_first({a, b}, "initiator before target");
    a = event_of(6, UnitRouter, 6, LocalPort);
    expect_first({a, b}, "router before initiator");

    // One router: lower code, then lower port
    a = event_of(12, UnitRouter, 5, 0);
    b = event_of(12, UnitRouter, 4, 3);
    expect_first({a, b}, "lower code");
    a = event_of(12, UnitRouter, 2, 3);
    b = event_of(12, UnitRouter, 2, 1);
    expect_first({a, b}, "lower port");

    // Events that are only counted are never captured
    a = event_of(0, UnitRouter, 0, 0);
    b = event_of(1, UnitIni, 7, 0);
    expect_first({a, b, event_of(15, UnitTgt, 6, 0)}, "counted only");

    // A held record survives later errors, which set OVERFLOW
    clear_record();
    fire({event_of(10, UnitIni, 2, 0)});
    fire({event_of(0, UnitRouter, 1, 0)});
    check_event_regs("held record");

    // A clear in the capture cycle of a new error leaves the new error
    events = {event_of(4, UnitRouter, 3, 1)};
    fire(events);
    u_apb.idle(SettleCycles);
    write_with_events(reg_err_first, 32'h1, {event_of(14, UnitTgt, 8, 0)}, CaptureLatency);
    first_valid = 1'b1;
    first_overflow = 1'b1;
    first_event = last_pick;
    if (first_event.tile != 14) fail("model: the new error was not the one fired");
    check_event_regs("clear with a new error");

    // Random sets of simultaneous events
    repeat (300) begin
      events.delete();
      repeat ($urandom_range(1, 5)) events.push_back(random_event($urandom_range(1)));
      expect_first(events, "random");
    end
  endtask

  // Per-source counters and totals: random traffic, saturation, a write
  // during traffic
  task automatic test_counters();
    event_t events[$];

    repeat (20) begin
      repeat ($urandom_range(
          1, 40
      )) begin
        events.delete();
        repeat ($urandom_range(0, 30)) events.push_back(random_event());
        fire(events);
      end
      check_event_regs("traffic");
    end

    // Several events of one kind from one source in every cycle, at the most
    // that each input field carries
    repeat (40) begin
      events.delete();
      repeat (7) events.push_back(event_of(9, UnitRouter, 0, 2));
      repeat (3) events.push_back(event_of(9, UnitRouter, 1, 1));
      repeat (3) events.push_back(event_of(9, UnitRouter, 2, 3));
      repeat (2) events.push_back(event_of(12, UnitTgt, 5, 0));
      repeat (2) events.push_back(event_of(12, UnitTgt, 10, 0));
      repeat (2) events.push_back(event_of(3, UnitIni, 11, 0));
      repeat ($urandom_range(0, 10)) events.push_back(random_event());
      fire(events);
    end
    check_event_regs("several events of one source a cycle");

    // Saturation of every counter and both totals, with several events a cycle
    for (int k = 0; k < NumCounters; k++) preset_counter(k, CounterMax - $urandom_range(3));
    preset_totals(longint'(TotalMax) - $urandom_range(3), longint'(TotalMax) - $urandom_range(3));
    repeat (20) begin
      events.delete();
      repeat ($urandom_range(5, 60)) events.push_back(random_event());
      fire(events);
    end
    check_event_regs("saturation");
    for (int k = 0; k < NumCounters; k++) begin
      if (counts[k] != CounterMax) fail($sformatf("counter %0d did not reach saturation", k));
    end

    // A written value plus the events counted in the cycle the write lands.
    // Events pulse every cycle on drained; the write lands at the end of its
    // access cycle A, together with the events of cycle A - CaptureLatency.
    begin
      int k = 5;
      int value = 1000;
      int pulses[int];
      int total = 0;
      int write_cycle;
      preset_counter(k, 0);
      u_apb.idle(SettleCycles);
      // The record is held, so these errors only set OVERFLOW
      if (!first_valid || !first_overflow) fail("write during traffic: record not held");
      fork
        begin
          u_apb.idle(3);
          reg_write(counter_reg(k), 32'(value));
          write_cycle = u_apb.access_cycle;
        end
        begin
          for (int n = 0; n < 16; n++) begin
            events.delete();
            repeat ($urandom_range(
                1, 5
            )) begin
              events.push_back(
                  event_of($urandom_range(NumTiles - 1), UnitRouter, k, $urandom_range(NumPorts - 1)
                  ));
            end
            @(negedge clk);
            foreach (events[i]) void'(set_event(events[i]));
            pulses[cycle] = $countones(router_events[0].drained);
            for (int t = 1; t < NumTiles; t++)
            pulses[cycle] += $countones(router_events[t].drained);
            @(negedge clk);
            router_events = '0;
          end
        end
      join
      foreach (pulses[c]) if (c >= write_cycle - CaptureLatency) total += pulses[c];
      u_apb.idle(SettleCycles);
      counts[k] = value + total;
      model[counter_reg(k)] = 32'(counts[k]);
      check_reg(counter_reg(k), "write during traffic");
      // The totals took every event of this run
      foreach (pulses[c]) uncorr_total += pulses[c];
      causes_seen[5] = 1'b1;
    end
    check_event_regs("counters end");
  endtask

  // Both interrupts: every fault cause, masks, W1C, the correctable threshold
  task automatic test_irq();
    event_t        ev;
    logic          slverr;
    logic   [31:0] data;
    int            threshold;

    // Each fault cause alone
    for (int cause = 0; cause < NumCauses; cause++) begin
      do ev = random_event(1); while (cause_of(ev) != cause);
      fire({ev});
      check_event_regs($sformatf("cause %0d", cause));
      if (!irq_fault) fail($sformatf("cause %0d: irq_fault_o low", cause));
      // A zero, and ones in a byte not written, clear nothing
      reg_write(reg_irq_status, 32'h0);
      reg_write(reg_irq_status, 32'h0FF, 4'hE);
      check_reg(reg_irq_status, "W1C without ones");
      reg_write(reg_irq_status, 32'(1) << cause);
      check_reg(reg_irq_status, "W1C");
      check_outputs("W1C");
      clear_record();
    end

    // A status bit set in the cycle it is cleared stays set
    for (int cause = 0; cause < NumCauses; cause++) begin
      do ev = random_event(1); while (cause_of(ev) != cause);
      fire({ev});
      u_apb.idle(SettleCycles);
      write_with_events(reg_irq_status, 32'(1) << cause, {ev}, CaptureLatency);
      check_event_regs($sformatf("clear with a new cause %0d", cause));
      if (!irq_fault) fail("a cause set while cleared left irq_fault_o low");
      reg_write(reg_irq_status, (32'(1) << NumCauses) - 1);
      clear_record();
    end

    // Events that are only counted raise nothing
    fire({
         event_of(2, UnitIni, 1, 0),
         event_of(3, UnitTgt, 3, 0),
         event_of(4, UnitIni, 4, 0),
         event_of(5, UnitTgt, 7, 0),
         event_of(6, UnitRouter, 0, 1),
         event_of(7, UnitTgt, 11, 0),
         event_of(7, UnitTgt, 11, 0)
         });
    check_event_regs("counted only");
    if (irq_fault || irq_corr) fail("counted-only events raised an interrupt");

    // Masked fault: status set, output low until enabled
    reg_write(reg_irq_enable, 32'h100);
    fire({event_of(7, UnitRouter, 4, 2)});
    check_event_regs("masked fault");
    if (irq_fault) fail("masked fault raised irq_fault_o");
    reg_write(reg_irq_enable, 32'h17F);
    check_outputs("fault unmasked");
    if (!irq_fault) fail("unmasked fault left irq_fault_o low");
    reg_write(reg_irq_status, 32'h7F);
    check_outputs("fault cleared");
    clear_record();

    // Correctable threshold
    threshold = $urandom_range(2, 6);
    preset_totals(0, uncorr_total);
    reg_write(reg_threshold, 32'(threshold));
    for (int n = 0; n < threshold; n++) begin
      fire({event_of($urandom_range(NumTiles - 1), UnitRouter, 0, n % 4)});
      check_event_regs("corr below threshold");
      if (irq_corr) fail("irq_corr_o before the threshold was passed");
    end
    fire({event_of(1, UnitRouter, 0, 0)});
    check_event_regs("corr threshold passed");
    if (!irq_corr || irq_fault) fail("passing the threshold: wrong interrupts");

    // Cleared while above: no new interrupt until it is passed again
    reg_write(reg_irq_status, 32'h100);
    fire({event_of(1, UnitRouter, 0, 1)});
    check_event_regs("corr above after clear");
    if (irq_corr) fail("irq_corr_o again without a new pass");
    preset_totals(0, uncorr_total);
    fire({
         event_of(0, UnitRouter, 0, 0),
         event_of(0, UnitRouter, 0, 1),
         event_of(8, UnitRouter, 0, 2),
         event_of(9, UnitRouter, 0, 3),
         event_of(15, UnitRouter, 0, 0),
         event_of(15, UnitRouter, 0, 2),
         event_of(11, UnitRouter, 0, 1)
         });
    check_event_regs("corr passed by several in a cycle");

    // CORR set in the cycle it is cleared stays set
    preset_totals(threshold, uncorr_total);
    write_with_events(reg_irq_status, 32'h100, {event_of(5, UnitRouter, 0, 2)}, CorrLatency);
    check_event_regs("clear with a new pass");
    if (!irq_corr) fail("CORR set while cleared left irq_corr_o low");

    // Masked: status set, output low
    reg_write(reg_irq_status, 32'h100);
    reg_write(reg_irq_enable, 32'h07F);
    preset_totals(0, uncorr_total);
    repeat (threshold + 1) fire({event_of(3, UnitRouter, 0, 3)});
    check_event_regs("corr masked");
    if (irq_corr) fail("masked corr raised irq_corr_o");
    reg_write(reg_irq_enable, 32'h17F);
    check_outputs("corr unmasked");

    // A threshold written below the total passes it too
    reg_write(reg_irq_status, 32'h100);
    reg_write(reg_threshold, 32'hFFFF);
    void'(update_corr());
    reg_write(reg_threshold, 32'(threshold - 1));
    if (!update_corr()) fail("model: threshold write should pass");
    u_apb.idle(2);
    check_reg(reg_irq_status, "threshold lowered");
    check_outputs("threshold lowered");
    apb(1'b1, RegInfo[reg_irq_status].offset, 32'h100, 4'hF, data, slverr);
    model_write(reg_irq_status, 32'h100, 4'hF);
    check_event_regs("irq end");
  endtask

  // One lifetime for every NI. The former per-tile timeout bits of NI_CTRL
  // are written apart on two tiles and change nothing; LIFETIME reaches all
  // NIs alike, and every write that would leave the allowance at or above
  // the lifetime is refused with PSLVERR, including writes by strobes.
  function automatic logic [31:0] lifetime_value(int lifetime, int allowance);
    return put(LifetimeLifetimeLsb, LifetimeLifetimeWidth, 32'(lifetime))
        | put(LifetimeAllowanceLsb, LifetimeAllowanceWidth, 32'(allowance));
  endfunction

  task automatic lifetime_write(int lifetime, int allowance, logic [3:0] strb, logic refuse,
                                string what);
    logic [31:0] data = lifetime_value(lifetime, allowance);
    if (write_refused(reg_lifetime, data, strb) !== refuse) begin
      fail($sformatf("%s: the model %s the write", what, refuse ? "takes" : "refuses"));
    end
    reg_write(reg_lifetime, data, strb);
    check_reg(reg_lifetime, what);
    check_outputs(what);
  endtask

  task automatic test_lifetime();
    int ni_ctrl0 = find_offset(NiCtrlOffset);
    int ni_ctrl3 = find_offset(NiCtrlOffset + 16'd3 * NiCtrlStride);
    int refused = 0;
    int taken = 0;

    check_reg(reg_lifetime, "reset");
    check_outputs("reset");

    // Tiles (0,0) and (3,0) programmed 400 and 2000 apart in the old timeout bits
    reg_write(ni_ctrl0, 32'd400);
    reg_write(ni_ctrl3, 32'd2000 | 32'h0001_0000);
    check_reg(ni_ctrl0, "per-tile timeout bits");
    check_reg(ni_ctrl3, "per-tile timeout bits");
    check_outputs("per-tile timeout bits");
    if (ni_ctrl[0].timeout !== ni_ctrl[3].timeout) fail("tiles 0 and 3 have different lifetimes");

    // Legal values, the edges among them
    lifetime_write(400, 300, 4'hF, 1'b0, "lifetime 400, allowance 300");
    lifetime_write(400, 399, 4'hF, 1'b0, "allowance one below the lifetime");
    lifetime_write(1, 0, 4'hF, 1'b0, "lifetime 1, allowance 0");
    lifetime_write(2047, 2046, 4'hF, 1'b0, "largest values");

    // Refused: equal, above, a zero lifetime
    lifetime_write(500, 500, 4'hF, 1'b1, "allowance equal to the lifetime");
    lifetime_write(500, 501, 4'hF, 1'b1, "allowance above the lifetime");
    lifetime_write(0, 0, 4'hF, 1'b1, "lifetime zero");
    lifetime_write(2047, 2047, 4'hF, 1'b1, "both at the largest value");

    // Strobes: each write alone is judged with the bytes it leaves
    lifetime_write(300, 290, 4'hF, 1'b0, "lifetime 300, allowance 290");
    lifetime_write(0, 0, 4'h1, 1'b1, "low lifetime byte to 256, below the allowance");
    lifetime_write(0, 0, 4'h3, 1'b1, "lifetime bytes to zero");
    lifetime_write(0, 700, 4'hC, 1'b1, "allowance bytes above the lifetime");
    lifetime_write(0, 299, 4'hC, 1'b0, "allowance bytes just below the lifetime");
    lifetime_write(0, 0, 4'h1, 1'b1, "low lifetime byte to 256, below the new allowance");
    lifetime_write(0, 0, 4'h0, 1'b0, "no strobe");
    lifetime_write(1024, 256, 4'hF, 1'b0, "back to the reset values");

    // Random values and strobes against the model
    for (int n = 0; n < 600; n++) begin
      logic [31:0] data = $urandom;
      logic [3:0] strb = 4'($urandom);
      if (n % 3 == 0) data = lifetime_value($urandom_range(2047), $urandom_range(2047));
      if (write_refused(reg_lifetime, data, strb)) refused++;
      else taken++;
      reg_write(reg_lifetime, data, strb);
      if (n % 10 == 0) check_reg(reg_lifetime, "random");
      if (n % 25 == 0) check_outputs("random");
    end
    if (refused < 50 || taken < 50) fail($sformatf("%0d writes refused and %0d taken", refused, taken));
    $display("tb_regs lifetime: %0d random writes refused, %0d taken", refused, taken);
    check_all("end");
    check_outputs("end");
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    for (int i = 0; i < NumRegs; i++) names[i] = reg_name(i);

    reg_corr_total = find_reg("CORR_TOTAL");
    reg_uncorr_total = find_reg("UNCORR_TOTAL");
    reg_threshold = find_reg("CORR_IRQ_THRESHOLD");
    reg_irq_status = find_reg("IRQ_STATUS");
    reg_irq_enable = find_reg("IRQ_ENABLE");
    reg_err_first = find_reg("ERR_FIRST");
    reg_restore = find_reg("RESTORE");
    reg_fault_ctrl = find_reg("FAULT_CTRL");
    reg_kill_h = find_reg("LINK_KILL_H");
    reg_kill_v = find_reg("LINK_KILL_V");
    reg_kill_router = find_reg("ROUTER_KILL");
    reg_lifetime = find_reg("LIFETIME");

    router_events = '0;
    ini_events = '0;
    tgt_events = '0;
    for (int t = 0; t < NumTiles; t++) status[t] = $bits(router_status_t)'({$urandom, $urandom});

    apply_reset();
    randomize_status();

    case (test_name)
      "reset": test_reset();
      "access": test_access();
      "ni_unused": test_ni_unused();
      "kill": test_kill();
      "restore": test_restore();
      "restore_wait": test_restore_wait();
      "first_error": test_first_error();
      "counters": test_counters();
      "irq": test_irq();
      "lifetime": test_lifetime();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    u_apb.idle(4);
    if (u_apb.transfers == 0) fail("no APB transfer was made");
    if (errors == 0) begin
      $display("PASS tb_regs %s seed=%0d (%0d transfers, %0d cycles)", test_name, seed,
               u_apb.transfers, cycle);
    end else begin
      $error("tb_regs %s: %0d mismatches", test_name, errors);
    end
    $finish;
  end

endmodule
