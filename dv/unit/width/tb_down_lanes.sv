// Read lanes of the 256-bit initiator downsizer: every byte that no beat of the read carries is zero.
module tb_down_lanes;
  timeunit 1ns; timeprecision 1ps;

  import tmw_axi_pkg::*;
  import tb_axi_util_pkg::*;

  localparam int unsigned WideBytes = 32;
  localparam int unsigned NarrowBytes = 16;
  localparam int unsigned NumRandom = 2000;
  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycles = 0;
  int   errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycles <= cycles + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $error("tb_down_lanes: %s", msg);
  endtask

  // DESIGN, as at a 256-bit initiator port of a tile
  ini256_req_t wide_req;
  ini256_rsp_t wide_rsp;
  ini128_req_t narrow_req;
  ini128_rsp_t narrow_rsp;

  tmw_axi_downsize #(
    .WideW       (256),
    .NarrowW     (128),
    .IdW         (tmw_pkg::IdW),
    .AwRegister  (1'b1),
    .wide_req_t  (ini256_req_t),
    .wide_rsp_t  (ini256_rsp_t),
    .narrow_req_t(ini128_req_t),
    .narrow_rsp_t(ini128_rsp_t)
  ) u_downsize (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .wide_req_i   (wide_req),
    .wide_rsp_o   (wide_rsp),
    .narrow_req_o (narrow_req),
    .narrow_rsp_i (narrow_rsp),
    .aw_cont_o    (),
    .ar_cont_o    (),
    .narrow_open_i(1'b1)
  );

  // NARROW SLAVE
  // Answers reads in order. Each beat carries the memory bytes of its own lanes and zero in
  // every other lane, as the fabric delivers them.
  typedef struct {
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    logic [3:0]      id;
  } burst_t;

  burst_t slave_reads[$];
  int     slave_beat = 0;

  function automatic ini128_rsp_t slave_response();
    ini128_rsp_t rsp = '0;
    rsp.ar_ready = 1'b1;
    rsp.r_valid  = slave_reads.size() != 0;
    if (slave_reads.size() != 0) begin
      burst_t b = slave_reads[0];
      longint unsigned first;
      longint unsigned last;
      beat_bytes(b.addr, b.size, b.len, b.burst, slave_beat, first, last);
      rsp.r.id   = b.id;
      rsp.r.last = slave_beat == b.len;
      for (longint unsigned a = first; a <= last; a++) begin
        rsp.r.data[8*(a%NarrowBytes)+:8] = initial_byte(a);
      end
    end
    return rsp;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow_rsp <= '0;
      slave_beat = 0;
    end else begin
      if (narrow_req.ar_valid && narrow_rsp.ar_ready) begin
        slave_reads.push_back('{narrow_req.ar.addr, narrow_req.ar.len, narrow_req.ar.size,
                                narrow_req.ar.burst, narrow_req.ar.id});
      end
      if (narrow_rsp.r_valid && narrow_req.r_ready) begin
        if (narrow_rsp.r.last) begin
          void'(slave_reads.pop_front());
          slave_beat = 0;
        end else begin
          slave_beat++;
        end
      end
      narrow_rsp <= slave_response();
    end
  end

  // MASTER
  // One read at a time, checked lane by lane against the bytes of each wide beat
  int beats_checked = 0;

  task automatic read_and_check(longint unsigned addr, int size, int len, int burst,
                                logic [3:0] id);
    @(negedge clk);
    wide_req.ar       = '0;
    wide_req.ar.id    = id;
    wide_req.ar.addr  = addr;
    wide_req.ar.size  = 3'(size);
    wide_req.ar.len   = 8'(len);
    wide_req.ar.burst = 2'(burst);
    wide_req.ar_valid = 1'b1;
    do @(posedge clk); while (!wide_rsp.ar_ready);
    @(negedge clk);
    wide_req.ar_valid = 1'b0;
    wide_req.r_ready  = 1'b1;
    for (int n = 0; n <= len; n++) begin
      longint unsigned first;
      longint unsigned last;
      logic [255:0] expected = '0;
      do @(posedge clk); while (!wide_rsp.r_valid);
      beat_bytes(addr, size, len, burst, n, first, last);
      for (longint unsigned a = first; a <= last; a++) begin
        expected[8*(a%WideBytes)+:8] = initial_byte(a);
      end
      if (wide_rsp.r.id != id || wide_rsp.r.last != (n == len)) begin
        fail($sformatf("read at %h size %0d len %0d: beat %0d has ID %0d and RLAST %0d",
                       addr, size, len, n, wide_rsp.r.id, wide_rsp.r.last));
      end
      for (int lane = 0; lane < WideBytes; lane++) begin
        if (wide_rsp.r.data[8*lane+:8] !== expected[8*lane+:8]) begin
          fail($sformatf("read at %h size %0d len %0d burst %0d beat %0d: lane %0d holds %h, expected %h",
                         addr, size, len, burst, n, lane, wide_rsp.r.data[8*lane+:8],
                         expected[8*lane+:8]));
          break;
        end
      end
      beats_checked++;
    end
    @(negedge clk);
    wide_req.r_ready = 1'b0;
  endtask

  initial begin
    seed_process("master");
    wide_req = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Four bytes in the upper half of a wide beat
    read_and_check(40'h9_0000_0018, 2, 0, BurstIncr, 4'd0);
    // One byte at the top of a wide beat, first with no earlier read of the ID and then
    // after a read that filled the lower half of the lane's buffer
    read_and_check(40'h0_0000_15bf, 5, 0, BurstIncr, 4'd1);
    read_and_check(40'h0_0000_1580, 5, 1, BurstIncr, 4'd1);
    read_and_check(40'h0_0000_15bf, 5, 0, BurstIncr, 4'd1);

    // Random reads of every size, burst and alignment over a few IDs
    for (int i = 0; i < NumRandom; i++) begin
      automatic int size = $urandom_range(5);
      automatic int burst = $urandom_range(2);
      automatic int len = (burst == BurstWrap) ? (1 << $urandom_range(1, 4)) - 1
          : (burst == BurstFixed) ? $urandom_range(3) : $urandom_range(7);
      automatic longint unsigned addr = 64'h2_0000 + longint'($urandom_range(64'hfff));
      if (burst == BurstWrap) addr = addr / (64'd1 << size) * (64'd1 << size);
      if (burst == BurstIncr && crosses_page(addr, size, len, burst)) addr = addr & ~64'hfff;
      read_and_check(addr, size, len, burst, 4'($urandom_range(3)));
    end

    $display("tb_down_lanes: %0d beats checked", beats_checked);
    if (errors == 0) $display("PASS tb_down_lanes");
    else $fatal(1, "tb_down_lanes: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * longint'(WatchdogCycles));
    $fatal(1, "tb_down_lanes: watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
