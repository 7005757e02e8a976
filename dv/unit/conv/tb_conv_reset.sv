// The target chain of one port width under fabric resets that fall while requests wait in the converter or the slices,
// and with +unexpected or +open under responses of the slave that match no request.
module tb_conv_reset;
  timeunit 1ps; timeprecision 1ps;

  import tmw_axi_pkg::*;

  localparam int unsigned EpPeriod = 1876;
  localparam int unsigned FabricPeriod = 2604;
  localparam int unsigned WatchdogCycles = 400_000;  // endpoint cycles
  localparam int unsigned MaxDelay = 12;             // endpoint edges from the trigger to the reset
`ifdef TB_CONV_64
  typedef tgt64_req_t port_req_t;
  typedef tgt64_rsp_t port_rsp_t;
  localparam int unsigned PortW = 64;
`elsif TB_CONV_128
  typedef tgt128_req_t port_req_t;
  typedef tgt128_rsp_t port_rsp_t;
  localparam int unsigned PortW = 128;
`else
  typedef tgt256_req_t port_req_t;
  typedef tgt256_rsp_t port_rsp_t;
  localparam int unsigned PortW = 256;
`endif
  localparam int unsigned RowBytes = PortW / 8;
  localparam int unsigned IdW = tmw_pkg::SlaveIdW;
  localparam logic [3:0] Modifiable = 4'b0011;
  localparam logic [3:0] Device = 4'b0000;
  localparam logic [1:0] RespOkay = 2'b00;

  // CLOCKS AND RESETS
  logic ep_clk = 1'b0;
  logic fab_clk = 1'b0;
  logic ep_rst_raw_n = 1'b1;
  logic fab_rst_raw_n = 1'b1;
  logic ep_rst_n;
  logic fab_rst_n;
  int   ep_cycle = 0;

  initial begin
    tb_axi_util_pkg::seed_process("endpoint clock");
    forever #(EpPeriod / 2) ep_clk = ~ep_clk;
  end

  initial begin
    tb_axi_util_pkg::seed_process("fabric clock");
    #($urandom_range(FabricPeriod) + 1);
    forever #(FabricPeriod / 2) fab_clk = ~fab_clk;
  end

  always @(posedge ep_clk) ep_cycle <= ep_cycle + 1;

  tmw_rst_sync u_ep_rst_sync (
    .clk_i (ep_clk),
    .rst_ni(ep_rst_raw_n),
    .rst_no(ep_rst_n)
  );

  tmw_rst_sync u_fab_rst_sync (
    .clk_i (fab_clk),
    .rst_ni(fab_rst_raw_n),
    .rst_no(fab_rst_n)
  );

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("tb_conv_reset: %s", msg);
  endtask

  // DESIGN
  tgt128_req_t fab_req;
  tgt128_rsp_t fab_rsp;
  tgt128_req_t ep_req;
  tgt128_rsp_t ep_rsp;
  port_req_t   mid_req;
  port_rsp_t   mid_rsp;
  port_req_t   port_req;
  port_rsp_t   port_rsp;
  logic        fab_open;
  logic        ep_open;
  logic        fab_b_stray;
  logic        fab_r_stray;

  tmw_axi_cdc #(
    .Target(1'b1),
    .IdW   (IdW),
    .req_t (tgt128_req_t),
    .rsp_t (tgt128_rsp_t)
  ) u_cdc (
    .slv_clk_i      (fab_clk),
    .slv_rst_ni     (fab_rst_n),
    .slv_req_i      (fab_req),
    .slv_rsp_o      (fab_rsp),
    .slv_aw_cont_i  (1'b0),
    .slv_ar_cont_i  (1'b0),
    .slv_down_o     (),
    .slv_far_reset_o(),
    .slv_open_o     (fab_open),
    .slv_b_stray_o  (fab_b_stray),
    .slv_r_stray_o  (fab_r_stray),
    .mst_clk_i      (ep_clk),
    .mst_rst_ni     (ep_rst_n),
    .mst_req_o      (ep_req),
    .mst_rsp_i      (ep_rsp),
    .mst_down_o     (),
    .mst_open_o     (ep_open)
  );

  // The converter of the tile for this width
`ifdef TB_CONV_64
  tmw_axi_downsize #(
    .WideW       (128),
    .NarrowW     (64),
    .IdW         (IdW),
    .wide_req_t  (tgt128_req_t),
    .wide_rsp_t  (tgt128_rsp_t),
    .narrow_req_t(port_req_t),
    .narrow_rsp_t(port_rsp_t)
  ) u_downsize (
    .clk_i        (ep_clk),
    .rst_ni       (ep_rst_n),
    .wide_req_i   (ep_req),
    .wide_rsp_o   (ep_rsp),
    .narrow_req_o (mid_req),
    .narrow_rsp_i (mid_rsp),
    .aw_cont_o    (),
    .ar_cont_o    (),
    .narrow_open_i(1'b1)
  );
`elsif TB_CONV_128
  assign mid_req = ep_req;
  assign ep_rsp  = mid_rsp;
`else
  tmw_axi_upsize #(
    .NarrowW     (128),
    .WideW       (256),
    .IdW         (IdW),
    .NumIdLanes  (8),
    .PackBytes   (tmw_pkg::PieceBytes),
    .narrow_req_t(tgt128_req_t),
    .narrow_rsp_t(tgt128_rsp_t),
    .wide_req_t  (port_req_t),
    .wide_rsp_t  (port_rsp_t)
  ) u_upsize (
    .clk_i       (ep_clk),
    .rst_ni      (ep_rst_n),
    .narrow_req_i(ep_req),
    .narrow_rsp_o(ep_rsp),
    .wide_req_o  (mid_req),
    .wide_rsp_i  (mid_rsp)
  );
`endif

  tmw_axi_req_slice #(
    .req_t(port_req_t),
    .rsp_t(port_rsp_t)
  ) u_slice (
    .clk_i    (ep_clk),
    .rst_ni   (ep_rst_n),
    .open_i   (ep_open),
    .slv_req_i(mid_req),
    .slv_rsp_o(mid_rsp),
    .mst_req_o(port_req),
    .mst_rsp_i(port_rsp)
  );

  // SLAVE
  // A memory that takes write data only for an address it has taken, so data that reaches
  // the port without its address stays on offer and is found at the end of the case. It
  // answers in order, and stalls AWREADY and ARREADY for a set number of cycles per address.
  typedef struct {
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    logic [IdW-1:0]  id;
  } burst_t;

  byte unsigned memory[longint unsigned];
  burst_t       slave_writes[$];
  burst_t       slave_reads[$];
  logic [IdW-1:0] b_queue[$];
  int           aw_stall = 0;
  int           ar_stall = 0;
  int           aw_wait = 0;
  int           ar_wait = 0;
  int           w_beat = 0;
  int           r_beat = 0;
  int           executed_writes = 0;
  int           slave_aw_taken = 0;
  // Responses that match no request, offered ahead of the slave's own, and holds on the
  // slave's own responses
  logic [IdW-1:0] inject_b[$];
  burst_t       inject_r[$];
  bit           hold_b = 1'b0;
  bit           hold_r = 1'b0;
  bit           b_injected = 1'b0;  // the B on offer comes from inject_b
  bit           r_injected = 1'b0;  // the R burst on offer comes from inject_r

  function automatic byte unsigned memory_byte(longint unsigned addr);
    return memory.exists(addr) ? memory[addr] : tb_axi_util_pkg::initial_byte(addr);
  endfunction

  function automatic longint unsigned beat_row(burst_t b, int n);
    return tb_axi_util_pkg::beat_addr(b.addr, b.size, b.len, b.burst, n) / RowBytes * RowBytes;
  endfunction

  // The outputs are registered, so the model never races the design at an edge. A burst
  // keeps its source until its last beat.
  function automatic port_rsp_t slave_response();
    port_rsp_t rsp = '0;
    rsp.aw_ready = aw_wait >= aw_stall;
    rsp.ar_ready = ar_wait >= ar_stall;
    rsp.w_ready  = slave_writes.size() != 0;
    b_injected   = inject_b.size() != 0;
    rsp.b_valid  = b_injected || (!hold_b && b_queue.size() != 0);
    if (rsp.b_valid) rsp.b.id = b_injected ? inject_b[0] : b_queue[0];
    rsp.b.resp   = RespOkay;
    if (r_beat == 0) r_injected = inject_r.size() != 0;
    rsp.r_valid  = r_injected || (!hold_r && slave_reads.size() != 0);
    if (rsp.r_valid) begin
      burst_t burst = r_injected ? inject_r[0] : slave_reads[0];
      rsp.r.id   = burst.id;
      rsp.r.last = r_beat == burst.len;
      for (int b = 0; b < RowBytes; b++) begin
        rsp.r.data[8*b+:8] = memory_byte(beat_row(burst, r_beat) + longint'(b));
      end
    end
    rsp.r.resp = RespOkay;
    return rsp;
  endfunction

  always @(posedge ep_clk or negedge ep_rst_n) begin
    if (!ep_rst_n) begin
      aw_wait = 0;
      ar_wait = 0;
      r_beat = 0;
      port_rsp <= '0;
    end else begin
      // The slave answers OKAY only, so an error here is the answer of the slices to a cut
      // request, which must wait until the slave has answered every request it took
      if (mid_rsp.b_valid && mid_req.b_ready && mid_rsp.b.resp != RespOkay
          && (b_queue.size() != 0 || slave_writes.size() != 0)) begin
        fail($sformatf("a cut write was answered at cycle %0d while the slave held %0d writes",
                       ep_cycle, b_queue.size() + slave_writes.size()));
      end
      if (mid_rsp.r_valid && mid_req.r_ready && mid_rsp.r.resp != RespOkay && slave_reads.size() != 0) begin
        fail($sformatf("a cut read was answered at cycle %0d while the slave held %0d reads",
                       ep_cycle, slave_reads.size()));
      end

      aw_wait = !port_req.aw_valid || port_rsp.aw_ready ? 0 : aw_wait + 1;
      ar_wait = !port_req.ar_valid || port_rsp.ar_ready ? 0 : ar_wait + 1;
      if (port_req.aw_valid && port_rsp.aw_ready) begin
        slave_aw_taken++;
        slave_writes.push_back('{port_req.aw.addr, port_req.aw.len, port_req.aw.size,
                                 port_req.aw.burst, port_req.aw.id});
      end
      if (port_req.w_valid && port_rsp.w_ready) begin
        for (int b = 0; b < RowBytes; b++) begin
          if (port_req.w.strb[b]) begin
            memory[beat_row(slave_writes[0], w_beat) + longint'(b)] = port_req.w.data[8*b+:8];
          end
        end
        if (port_req.w.last != (w_beat == slave_writes[0].len)) begin
          fail($sformatf("WLAST %0d on beat %0d of a write of %0d beats", port_req.w.last,
                         w_beat, slave_writes[0].len + 1));
        end
        if (port_req.w.last) begin
          b_queue.push_back(slave_writes[0].id);
          void'(slave_writes.pop_front());
          executed_writes++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (port_rsp.b_valid && port_req.b_ready) begin
        if (b_injected) void'(inject_b.pop_front());
        else void'(b_queue.pop_front());
      end
      if (port_req.ar_valid && port_rsp.ar_ready) begin
        slave_reads.push_back('{port_req.ar.addr, port_req.ar.len, port_req.ar.size,
                                port_req.ar.burst, port_req.ar.id});
      end
      if (port_rsp.r_valid && port_req.r_ready) begin
        if (port_rsp.r.last) begin
          if (r_injected) void'(inject_r.pop_front());
          else void'(slave_reads.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      port_rsp <= slave_response();
    end
  end

  // PORT MONITOR
  // An address is new at an edge when it was not on offer and untaken at the one before.
  // From the first endpoint edge at which a fabric reset is asserted, no request issued
  // before that reset may be offered anew (interface note, Resets). Each case keeps its
  // requests of before the reset in a page of its own, which the reset closes, and gives
  // them IDs that the reads and writes after the reset do not use.
  bit          page_closed[longint unsigned];
  bit          offered[longint unsigned];       // requests of the case offered before its reset
  logic        closing = 1'b0;                  // the fabric reset of the case has begun
  longint unsigned case_page;
  port_req_t   port_req_q;
  port_rsp_t   port_rsp_q;

  function automatic longint unsigned page_of(longint unsigned addr);
    return addr >> 12;
  endfunction

  always @(posedge ep_clk) begin
    if (ep_rst_n) begin
      if (port_req_q.aw_valid && !port_rsp_q.aw_ready
          && (!port_req.aw_valid || port_req.aw != port_req_q.aw)) begin
        fail("an address on offer at AW changed or was withdrawn before it was taken");
      end
      if (port_req_q.ar_valid && !port_rsp_q.ar_ready
          && (!port_req.ar_valid || port_req.ar != port_req_q.ar)) begin
        fail("an address on offer at AR changed or was withdrawn before it was taken");
      end
      if (port_req_q.w_valid && !port_rsp_q.w_ready
          && (!port_req.w_valid || port_req.w != port_req_q.w)) begin
        fail("a data beat on offer at W changed or was withdrawn before it was taken");
      end
      if (port_req.aw_valid && !(port_req_q.aw_valid && !port_rsp_q.aw_ready)) begin
        if (page_closed.exists(page_of(port_req.aw.addr)) && port_req.aw.id inside {[1:3]}) begin
          fail($sformatf("write at %h offered at cycle %0d, after the fabric reset of its page",
                         port_req.aw.addr, ep_cycle));
        end else if (page_of(port_req.aw.addr) == case_page && port_req.aw.id inside {[1:3]}) begin
          offered[port_req.aw.addr] = 1'b1;
        end
      end
      if (port_req.ar_valid && !(port_req_q.ar_valid && !port_rsp_q.ar_ready)) begin
        if (page_closed.exists(page_of(port_req.ar.addr)) && port_req.ar.id inside {[1:3]}) begin
          fail($sformatf("read at %h offered at cycle %0d, after the fabric reset of its page",
                         port_req.ar.addr, ep_cycle));
        end else if (page_of(port_req.ar.addr) == case_page && port_req.ar.id inside {[1:3]}) begin
          offered[port_req.ar.addr] = 1'b1;
        end
      end
    end
    if (closing && !fab_rst_raw_n) page_closed[case_page] = 1'b1;
    port_req_q <= port_req;
    port_rsp_q <= port_rsp;
  end

  // Every request the crossing issues toward the converter is answered exactly once. A
  // response of an ID and channel with no request open here is counted apart.
  int issued_writes = 0;
  int answered_writes = 0;
  int issued_reads = 0;
  int answered_reads = 0;
  int stray_b_at_crossing = 0;
  int stray_r_at_crossing = 0;      // beats
  int stray_b_of[logic [IdW-1:0]];  // the same per ID
  int stray_r_of[logic [IdW-1:0]];
  int open_writes[logic [IdW-1:0]];
  int open_reads[logic [IdW-1:0]];
  bit stray_burst[logic [IdW-1:0]];  // an R burst of no open read is under way

  always @(posedge ep_clk) begin
    if (ep_rst_n) begin
      if (ep_req.aw_valid && ep_rsp.aw_ready) begin
        issued_writes++;
        open_writes[ep_req.aw.id] = open_writes.exists(ep_req.aw.id) ? open_writes[ep_req.aw.id] + 1 : 1;
      end
      if (ep_rsp.b_valid && ep_req.b_ready) begin
        if (open_writes.exists(ep_rsp.b.id) && open_writes[ep_rsp.b.id] > 0) begin
          open_writes[ep_rsp.b.id]--;
          answered_writes++;
        end else begin
          stray_b_at_crossing++;
          stray_b_of[ep_rsp.b.id] = stray_b_of.exists(ep_rsp.b.id) ? stray_b_of[ep_rsp.b.id] + 1 : 1;
        end
      end
      if (ep_req.ar_valid && ep_rsp.ar_ready) begin
        issued_reads++;
        open_reads[ep_req.ar.id] = open_reads.exists(ep_req.ar.id) ? open_reads[ep_req.ar.id] + 1 : 1;
      end
      if (ep_rsp.r_valid && ep_req.r_ready) begin
        if (!stray_burst.exists(ep_rsp.r.id)
            && open_reads.exists(ep_rsp.r.id) && open_reads[ep_rsp.r.id] > 0) begin
          if (ep_rsp.r.last) begin
            open_reads[ep_rsp.r.id]--;
            answered_reads++;
          end
        end else begin
          stray_r_at_crossing++;
          stray_r_of[ep_rsp.r.id] = stray_r_of.exists(ep_rsp.r.id) ? stray_r_of[ep_rsp.r.id] + 1 : 1;
          if (ep_rsp.r.last) stray_burst.delete(ep_rsp.r.id);
          else stray_burst[ep_rsp.r.id] = 1'b1;
        end
      end
    end
  end

  // FABRIC SIDE
  // The fabric side stands for the target interface. It is reset with the fabric, which
  // ends whatever it had open, and drops the responses it sees.
  byte unsigned reference[longint unsigned];
  tgt128_req_t  fab_drive;

  assign fab_req = fab_rst_n ? fab_drive : '0;

  // Responses that reach the fabric side, per ID, and those of them flagged as matching no
  // request
  int fab_b_seen[logic [IdW-1:0]];
  int fab_r_seen[logic [IdW-1:0]];  // beats
  int fab_b_flagged[logic [IdW-1:0]];
  int fab_r_flagged[logic [IdW-1:0]];

  always @(posedge fab_clk) begin
    if (fab_rst_n && fab_rsp.b_valid && fab_req.b_ready) begin
      fab_b_seen[fab_rsp.b.id] = fab_b_seen.exists(fab_rsp.b.id) ? fab_b_seen[fab_rsp.b.id] + 1 : 1;
      if (fab_b_stray) begin
        fab_b_flagged[fab_rsp.b.id] = fab_b_flagged.exists(fab_rsp.b.id)
            ? fab_b_flagged[fab_rsp.b.id] + 1 : 1;
      end
    end
    if (fab_rst_n && fab_rsp.r_valid && fab_req.r_ready) begin
      fab_r_seen[fab_rsp.r.id] = fab_r_seen.exists(fab_rsp.r.id) ? fab_r_seen[fab_rsp.r.id] + 1 : 1;
      if (fab_r_stray) begin
        fab_r_flagged[fab_rsp.r.id] = fab_r_flagged.exists(fab_rsp.r.id)
            ? fab_r_flagged[fab_rsp.r.id] + 1 : 1;
      end
    end
  end

  function automatic int b_seen(logic [IdW-1:0] id);
    return fab_b_seen.exists(id) ? fab_b_seen[id] : 0;
  endfunction

  function automatic int r_seen(logic [IdW-1:0] id);
    return fab_r_seen.exists(id) ? fab_r_seen[id] : 0;
  endfunction

  function automatic byte unsigned reference_byte(longint unsigned addr);
    return reference.exists(addr) ? reference[addr] : tb_axi_util_pkg::initial_byte(addr);
  endfunction

  task automatic fab_write(longint unsigned addr, int beats, logic [3:0] cache, byte unsigned seed,
                           logic [IdW-1:0] id);
    @(negedge fab_clk);
    fab_drive.aw       = '0;
    fab_drive.aw.id    = id;
    fab_drive.aw.addr  = addr;
    fab_drive.aw.len   = 8'(beats - 1);
    fab_drive.aw.size  = 3'd4;
    fab_drive.aw.burst = 2'(tb_axi_util_pkg::BurstIncr);
    fab_drive.aw.cache = cache;
    fab_drive.aw_valid = 1'b1;
    do @(posedge fab_clk); while (!fab_rsp.aw_ready);
    for (int n = 0; n < beats; n++) begin
      @(negedge fab_clk);
      fab_drive.aw_valid = 1'b0;
      fab_drive.w.strb = '1;
      fab_drive.w.last = n == beats - 1;
      for (int b = 0; b < 16; b++) fab_drive.w.data[8*b+:8] = seed + byte'(16 * n + b);
      fab_drive.w_valid = 1'b1;
      do @(posedge fab_clk); while (!fab_rsp.w_ready);
    end
    @(negedge fab_clk);
    fab_drive.w_valid = 1'b0;
  endtask

  task automatic fab_read(longint unsigned addr, int beats, logic [3:0] cache, logic [IdW-1:0] id);
    @(negedge fab_clk);
    fab_drive.ar       = '0;
    fab_drive.ar.id    = id;
    fab_drive.ar.addr  = addr;
    fab_drive.ar.len   = 8'(beats - 1);
    fab_drive.ar.size  = 3'd4;
    fab_drive.ar.burst = 2'(tb_axi_util_pkg::BurstIncr);
    fab_drive.ar.cache = cache;
    fab_drive.ar_valid = 1'b1;
    do @(posedge fab_clk); while (!fab_rsp.ar_ready);
    @(negedge fab_clk);
    fab_drive.ar_valid = 1'b0;
  endtask

  // A write of the reference: what the memory must hold once the write has executed
  function automatic void note_write(longint unsigned addr, int beats, byte unsigned seed);
    for (int i = 0; i < 16 * beats; i++) reference[addr + longint'(i)] = seed + byte'(i);
  endfunction

  task automatic wait_b(output logic [1:0] resp);
    do @(posedge fab_clk); while (!fab_rsp.b_valid);
    resp = fab_rsp.b.resp;
  endtask

  // Reads back one write of 16-byte beats after the reset and compares it with the reference
  task automatic check_read(longint unsigned addr, int beats, string what);
    fab_read(addr, beats, Device, '0);
    for (int n = 0; n < beats; n++) begin
      do @(posedge fab_clk); while (!fab_rsp.r_valid);
      if (fab_rsp.r.resp != RespOkay) fail($sformatf("%s: read after the reset ends in %0d", what, fab_rsp.r.resp));
      if (fab_rsp.r.last != (n == beats - 1)) fail($sformatf("%s: RLAST on beat %0d", what, n));
      for (int b = 0; b < 16; b++) begin
        if (fab_rsp.r.data[8*b+:8] != reference_byte(addr + longint'(16 * n + b))) begin
          fail($sformatf("%s: byte %h reads %h, expected %h", what, addr + longint'(16 * n + b),
                         fab_rsp.r.data[8*b+:8], reference_byte(addr + longint'(16 * n + b))));
          break;
        end
      end
    end
  endtask

  // CASES
  typedef enum int {
    OneWrite,      // one packed write
    TwoWrites,     // two packed writes, the second behind the first
    PlainWrites,   // two writes that are not packed
    TwoReads       // two packed reads
  } shape_e;

  int stalls[2] = '{0, 30};  // cycles that the slave holds each address on offer
  int cases_run = 0;
  int cases_cut = 0;      // cases whose last request never reached the slave
  int cases_stalled = 0;  // cases in which an address on offer was stalled through the reset

  task automatic run_case(shape_e shape, int delay, int stall);
    longint unsigned base = longint'(cases_run + 1) << 12;
    longint unsigned after = base + 64'h10_0000;
    byte unsigned seed = byte'($urandom);
    int trigger = 0;
    logic [1:0] resp;

    case_page = page_of(base);
    aw_stall = stall;
    ar_stall = stall;

    // Requests before the reset, which the reset ends on the fabric side
    fork
      begin
        case (shape)
          OneWrite: fab_write(base, 4, Modifiable, seed, 1);
          TwoWrites: begin
            fab_write(base, 4, Modifiable, seed, 1);
            fab_write(base + 64, 4, Modifiable, seed + 8'h40, 1);
          end
          PlainWrites: begin
            fab_write(base, 4, Device, seed, 2);
            fab_write(base + 64, 4, Device, seed + 8'h40, 2);
          end
          TwoReads: begin
            fab_read(base, 4, Modifiable, 3);
            fab_read(base + 64, 4, Modifiable, 3);
          end
        endcase
      end
    join_none

    // The reset follows the last address of the case taken by the converter
    while (trigger < ((shape == OneWrite) ? 1 : 2)) begin
      @(posedge ep_clk);
      if (shape == TwoReads ? ep_req.ar_valid && ep_rsp.ar_ready
                            : ep_req.aw_valid && ep_rsp.aw_ready) begin
        trigger++;
      end
    end
    repeat (delay) @(posedge ep_clk);
    #($urandom_range(EpPeriod - 1));
    closing = 1'b1;
    fab_rst_raw_n = 1'b0;
    if ((port_req.aw_valid && !port_rsp.aw_ready) || (port_req.ar_valid && !port_rsp.ar_ready)) begin
      cases_stalled++;
    end
    disable fork;
    fab_drive = '0;
    fab_drive.b_ready = 1'b1;
    fab_drive.r_ready = 1'b1;
    #($urandom_range(4 * FabricPeriod, 100));
    fab_rst_raw_n = 1'b1;
    closing = 1'b0;

    // The crossing opens again once the slave has answered everything, and a new write and
    // read then pass in full
    while (!fab_open) @(posedge fab_clk);
    fab_write(after, 4, Modifiable, seed + 8'h80, 4);
    note_write(after, 4, seed + 8'h80);
    wait_b(resp);
    if (resp != RespOkay) fail($sformatf("case %0d: write after the reset ends in %0d", cases_run, resp));
    check_read(after, 4, $sformatf("case %0d, write after the reset", cases_run));

    // A write offered before the reset must execute, because its address stays on offer
    // until the slave takes it, and one never offered must not
    if (shape != TwoReads) begin
      for (int i = 0; i < ((shape == OneWrite) ? 1 : 2); i++) begin
        longint unsigned addr = base + longint'(64 * i);
        if (executed_writes_in(addr, 64) != offered.exists(addr)) begin
          fail($sformatf("case %0d: write at %h %s offered before the reset and %s executed",
                         cases_run, addr, offered.exists(addr) ? "was" : "was not",
                         executed_writes_in(addr, 64) ? "was" : "was not"));
        end
        if (executed_writes_in(addr, 64)) note_write(addr, 4, seed + byte'(64 * i));
      end
    end
    check_read(base, 8, $sformatf("case %0d, writes before the reset", cases_run));

    repeat (20) @(posedge ep_clk);
    if (port_req.w_valid) fail($sformatf("case %0d: write data at the port with no address", cases_run));
    if (slave_writes.size() != 0 || slave_reads.size() != 0) begin
      fail($sformatf("case %0d: the slave still holds %0d writes and %0d reads", cases_run,
                     slave_writes.size(), slave_reads.size()));
    end
    if (issued_writes != answered_writes || issued_reads != answered_reads) begin
      fail($sformatf("case %0d: %0d writes issued to the converter and %0d answered, %0d reads and %0d answered",
                     cases_run, issued_writes, answered_writes, issued_reads, answered_reads));
    end
    if (!offered.exists(base + ((shape == OneWrite) ? 0 : 64))) cases_cut++;
    $display("tb_conv_reset: case %0d shape %s delay %0d stall %0d: %0d of %0d requests offered before the reset",
             cases_run, shape.name(), delay, stall, offered.size(), (shape == OneWrite) ? 1 : 2);
    offered.delete();
    cases_run++;
  endtask

  // Whether the slave wrote any byte of a range, from the memory alone
  function automatic bit executed_writes_in(longint unsigned addr, int bytes);
    for (int i = 0; i < bytes; i++) if (memory.exists(addr + longint'(i))) return 1'b1;
    return 1'b0;
  endfunction

  // RESPONSES THAT MATCH NO REQUEST
  // Requests of these runs use IDs below 0x30. Each response below matches no request, and
  // must reach the fabric side once and flagged, also while the crossing drains, and leave
  // the chain able to carry new requests, also after later fabric resets.
  localparam logic [IdW-1:0] StrayB = 8'h37;
  localparam logic [IdW-1:0] StrayR = 8'he7;
  localparam logic [IdW-1:0] StrayBurst = 8'he8;
  localparam logic [IdW-1:0] ReadOnly = 8'h21;  // a read of it is open when a B of it comes
  localparam logic [IdW-1:0] Held = 8'h06;      // a write and a read held through a fabric reset
  localparam int unsigned WaitCycles = 2000;    // fabric cycles for a response

  int strays_b = 0;  // expected at the crossing's endpoint side
  int strays_r = 0;

  function automatic burst_t stray_read(logic [IdW-1:0] id, int beats);
    return '{64'h8_0000, beats - 1, $clog2(RowBytes), int'(tb_axi_util_pkg::BurstIncr), id};
  endfunction

  task automatic offer_stray_b(logic [IdW-1:0] id);
    inject_b.push_back(id);
    strays_b++;
  endtask

  task automatic offer_stray_r(logic [IdW-1:0] id, int beats);
    inject_r.push_back(stray_read(id, beats));
    strays_r += beats;
  endtask

  task automatic wait_strays_taken(string what);
    int cycles = 0;
    while (inject_b.size() != 0 || inject_r.size() != 0) begin
      @(posedge ep_clk);
      if (++cycles == 1000) $fatal(1, "tb_conv_reset: %s: the slave's responses were not taken", what);
    end
    repeat (100) @(posedge fab_clk);
  endtask

  task automatic pulse_fabric_reset();
    #($urandom_range(EpPeriod - 1));
    fab_rst_raw_n = 1'b0;
    repeat ($urandom_range(20, 2)) @(posedge fab_clk);
    fab_rst_raw_n = 1'b1;
  endtask

  task automatic expect_seen(string what, int b_stray, int b_read_only, int r_stray, int r_burst);
    if (b_seen(StrayB) != b_stray || b_seen(ReadOnly) != b_read_only
        || r_seen(StrayR) != r_stray || r_seen(StrayBurst) != r_burst) begin
      fail($sformatf("%s: the fabric side saw B %0d and %0d times, R %0d and %0d beats, expected %0d, %0d, %0d and %0d",
                     what, b_seen(StrayB), b_seen(ReadOnly), r_seen(StrayR), r_seen(StrayBurst),
                     b_stray, b_read_only, r_stray, r_burst));
    end
  endtask

  // Every response that reached the fabric side is flagged exactly when the reference at the
  // crossing found no request of its ID and channel open
  task automatic check_flags(string what);
    for (int i = 0; i < (1 << IdW); i++) begin
      logic [IdW-1:0] id = IdW'(i);
      int b_want = stray_b_of.exists(id) ? stray_b_of[id] : 0;
      int r_want = stray_r_of.exists(id) ? stray_r_of[id] : 0;
      int b_got = fab_b_flagged.exists(id) ? fab_b_flagged[id] : 0;
      int r_got = fab_r_flagged.exists(id) ? fab_r_flagged[id] : 0;
      if (b_got != b_want || r_got != r_want) begin
        fail($sformatf("%s: ID %h reached the fabric side flagged in %0d B and %0d R beats, expected %0d and %0d",
                       what, id, b_got, r_got, b_want, r_want));
      end
    end
  endtask

  // A write and its read back after the unexpected responses. A chain that no longer issues
  // ends the run here.
  task automatic ordinary_traffic(string what, longint unsigned addr);
    byte unsigned seed = byte'($urandom);
    int cycles = 0;
    while (!fab_open) @(posedge fab_clk);
    fab_write(addr, 4, Modifiable, seed, 4);
    note_write(addr, 4, seed);
    while (!fab_rsp.b_valid) begin
      @(posedge fab_clk);
      if (++cycles == WaitCycles) begin
        $fatal(1, "tb_conv_reset: %s: a write got no response in %0d fabric cycles", what, WaitCycles);
      end
    end
    if (fab_rsp.b.id != 4 || fab_rsp.b.resp != RespOkay) begin
      fail($sformatf("%s: write answered with ID %h and response %0d", what, fab_rsp.b.id, fab_rsp.b.resp));
    end
    check_read(addr, 4, what);
  endtask

  task automatic run_unexpected();
    longint unsigned area = 64'h20_0000;
    int aw_before;

    // The B and R offered at power-up arrive while the crossing drains
    ordinary_traffic("after power-up", area);
    expect_seen("after power-up", 1, 0, 1, 0);
    check_flags("after power-up");

    // Idle chain, with one read open whose ID then gets a B
    hold_r = 1'b1;
    fab_read(area + 64'h100, 4, Device, ReadOnly);
    while (slave_reads.size() == 0) @(posedge ep_clk);
    offer_stray_b(StrayB);
    offer_stray_b(ReadOnly);
    offer_stray_r(StrayR, 1);
    offer_stray_r(StrayBurst, 3);
    wait_strays_taken("idle");
    expect_seen("idle", 2, 1, 2, 3);
    check_flags("idle");
    hold_r = 1'b0;
    repeat (100) @(posedge fab_clk);
    if (r_seen(ReadOnly) != 4) fail($sformatf("the open read gave %0d beats", r_seen(ReadOnly)));
    ordinary_traffic("after responses on an idle chain", area + 64'h200);

    // A fabric reset with nothing open
    pulse_fabric_reset();
    repeat (100) @(posedge ep_clk);
    ordinary_traffic("after a fabric reset", area + 64'h300);

    // A fabric reset while the slave holds a write and a read, and responses of no request
    // during the drain. No new request may reach the slave before the held ones end.
    hold_b = 1'b1;
    hold_r = 1'b1;
    fab_write(area + 64'h400, 4, Device, 8'h11, Held);
    fab_read(area + 64'h400, 4, Device, Held);
    while (b_queue.size() == 0 || slave_reads.size() == 0) @(posedge ep_clk);
    pulse_fabric_reset();
    while (!fab_open) @(posedge fab_clk);
    offer_stray_b(StrayB);
    offer_stray_r(StrayR, 1);
    wait_strays_taken("drain");
    aw_before = slave_aw_taken;
    fork
      fab_write(area + 64'h500, 4, Modifiable, 8'h22, 4);
    join_none
    repeat (300) @(posedge ep_clk);
    if (slave_aw_taken != aw_before) begin
      fail("a new write reached the slave before the requests issued before the fabric reset were answered");
    end
    expect_seen("drain", 3, 1, 3, 3);
    check_flags("drain");
    hold_b = 1'b0;
    hold_r = 1'b0;
    wait fork;
    note_write(area + 64'h500, 4, 8'h22);
    begin
      int cycles = 0;
      while (!fab_rsp.b_valid) begin
        @(posedge fab_clk);
        if (++cycles == WaitCycles) $fatal(1, "tb_conv_reset: drain: the write after it got no response");
      end
    end
    if (fab_rsp.b.id != 4 || fab_rsp.b.resp != RespOkay) fail("drain: the write after it was not answered OKAY");
    check_read(area + 64'h500, 4, "after the drain");
    if (b_seen(Held) != 0 || r_seen(Held) != 0) fail("a response of before the fabric reset reached the fabric side");

    // Later resets
    for (int i = 0; i < 3; i++) begin
      pulse_fabric_reset();
      repeat (100) @(posedge ep_clk);
      ordinary_traffic($sformatf("after fabric reset %0d", i + 2), area + 64'h600 + longint'(64 * i));
    end
    expect_seen("end", 3, 1, 3, 3);

    repeat (20) @(posedge ep_clk);
    if (issued_writes != answered_writes || issued_reads != answered_reads) begin
      fail($sformatf("%0d writes issued to the converter and %0d answered, %0d reads and %0d answered",
                     issued_writes, answered_writes, issued_reads, answered_reads));
    end
    if (stray_b_at_crossing != strays_b || stray_r_at_crossing != strays_r) begin
      fail($sformatf("the crossing saw %0d B and %0d R beats of no request, expected %0d and %0d",
                     stray_b_at_crossing, stray_r_at_crossing, strays_b, strays_r));
    end
    $display("tb_conv_reset: %0d-bit port, %0d B and %0d R beats of no request, %0d writes and %0d reads answered",
             PortW, strays_b, strays_r, answered_writes, answered_reads);
  endtask

  // A write or read of ID Held waits at the slave when a response of no request arrives on
  // its channel, and a fabric reset then cuts a request in the port slices. The slave
  // releases the held response 200 cycles after the reset.
  task automatic run_cut_behind_open(bit read, int delay);
    longint unsigned addr = 64'h30_0000 + (longint'(cases_run) << 8);
    int seen;

    if (read) begin
      hold_r = 1'b1;
      fab_read(addr, 4, Device, Held);
      while (slave_reads.size() == 0) @(posedge ep_clk);
      seen = r_seen(StrayR);
      offer_stray_r(StrayR, 1);
    end else begin
      hold_b = 1'b1;
      fab_write(addr, 4, Device, 8'h33, Held);
      while (b_queue.size() == 0) @(posedge ep_clk);
      seen = b_seen(StrayB);
      offer_stray_b(StrayB);
    end
    wait_strays_taken("open request");
    if ((read ? r_seen(StrayR) : b_seen(StrayB)) != seen + 1) begin
      fail($sformatf("a %s of no request with a request open did not reach the fabric side once",
                     read ? "R beat" : "B"));
    end

    fork
      begin
        wait (closing);
        repeat (200) @(posedge ep_clk);
        hold_b = 1'b0;
        hold_r = 1'b0;
      end
      run_case(read ? TwoReads : PlainWrites, delay, 30);
    join
  endtask

  initial begin
    tb_axi_util_pkg::seed_process("cases");
    fab_drive = '0;
    fab_drive.b_ready = 1'b1;
    fab_drive.r_ready = 1'b1;
    // Both resets fall after time zero, so the reset synchronizers see an edge
    #1;
    ep_rst_raw_n = 1'b0;
    fab_rst_raw_n = 1'b0;
    repeat (4) @(posedge ep_clk);
    if ($test$plusargs("unexpected")) begin
      offer_stray_b(StrayB);
      offer_stray_r(StrayR, 1);
    end
    ep_rst_raw_n = 1'b1;
    fab_rst_raw_n = 1'b1;
    repeat (20) @(posedge ep_clk);
    if ($test$plusargs("open")) begin
      int writes_cut;
      for (int delay = 0; delay <= 4; delay++) run_cut_behind_open(1'b0, delay);
      writes_cut = cases_cut;
      for (int delay = 0; delay <= 4; delay++) run_cut_behind_open(1'b1, delay);
      if (writes_cut == 0 || cases_cut == writes_cut) fail("no write or no read was cut");
      $display("tb_conv_reset: %0d-bit port, %0d writes and %0d reads cut behind an open request",
               PortW, writes_cut, cases_cut - writes_cut);
      check_flags("end of the run");
      if (errors == 0) $display("PASS tb_conv_reset");
      else $fatal(1, "tb_conv_reset: %0d errors", errors);
      $finish;
    end
    if ($test$plusargs("unexpected")) begin
      run_unexpected();
      // With +cut, fabric resets then cut requests that wait in the port slices, which are
      // answered only once the slave has answered all it took
      if ($test$plusargs("cut")) begin
        for (int delay = 0; delay <= 4; delay++) run_case(OneWrite, delay, 30);
        for (int delay = 0; delay <= 4; delay++) run_case(TwoReads, delay, 30);
        if (cases_cut == 0) fail("no case cut a request");
      end
      check_flags("end of the run");
      if (errors == 0) $display("PASS tb_conv_reset");
      else $fatal(1, "tb_conv_reset: %0d errors", errors);
      $finish;
    end
    for (int shape = 0; shape < 4; shape++) begin
      foreach (stalls[i]) begin
        for (int delay = 0; delay <= MaxDelay; delay++) begin
          run_case(shape_e'(shape), delay, stalls[i]);
        end
      end
    end
    $display("tb_conv_reset: %0d-bit port, %0d cases, %0d cut before the slave, %0d with an address stalled through the reset, %0d writes executed",
             PortW, cases_run, cases_cut, cases_stalled, executed_writes);
    if (cases_cut == 0 || cases_stalled == 0) fail("no case cut a request, or none stalled an address through the reset");
    check_flags("end of the run");
    if (errors == 0) $display("PASS tb_conv_reset");
    else $fatal(1, "tb_conv_reset: %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(WatchdogCycles) * EpPeriod);
    $fatal(1, "tb_conv_reset: watchdog after %0d endpoint cycles, %0d cases done", WatchdogCycles, cases_run);
  end

endmodule
