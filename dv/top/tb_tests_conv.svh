// FAILED EXCLUSIVE WRITES IN A FABRIC RESET
// The downsizer of a 256-bit initiator port ends an exclusive write that it must cut, a FIXED
// burst of two 32-byte beats, without the fabric. Such writes are handed to the 256-bit
// masters while the fabric is in reset. Neither the address nor the data may be taken before
// the reset ends, and each write then ends with OKAY and leaves memory as it was.
//
// The scoreboard expects every write that ends with OKAY to execute at a slave, which a
// failed exclusive write never does. These writes are therefore checked here and kept out of
// the scoreboard, whose memory then tells what the reads after them must return, and which
// reports any execution of them at a slave as a write without a master.
bit conv_watch_ports = 1'b0;
int unsigned conv_reset_takes = 0;

// Handshakes at every initiator port while the fabric reset is asserted
for (genvar t = 0; t < NumTiles; t++) begin : g_conv_watch
  localparam int unsigned Index = group_index(Cfg.ini_width, t);
  logic taken;

  if (Cfg.ini_width[t] == Width64) begin : g_taken
    assign taken = ini64_req[Index].aw_valid && ini64_rsp[Index].aw_ready
        || ini64_req[Index].w_valid && ini64_rsp[Index].w_ready
        || ini64_req[Index].ar_valid && ini64_rsp[Index].ar_ready;
  end else if (Cfg.ini_width[t] == Width128) begin : g_taken
    assign taken = ini128_req[Index].aw_valid && ini128_rsp[Index].aw_ready
        || ini128_req[Index].w_valid && ini128_rsp[Index].w_ready
        || ini128_req[Index].ar_valid && ini128_rsp[Index].ar_ready;
  end else begin : g_taken
    assign taken = ini256_req[Index].aw_valid && ini256_rsp[Index].aw_ready
        || ini256_req[Index].w_valid && ini256_rsp[Index].w_ready
        || ini256_req[Index].ar_valid && ini256_rsp[Index].ar_ready;
  end

  always @(posedge ep_clk[t]) begin
    if (conv_watch_ports && !rst_n && ep_rst_n[t] && taken) begin
      conv_reset_takes++;
      if (conv_reset_takes <= 10) begin
        $error("tb_top: initiator port of tile %0d took a transfer in the fabric reset", t);
      end
    end
  end
end

task automatic test_excl_reset();
  int wide[$];
  axi_txn writes[$];
  axi_txn reads[$];
  for (int t = 0; t < NumTiles; t++) if (Cfg.ini_width[t] == Width256) wide.push_back(t);
  if (wide.size() == 0) test_error("excl_reset: no 256-bit initiator port");
  watchdog_limit = fabric_cycle + 100_000;
  conv_watch_ports = 1'b1;
  for (int pulse = 0; pulse < 3; pulse++) begin
    axi_txn batch[$];
    longint released;
    wait_fabric(200);
    @(posedge clk);
    #(FabricPeriod / 5);
    rst_n = 1'b0;
    sb.fabric_reset_begin();
    wait_fabric(2);
    foreach (wide[i]) begin
      int tile = wide[i];
      int target = (tile + 3 * pulse + 5 * i + 1) % NumTiles;
      axi_txn w = make_txn(tile, 1'b1, private_base(tile, target) + addr_t'('h0c00 + 64 * pulse),
                           1, 5, BurstFixed, i);
      w.lock = 1'b1;
      if (illegal(w, ini_bytes(tile)) != "") begin
        test_error($sformatf("excl_reset: illegal burst %s", w.describe()));
      end
      ini_queue[tile].push_back(w);
      batch.push_back(w);
    end
    wait_fabric(40);
    #(FabricPeriod / 3);
    rst_n = 1'b1;
    released = fabric_cycle;
    sb.fabric_reset_end();
    foreach (batch[i]) begin
      wait_txn(batch[i]);
      $display("excl_reset: pulse %0d %s taken %0d fabric cycles after the reset, ended %s",
               pulse, batch[i].describe(), batch[i].request_cycle - released,
               resp_name(batch[i].resp));
      if (batch[i].resp != RespOkay) begin
        test_error($sformatf("excl_reset: %s ended %s, expected OKAY", batch[i].describe(),
                             resp_name(batch[i].resp)));
      end
      writes.push_back(batch[i]);
    end
  end
  conv_watch_ports = 1'b0;

  // Read back: the scoreboard holds the memory that the writes must have left alone
  foreach (writes[i]) begin
    axi_txn r = make_txn(writes[i].tile, 1'b0, writes[i].addr, 1, 5, BurstIncr, 7);
    issue(r);
    reads.push_back(r);
  end
  foreach (reads[i]) wait_txn(reads[i]);
  $display("excl_reset: %0d failed exclusive writes, %0d transfers taken in a fabric reset",
           writes.size(), conv_reset_takes);
  if (conv_reset_takes != 0) begin
    test_error($sformatf("excl_reset: %0d transfers taken at initiator ports in a fabric reset",
                         conv_reset_takes));
  end
  drain(5000);
endtask
