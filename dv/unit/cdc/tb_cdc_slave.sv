// AXI4 memory slave for the clock-crossing tests, with the checks each side of a crossing needs.
module tb_cdc_slave #(
  parameter type req_t = logic,
  parameter type rsp_t = logic,
  parameter int unsigned DataW = 128,
  parameter int unsigned IdW = 4,
  parameter bit CheckTags = 1'b0,      // requests carry a running tag, none may come back
  parameter bit CheckDataAtHand = 1'b0, // write data follows its address without a gap
  parameter bit CheckEpoch = 1'b0,      // no request taken before a fabric reset arrives after it
  parameter int unsigned Channel = 0,   // index of the port pair in the tag records
  parameter string Name = "slave"
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic drop_i,            // give up every open burst and response
  output int   open_o,            // requests taken and not answered
  input  req_t req_i,
  output rsp_t rsp_o,
  output int   errors_o
);

  import tb_axi_util_pkg::*;

  localparam int unsigned Bytes = DataW / 8;

  typedef struct {
    logic [IdW-1:0]  id;
    longint unsigned addr;
    int              len;
    int              size;
    int              burst;
    int              beat;
  } burst_t;

  byte unsigned mem[longint unsigned];
  int errors = 0;
  assign errors_o = errors;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $error("%s: %s", Name, msg);
  endtask

  function automatic byte unsigned mem_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : initial_byte(addr);
  endfunction

  // TAGS
  // Each request carries the running count of its channel. Tags only grow, and one may be
  // skipped only when it was never taken by the crossing, or taken while a reset was on or
  // not yet known on both sides, or a reset came after it was taken.
  logic [10:0] aw_tag_seen = '1;
  logic [10:0] ar_tag_seen = '1;

  task automatic check_tag(int kind, logic [10:0] tag, ref logic [10:0] seen);
    logic [10:0] step = tag - seen;
    string name = (kind == 0) ? "write" : "read";
    if (step == 0 || step > 11'd1024) begin
      fail($sformatf("%s tag %0d after %0d: replayed", name, tag, seen));
    end else begin
      for (logic [10:0] k = seen + 1'b1; k != tag; k++) begin
        if (tb_axi_cdc.tag_epoch[Channel][kind][k] == tb_axi_cdc.reset_count) begin
          fail($sformatf("%s tag %0d after %0d: %0d lost", name, tag, seen, k));
          break;
        end
      end
    end
    seen = tag;
  endtask

  task automatic check_epoch(int kind, logic [10:0] tag);
    if (tb_axi_cdc.tag_fabric_epoch[Channel][kind][tag] != tb_axi_cdc.fabric_reset_count) begin
      fail($sformatf("%s tag %0d taken at the port before a fabric reset arrived after it",
                     (kind == 0) ? "write" : "read", tag));
    end
  endtask

  typedef struct packed {
    logic [DataW-1:0]   data;
    logic [DataW/8-1:0] strb;
    logic               last;
  } w_t;

  burst_t aw_queue[$];
  w_t     w_beats[$];
  burst_t reads[$];
  logic [IdW-1:0] b_pending[$];
  int read_pick;
  int b_pick;
  int w_owed = 0;

  assign open_o = aw_queue.size() + reads.size() + b_pending.size() + w_beats.size();

  function automatic int pick_oldest_of_id(logic [IdW-1:0] ids[$]);
    int start = $urandom_range(ids.size() - 1);
    for (int k = 0; k < ids.size(); k++) begin
      int i = (start + k) % ids.size();
      bit older = 0;
      for (int j = 0; j < i; j++) if (ids[j] == ids[i]) older = 1;
      if (!older) return i;
    end
    return 0;
  endfunction

  bit seeded = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!seeded) begin
      seed_process(Name);
      seeded = 1'b1;
    end
    if (!rst_ni || drop_i) begin
      // Requests offered before the drop must still be taken; they are dropped
      rsp_o <= '0;
      rsp_o.aw_ready <= rst_ni;
      rsp_o.w_ready <= rst_ni;
      rsp_o.ar_ready <= rst_ni;
      if (rst_ni && CheckTags && req_i.aw_valid && rsp_o.aw_ready) begin
        check_tag(0, {req_i.aw.cache, req_i.aw.prot, req_i.aw.qos}, aw_tag_seen);
      end
      if (rst_ni && CheckTags && req_i.ar_valid && rsp_o.ar_ready) begin
        check_tag(1, {req_i.ar.cache, req_i.ar.prot, req_i.ar.qos}, ar_tag_seen);
      end
      aw_queue.delete();
      w_beats.delete();
      reads.delete();
      b_pending.delete();
      w_owed = 0;
    end else begin
      if (CheckDataAtHand && w_owed > 0 && !req_i.w_valid) fail("write data missing after its address");

      if (req_i.aw_valid && rsp_o.aw_ready) begin
        automatic burst_t b = '{req_i.aw.id, req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst, 0};
        if (CheckTags) check_tag(0, {req_i.aw.cache, req_i.aw.prot, req_i.aw.qos}, aw_tag_seen);
        if (CheckEpoch) check_epoch(0, {req_i.aw.cache, req_i.aw.prot, req_i.aw.qos});
        aw_queue.push_back(b);
        w_owed += b.len + 1;
      end

      // Data may come ahead of its address, as AXI allows
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (CheckDataAtHand && w_owed == 0) fail("write data without an address");
        w_beats.push_back(req_i.w);
      end
      while (aw_queue.size() > 0 && w_beats.size() > 0) begin
        longint unsigned first;
        longint unsigned last;
        automatic burst_t b = aw_queue[0];
        automatic w_t w = w_beats.pop_front();
        if (w_owed > 0) w_owed--;
        beat_bytes(b.addr, b.size, b.len, b.burst, b.beat, first, last);
        for (longint unsigned a = first; a <= last; a++) begin
          if (w.strb[a%Bytes]) mem[a] = w.data[8*(a%Bytes)+:8];
        end
        if (w.last != (b.beat == b.len)) fail($sformatf("WLAST wrong on beat %0d of %0d", b.beat, b.len + 1));
        aw_queue[0].beat++;
        if (b.beat == b.len) begin
          b_pending.push_back(b.id);
          void'(aw_queue.pop_front());
        end
      end

      if (rsp_o.b_valid && req_i.b_ready) b_pending.delete(b_pick);
      if (!rsp_o.b_valid || req_i.b_ready) begin
        rsp_o.b_valid <= 1'b0;
        if (b_pending.size() > 0 && $urandom_range(3) == 0) begin
          b_pick = pick_oldest_of_id(b_pending);
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id <= b_pending[b_pick];
          rsp_o.b.resp <= 2'b00;
        end
      end

      if (req_i.ar_valid && rsp_o.ar_ready) begin
        automatic burst_t b = '{req_i.ar.id, req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst, 0};
        if (CheckTags) check_tag(1, {req_i.ar.cache, req_i.ar.prot, req_i.ar.qos}, ar_tag_seen);
        if (CheckEpoch) check_epoch(1, {req_i.ar.cache, req_i.ar.prot, req_i.ar.qos});
        reads.push_back(b);
      end

      if (rsp_o.r_valid && req_i.r_ready) begin
        reads[read_pick].beat++;
        if (rsp_o.r.last) reads.delete(read_pick);
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        rsp_o.r_valid <= 1'b0;
        if (reads.size() > 0 && $urandom_range(2) == 0) begin
          automatic logic [IdW-1:0] ids[$];
          longint unsigned first;
          longint unsigned last;
          logic [DataW-1:0] data;
          burst_t b;
          foreach (reads[i]) ids.push_back(reads[i].id);
          read_pick = pick_oldest_of_id(ids);
          b = reads[read_pick];
          for (int k = 0; k < DataW / 32; k++) data[32*k+:32] = $urandom();
          beat_bytes(b.addr, b.size, b.len, b.burst, b.beat, first, last);
          for (longint unsigned a = first; a <= last; a++) data[8*(a%Bytes)+:8] = mem_byte(a);
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id <= b.id;
          rsp_o.r.data <= data;
          rsp_o.r.resp <= 2'b00;
          rsp_o.r.last <= b.beat == b.len;
        end
      end

      rsp_o.aw_ready <= $urandom_range(3) != 0;
      rsp_o.w_ready  <= $urandom_range(3) != 0;
      rsp_o.ar_ready <= $urandom_range(3) != 0;
    end
  end

endmodule
