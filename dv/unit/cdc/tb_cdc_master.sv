// AXI4 master for the clock-crossing tests: random bursts, reset-aware scoreboard.
// Writes drive their data either after the address is taken or as soon as the write is
// made, without waiting for the address. Bytes of a write that may or may not have happened
// are unknown.
module tb_cdc_master #(
  parameter type req_t = logic,
  parameter type rsp_t = logic,
  parameter int unsigned DataW = 128,
  parameter int unsigned IdW = 4,
  parameter int unsigned MaxLen = 15,
  parameter bit DataFirst = 1'b0,   // data offered with the request, not after its address
  parameter bit Pieces = 1'b0,      // shapes of the target interface, one 64-byte window each
  parameter int unsigned MaxOutstanding = 16,
  parameter int unsigned CutLockPct = 0,  // writes made exclusive FIXED bursts that a downsizer cuts
  parameter longint unsigned Base = 64'h2_0000,
  parameter longint unsigned Span = 64'h2000,
  parameter int unsigned Channel = 0,  // index of the port pair in the tag records
  parameter string Name = "master"
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic pause_i,          // hold new requests and give up what is open
  input  logic far_reset_i,      // a reset elsewhere may answer open transactions with SLVERR
  output req_t req_o,
  input  rsp_t rsp_i,
  output int   completed_o,
  output int   errors_o
);

  import tb_axi_util_pkg::*;

  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned MaxSize = $clog2(Bytes);

  class txn_t;
    bit               write;
    logic [IdW-1:0]   id;
    longint unsigned  addr;
    int               len;
    int               size;
    int               burst;
    logic [10:0]      tag;
    logic [DataW-1:0] data[$];
    logic [Bytes-1:0] strb[$];
    int               beat;
    bit               far_reset;   // a reset hit while it was open
    bit               cut_lock;    // a failed exclusive write, which never changes memory
    longint unsigned  touched[$];
  endclass

  // REFERENCE MEMORY
  byte unsigned ref_mem[longint unsigned];
  bit           unknown[longint unsigned];
  int           busy[longint unsigned];

  int errors = 0;
  int completed = 0;
  int slverr = 0;
  int abandoned = 0;
  int long_writes = 0;  // written with more beats than a clock-crossing FIFO holds
  int cut_locks = 0;    // failed exclusive writes answered OKAY
  int epoch = 0;
  bit generate_on = 1'b1;
  logic [10:0] next_aw_tag = '0;
  logic [10:0] next_ar_tag = '0;
  assign errors_o = errors;
  assign completed_o = completed;

  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $error("%s: %s", Name, msg);
  endtask

  function automatic byte unsigned ref_byte(longint unsigned addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : initial_byte(addr);
  endfunction

  function automatic bit is_unknown(longint unsigned addr);
    return unknown.exists(addr) && unknown[addr];
  endfunction

  txn_t aw_queue[$];
  txn_t w_queue[$];
  txn_t ar_queue[$];
  txn_t open_txns[$];
  txn_t b_expect[int][$];
  txn_t r_expect[int][$];

  // Pieces of the target interface: FIXED up to 4 beats, WRAP up to 64 bytes, and INCR from
  // its address to anywhere up to the end of its 64-byte window, so up to 64 narrow beats.
  function automatic void shape_piece(txn_t t);
    longint unsigned offset;
    int room;
    case (t.burst)
      BurstFixed: t.len = $urandom_range(3);
      BurstWrap: begin
        t.len = (2 << $urandom_range(3)) - 1;
        while (((t.len + 1) << t.size) > 64) t.len = (t.len + 1) / 2 - 1;
      end
      default: begin
        offset = (t.addr % 64) & ~((64'd1 << t.size) - 1);
        room = int'((64 - offset) >> t.size);
        t.len = $urandom_range(1) ? room - 1 : $urandom_range(room - 1);
      end
    endcase
  endfunction

  function automatic txn_t make_txn();
    txn_t t = new();
    int choice;
    t.write = $urandom_range(1);
    // The top bits of the ID carry the epoch, so an answer from before a reset stands out
    t.id = IdW'($urandom_range((1 << (IdW - 2)) - 1)) | (IdW'(epoch % 4) << (IdW - 2));
    t.size = $urandom_range(MaxSize);
    choice = $urandom_range(9);
    t.burst = (choice < 2) ? BurstFixed : (choice < 4) ? BurstWrap : BurstIncr;
    case (t.burst)
      BurstWrap: t.len = (MaxLen >= 3 && $urandom_range(1)) ? 3 : 1;
      default: t.len = $urandom_range(MaxLen);
    endcase
    t.addr = Base + $urandom_range(int'(Span) - 1);
    if (t.burst == BurstWrap || $urandom_range(1)) t.addr = (t.addr >> t.size) << t.size;
    while (crosses_page(t.addr, t.size, t.len, t.burst)) t.len = t.len / 2;
    if (Pieces) shape_piece(t);
    // Two beats of the full width, aligned to their total, so the burst is a legal exclusive
    // that a downsizer to half the width must cut
    if (t.write && $urandom_range(99) < CutLockPct) begin
      t.cut_lock = 1'b1;
      t.burst = BurstFixed;
      t.size = MaxSize;
      t.len = 1;
      t.addr = (t.addr >> (MaxSize + 1)) << (MaxSize + 1);
    end
    for (int n = 0; n <= t.len; n++) begin
      longint unsigned first;
      longint unsigned last;
      beat_bytes(t.addr, t.size, t.len, t.burst, n, first, last);
      for (longint unsigned a = first; a <= last; a++) t.touched.push_back(a);
    end
    return t;
  endfunction

  function automatic bit conflicts(txn_t t);
    foreach (t.touched[i]) if (busy.exists(t.touched[i]) && busy[t.touched[i]] > 0) return 1;
    return 0;
  endfunction

  function automatic void prepare(txn_t t);
    for (int n = 0; n <= t.len; n++) begin
      longint unsigned first;
      longint unsigned last;
      logic [DataW-1:0] data;
      logic [Bytes-1:0] strb;
      beat_bytes(t.addr, t.size, t.len, t.burst, n, first, last);
      for (int k = 0; k < DataW / 32; k++) data[32*k+:32] = $urandom();
      strb = '0;
      for (longint unsigned a = first; a <= last; a++) begin
        strb[a%Bytes] = t.write ? ($urandom_range(3) != 0) : 1'b1;
      end
      t.data.push_back(data);
      t.strb.push_back(strb);
    end
    foreach (t.touched[i]) busy[t.touched[i]] = busy.exists(t.touched[i]) ? busy[t.touched[i]] + 1 : 1;
    // A write counts as unknown until its response tells
    if (t.write && !t.cut_lock) foreach (t.touched[i]) unknown[t.touched[i]] = 1'b1;
  endfunction

  function automatic void apply_write(txn_t t);
    for (int n = 0; n <= t.len; n++) begin
      longint unsigned first;
      longint unsigned last;
      beat_bytes(t.addr, t.size, t.len, t.burst, n, first, last);
      for (longint unsigned a = first; a <= last; a++) begin
        if (t.strb[n][a%Bytes]) begin
          ref_mem[a] = t.data[n][8*(a%Bytes)+:8];
          unknown[a] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void release_txn(txn_t t);
    foreach (t.touched[i]) busy[t.touched[i]]--;
    foreach (open_txns[i]) begin
      if (open_txns[i] == t) begin
        open_txns.delete(i);
        break;
      end
    end
    completed++;
  endfunction

  // A write that was given up may still land, so its bytes stay unknown; they stay busy
  // as well, because its data may still be on its way.
  function automatic void abandon_all();
    abandoned += open_txns.size();
    open_txns.delete();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_expect.delete();
    r_expect.delete();
    busy.delete();
    epoch++;
  endfunction

  always @(posedge far_reset_i or posedge clk_i) begin
    if (far_reset_i) foreach (open_txns[i]) open_txns[i].far_reset = 1'b1;
  end

  // GENERATOR
  initial begin
    txn_t t;
    seed_process({Name, " generator"});
    forever begin
      @(posedge clk_i);
      if (!generate_on || !rst_ni || pause_i || open_txns.size() >= MaxOutstanding || $urandom_range(3) == 0) continue;
      t = make_txn();
      if (conflicts(t)) continue;
      prepare(t);
      open_txns.push_back(t);
      if (t.write) aw_queue.push_back(t);
      else ar_queue.push_back(t);
      if (t.write && DataFirst) w_queue.push_back(t);
    end
  end

  // DRIVERS AND CHECKS
  txn_t aw_current;
  txn_t ar_current;
  bit   was_paused = 1'b0;
  bit   driver_seeded = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!driver_seeded) begin
      seed_process({Name, " driver"});
      driver_seeded = 1'b1;
    end
    if (!rst_ni) begin
      req_o <= '0;
      if (open_txns.size() > 0) abandon_all();
    end else if (pause_i) begin
      // Responses offered before the pause must still be taken; they are dropped
      req_o <= '0;
      req_o.b_ready <= 1'b1;
      req_o.r_ready <= 1'b1;
      was_paused = 1'b1;
    end else begin
      if (was_paused) begin
        was_paused = 1'b0;
        if (open_txns.size() > 0) abandon_all();
      end
      // Write address, after all its data when the data goes first
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        tb_axi_cdc.tag_epoch[Channel][0][aw_current.tag] = tb_axi_cdc.taken_epoch();
        tb_axi_cdc.tag_fabric_epoch[Channel][0][aw_current.tag] = tb_axi_cdc.fabric_reset_count;
        if (!DataFirst) w_queue.push_back(aw_current);
        b_expect[int'(aw_current.id)].push_back(aw_current);
      end
      if (!req_o.aw_valid || rsp_i.aw_ready) begin
        req_o.aw_valid <= 1'b0;
        if (aw_queue.size() > 0 && $urandom_range(3) != 0) begin
          aw_current = aw_queue.pop_front();
          aw_current.tag = next_aw_tag;
          tb_axi_cdc.tag_epoch[Channel][0][next_aw_tag] = -1;
          next_aw_tag++;
          req_o.aw_valid <= 1'b1;
          req_o.aw.id <= aw_current.id;
          req_o.aw.addr <= aw_current.addr;
          req_o.aw.len <= 8'(aw_current.len);
          req_o.aw.size <= 3'(aw_current.size);
          req_o.aw.burst <= 2'(aw_current.burst);
          req_o.aw.lock <= aw_current.cut_lock;
          {req_o.aw.cache, req_o.aw.prot, req_o.aw.qos} <= aw_current.tag;
          req_o.aw.user <= 1'b0;
        end
      end

      // Write data
      if (req_o.w_valid && rsp_i.w_ready) begin
        w_queue[0].beat++;
        if (req_o.w.last) void'(w_queue.pop_front());
      end
      if (!req_o.w_valid || rsp_i.w_ready) begin
        req_o.w_valid <= 1'b0;
        if (w_queue.size() > 0 && $urandom_range(4) != 0) begin
          automatic txn_t head = w_queue[0];
          req_o.w_valid <= 1'b1;
          req_o.w.data <= head.data[head.beat];
          req_o.w.strb <= head.strb[head.beat];
          req_o.w.last <= head.beat == head.len;
        end
      end

      // Read address
      if (req_o.ar_valid && rsp_i.ar_ready) begin
        tb_axi_cdc.tag_epoch[Channel][1][ar_current.tag] = tb_axi_cdc.taken_epoch();
        tb_axi_cdc.tag_fabric_epoch[Channel][1][ar_current.tag] = tb_axi_cdc.fabric_reset_count;
        r_expect[int'(ar_current.id)].push_back(ar_current);
      end
      if (!req_o.ar_valid || rsp_i.ar_ready) begin
        req_o.ar_valid <= 1'b0;
        if (ar_queue.size() > 0 && $urandom_range(3) != 0) begin
          ar_current = ar_queue.pop_front();
          ar_current.tag = next_ar_tag;
          tb_axi_cdc.tag_epoch[Channel][1][next_ar_tag] = -1;
          next_ar_tag++;
          req_o.ar_valid <= 1'b1;
          req_o.ar.id <= ar_current.id;
          req_o.ar.addr <= ar_current.addr;
          req_o.ar.len <= 8'(ar_current.len);
          req_o.ar.size <= 3'(ar_current.size);
          req_o.ar.burst <= 2'(ar_current.burst);
          req_o.ar.lock <= 1'b0;
          {req_o.ar.cache, req_o.ar.prot, req_o.ar.qos} <= ar_current.tag;
          req_o.ar.user <= 1'b0;
        end
      end

      // Write responses
      if (rsp_i.b_valid && req_o.b_ready) begin
        automatic int id = int'(rsp_i.b.id);
        if (!b_expect.exists(id) || b_expect[id].size() == 0) begin
          fail($sformatf("write response for ID %0h with no write open", id));
        end else begin
          automatic txn_t t = b_expect[id].pop_front();
          if (t.beat != t.len + 1) fail($sformatf("write response for ID %0h before its data", id));
          if (t.cut_lock && rsp_i.b.resp == 2'b00) begin
            cut_locks++;
          end else if (rsp_i.b.resp == 2'b00) begin
            apply_write(t);
            if (t.len >= 8) long_writes++;
          end else if (rsp_i.b.resp == 2'b10 && t.far_reset) begin
            slverr++;
          end else begin
            fail($sformatf("write response %0d for ID %0h", rsp_i.b.resp, id));
          end
          release_txn(t);
        end
      end

      // Read data
      if (rsp_i.r_valid && req_o.r_ready) begin
        automatic int id = int'(rsp_i.r.id);
        if (!r_expect.exists(id) || r_expect[id].size() == 0) begin
          fail($sformatf("read data for ID %0h with no read open", id));
        end else begin
          automatic txn_t t = r_expect[id][0];
          if (rsp_i.r.resp == 2'b00) begin
            longint unsigned first;
            longint unsigned last;
            beat_bytes(t.addr, t.size, t.len, t.burst, t.beat, first, last);
            for (longint unsigned a = first; a <= last; a++) begin
              if (!is_unknown(a) && rsp_i.r.data[8*(a%Bytes)+:8] !== ref_byte(a)) begin
                fail($sformatf("read ID %0h beat %0d byte %0h: %02h, expected %02h", id, t.beat, a,
                               rsp_i.r.data[8*(a%Bytes)+:8], ref_byte(a)));
                break;
              end
            end
          end else if (rsp_i.r.resp == 2'b10 && t.far_reset) begin
            if (t.beat == 0) slverr++;
          end else begin
            fail($sformatf("read response %0d for ID %0h", rsp_i.r.resp, id));
          end
          if (rsp_i.r.last != (t.beat == t.len)) fail($sformatf("RLAST wrong on beat %0d of ID %0h", t.beat, id));
          t.beat++;
          if (rsp_i.r.last) begin
            void'(r_expect[id].pop_front());
            release_txn(t);
          end
        end
      end
      req_o.b_ready <= $urandom_range(3) != 0;
      req_o.r_ready <= $urandom_range(3) != 0;
    end
  end

endmodule
