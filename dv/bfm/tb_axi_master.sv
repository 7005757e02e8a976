// AXI4 master model that drives one initiator port from the transaction queue of its tile.
module tb_axi_master #(
    parameter type         req_t = logic,
    parameter type         rsp_t = logic,
    parameter int unsigned DataW = 64,
    parameter int unsigned Tile  = 0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output req_t req_o,
    input  rsp_t rsp_i
);
  import tb_axi_pkg::*;
  import tmw_pkg::NumTiles;
  import tmw_pkg::RespOkay;
  import tmw_pkg::RespExOkay;
  import tmw_pkg::RespSlvErr;

  localparam int unsigned DataBytes = DataW / 8;

  axi_txn aw_pending[$];
  axi_txn ar_pending[$];
  axi_txn w_pending[$];
  axi_txn wr_out[$];  // AW accepted, no B yet
  axi_txn rd_out[$];  // AR accepted, not all R beats yet
  axi_txn aw_cur;
  axi_txn ar_cur;
  axi_txn w_cur;
  int unsigned w_beat;
  int errors = 0;
  int unsigned completed = 0;

  function automatic void fail(string msg);
    errors++;
    bfm_errors++;
    if (errors <= 20) $error("tb_axi_master tile %0d: %s", Tile, msg);
  endfunction

  // RESET SYNCHRONIZER
  logic [1:0] rst_sync;
  logic       rst_n;
  bit         reset_clocked = 1'b0;  // a clock edge has passed in reset

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_sync <= 2'b00;
    else rst_sync <= {rst_sync[0], 1'b1};
  end
  assign rst_n = rst_sync[1];

  always @(posedge clk_i) begin
    if (!rst_ni) reset_clocked <= 1'b1;
  end

  // Outstanding transactions end without a response when the master itself is reset
  always @(negedge rst_n) begin
    foreach (wr_out[i]) begin
      wr_out[i].abandoned = 1'b1;
      wr_out[i].done_cycle = fabric_cycle;
      wr_out[i].done = 1'b1;
    end
    foreach (rd_out[i]) begin
      rd_out[i].abandoned = 1'b1;
      rd_out[i].done_cycle = fabric_cycle;
      rd_out[i].done = 1'b1;
    end
    foreach (w_pending[i]) begin
      if (w_pending[i].issued || w_pending[i] == aw_cur) begin
        w_pending[i].abandoned = 1'b1;
        w_pending[i].done_cycle = fabric_cycle;
        w_pending[i].done = 1'b1;
      end
    end
    if (aw_cur != null) begin
      aw_cur.abandoned = 1'b1;
      aw_cur.done_cycle = fabric_cycle;
      aw_cur.done = 1'b1;
    end
    if (ar_cur != null) begin
      ar_cur.abandoned = 1'b1;
      ar_cur.done_cycle = fabric_cycle;
      ar_cur.done = 1'b1;
    end
    wr_out.delete();
    rd_out.delete();
    w_pending.delete();
    aw_cur = null;
    ar_cur = null;
    w_cur  = null;
  end

  // LANES
  function automatic void drive_beat(axi_txn t, int unsigned beat, ref logic [DataW-1:0] data,
                                     ref logic [DataBytes-1:0] strb);
    addr_t base = aligned(beat_addr(t.addr, t.len, t.size, t.burst, beat), t.size);
    int unsigned nb = t.beat_bytes();
    for (int unsigned lane = 0; lane < DataBytes; lane++) begin
      data[lane*8+:8] = 8'($urandom);
      strb[lane] = 1'b0;
    end
    for (int unsigned k = 0; k < nb; k++) begin
      int unsigned lane = int'((base + k) % DataBytes);
      data[lane*8+:8] = t.data[beat*nb+k];
      strb[lane] = t.strb[beat*nb+k] && byte_used(t.addr, t.len, t.size, t.burst, beat, k);
    end
  endfunction

  function automatic void take_beat(axi_txn t, int unsigned beat, logic [DataW-1:0] data);
    addr_t base = aligned(beat_addr(t.addr, t.len, t.size, t.burst, beat), t.size);
    int unsigned nb = t.beat_bytes();
    for (int unsigned k = 0; k < nb; k++) begin
      int unsigned lane = int'((base + k) % DataBytes);
      t.data[beat*nb+k] = data[lane*8+:8];
    end
  endfunction

  function automatic void set_ax(axi_txn t, output logic [$bits(req_o.aw)-1:0] bits);
    req_t r;
    r.aw.id = $bits(r.aw.id)'(t.id);
    r.aw.addr = t.addr;
    r.aw.len = 8'(t.len);
    r.aw.size = 3'(t.size);
    r.aw.burst = 2'(t.burst);
    r.aw.lock = t.lock;
    r.aw.cache = t.cache;
    r.aw.prot = t.prot;
    r.aw.qos = t.qos;
    r.aw.user = t.user;
    bits = r.aw;
  endfunction

  // DISPATCH
  // One transaction a cycle leaves the tile queue in test order.
  always @(posedge clk_i) begin
    if (rst_n && ini_queue[Tile].size() > 0) begin
      automatic axi_txn t = ini_queue[Tile][0];
      if (t.write && aw_pending.size() < 2) begin
        aw_pending.push_back(ini_queue[Tile].pop_front());
      end else if (!t.write && ar_pending.size() < 2) begin
        ar_pending.push_back(ini_queue[Tile].pop_front());
      end
    end
  end

  // AW
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_o.aw_valid <= 1'b0;
      req_o.aw <= '0;
    end else begin
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        aw_cur.issued = 1'b1;
        aw_cur.request_cycle = fabric_cycle;
        wr_out.push_back(aw_cur);
        aw_cur = null;
        req_o.aw_valid <= 1'b0;
      end
      if (aw_cur == null && aw_pending.size() > 0) begin
        logic [$bits(req_o.aw)-1:0] bits;
        aw_cur = aw_pending.pop_front();
        set_ax(aw_cur, bits);
        req_o.aw <= bits;
        req_o.aw_valid <= 1'b1;
        w_pending.push_back(aw_cur);
      end
    end
  end

  // W
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_o.w_valid <= 1'b0;
      req_o.w <= '0;
      w_beat = 0;
    end else begin
      if (req_o.w_valid && rsp_i.w_ready) begin
        w_beat++;
        req_o.w_valid <= 1'b0;
        if (w_beat > w_cur.len) begin
          w_cur  = null;
          w_beat = 0;
        end
      end
      if (!(req_o.w_valid && !rsp_i.w_ready)) begin
        if (w_cur == null && w_pending.size() > 0) w_cur = w_pending.pop_front();
        if (w_cur != null && (!w_cur.hold_wdata || w_cur.wdata_released)
            && roll(master_valid_pct[Tile])) begin
          logic [DataW-1:0] data;
          logic [DataBytes-1:0] strb;
          drive_beat(w_cur, w_beat, data, strb);
          req_o.w.data <= data;
          req_o.w.strb <= strb;
          req_o.w.last <= (w_beat == w_cur.len);
          req_o.w_valid <= 1'b1;
        end
      end
    end
  end

  // AR
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_o.ar_valid <= 1'b0;
      req_o.ar <= '0;
    end else begin
      if (req_o.ar_valid && rsp_i.ar_ready) begin
        ar_cur.issued = 1'b1;
        ar_cur.request_cycle = fabric_cycle;
        rd_out.push_back(ar_cur);
        ar_cur = null;
        req_o.ar_valid <= 1'b0;
      end
      if (ar_cur == null && ar_pending.size() > 0) begin
        logic [$bits(req_o.aw)-1:0] bits;
        ar_cur = ar_pending.pop_front();
        set_ax(ar_cur, bits);
        req_o.ar <= bits;
        req_o.ar_valid <= 1'b1;
      end
    end
  end

  // B
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_o.b_ready <= 1'b0;
    end else begin
      if (req_o.b_ready && rsp_i.b_valid) begin
        automatic int found = -1;
        foreach (wr_out[i]) begin
          if (wr_out[i].id == int'(rsp_i.b.id)) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("B with id %0d and no write outstanding on that id", rsp_i.b.id));
        end else begin
          automatic axi_txn t = wr_out[found];
          wr_out.delete(found);
          t.resp = rsp_i.b.resp;
          t.done_cycle = fabric_cycle;
          t.done = 1'b1;
          completed++;
        end
      end
      req_o.b_ready <= roll(master_ready_pct[Tile]);
    end
  end

  // R
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_o.r_ready <= 1'b0;
    end else begin
      if (req_o.r_ready && rsp_i.r_valid) begin
        automatic int found = -1;
        foreach (rd_out[i]) begin
          if (rd_out[i].id == int'(rsp_i.r.id)) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("R with id %0d and no read outstanding on that id", rsp_i.r.id));
        end else begin
          automatic axi_txn t = rd_out[found];
          take_beat(t, t.beats_seen, rsp_i.r.data);
          t.beat_resp[t.beats_seen] = rsp_i.r.resp;
          if (t.beats_seen == 0 || rsp_i.r.resp > t.resp) t.resp = rsp_i.r.resp;
          t.beats_seen++;
          if (rsp_i.r.last != (t.beats_seen == t.len + 1)) begin
            fail($sformatf("RLAST %0d on beat %0d of %s", rsp_i.r.last, t.beats_seen,
                           t.describe()));
          end
          if (rsp_i.r.last || t.beats_seen == t.len + 1) begin
            rd_out.delete(found);
            t.done_cycle = fabric_cycle;
            t.done = 1'b1;
            completed++;
          end
        end
      end
      req_o.r_ready <= roll(master_ready_pct[Tile]);
    end
  end

  // HANDSHAKE RULES
  // The fabric keeps a response valid and stable until it is taken, and offers nothing while
  // the port is in reset.
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   rsp_i.b_valid && !req_o.b_ready |=> rsp_i.b_valid && $stable(rsp_i.b))
  else fail("B changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   rsp_i.r_valid && !req_o.r_ready |=> rsp_i.r_valid && $stable(rsp_i.r))
  else fail("R changed before it was taken");

  // The reset rules start at the second clock edge of the first reset. A simulator without
  // unknown values gives a register behind a reset synchronizer whose output starts low no
  // reset edge, so that register keeps its random start value until the first clock edge.
  assert property (@(posedge clk_i) !rst_sync[0] && reset_clocked |-> !rsp_i.b_valid
                   && !rsp_i.r_valid)
  else fail($sformatf("response valid while the endpoint is in reset (B %b R %b)",
                      rsp_i.b_valid, rsp_i.r_valid));

  assert property (@(posedge clk_i) !rst_sync[0] && reset_clocked && check_ready_in_reset
                   |-> !rsp_i.aw_ready && !rsp_i.w_ready && !rsp_i.ar_ready)
  else fail($sformatf("ready while the endpoint is in reset (AW %b W %b AR %b)",
                      rsp_i.aw_ready, rsp_i.w_ready, rsp_i.ar_ready));

endmodule
