// Random run of the reorder release harness over all slots and IDs.
module tb_fv_reorder;
  import tmw_pkg::*;
  import tmw_ini_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned MinReleases = 4000;

  // HARNESS
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     flush = 1'b0;
  logic                     rd_offer = 1'b0;
  logic                     rd_append = 1'b0;
  logic [SlotW-1:0]         rd_slot = '0;
  release_info_t            rd_info = '0;
  logic                     wr_append = 1'b0;
  logic [SlotW-1:0]         wr_slot = '0;
  release_info_t            wr_info = '0;
  logic [NumSlots-1:0]      done = '0;
  logic [NumSlots-1:0][1:0] resp = '0;
  logic [NumSlots-1:0]      filling = '0;
  logic [NumSlots-1:0]      data_valid = '0;
  logic                     sender_busy = 1'b0;
  logic [SlotW-1:0]         sender_slot = '0;
  logic [PayloadW-1:0]      ram_data = '0;
  logic                     r_ready = 1'b0;
  logic                     b_ready = 1'b0;
  logic                     r_valid;
  logic                     b_valid;

  always #5 clk = ~clk;

  fv_reorder u_fv (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .flush_i         (flush),
    .rd_offer_i      (rd_offer),
    .rd_append_i     (rd_append),
    .rd_append_slot_i(rd_slot),
    .rd_append_info_i(rd_info),
    .wr_append_i     (wr_append),
    .wr_append_slot_i(wr_slot),
    .wr_append_info_i(wr_info),
    .done_i          (done),
    .resp_i          (resp),
    .filling_i       (filling),
    .data_valid_i    (data_valid),
    .sender_busy_i   (sender_busy),
    .sender_slot_i   (sender_slot),
    .ram_data_i      (ram_data),
    .r_ready_i       (r_ready),
    .b_ready_i       (b_ready),
    .r_valid_o       (r_valid),
    .b_valid_o       (b_valid)
  );

  // SLOT TABLE MODEL
  // Reads take the lowest free slot and writes the highest, and a write
  // leaves the last free slot to a waiting read, as the slot table does. A
  // slot is done some cycles after its append and free again in the cycle
  // after its release.
  int unsigned releases = 0;

  function automatic release_info_t random_info();
    release_info_t info;
    info = '0;
    info.axi_id = IdW'($urandom_range((1 << IdW) - 1));
    info.beats_m1 = 8'($urandom_range(3));
    info.offset = OffsetW'($urandom_range(PieceBytes - 1));
    info.size = 3'($urandom_range(4));
    info.fixed = $urandom_range(9) == 0;
    info.last = $urandom_range(2) != 0;
    return info;
  endfunction

  initial begin
    int unsigned seed;
    int unsigned load;
    logic [NumSlots-1:0] free;
    int low;
    int high;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    load = 50;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(negedge clk);
      if (c % 1000 == 0) load = 20 + $urandom_range(70);
      if (c == Cycles / 2) begin
        rst_n = 1'b0;
        done = '0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      free = ~(u_fv.rd_pend_q | u_fv.wr_pend_q);
      low = -1;
      high = -1;
      for (int s = NumSlots - 1; s >= 0; s--) if (free[s]) low = s;
      for (int s = 0; s < NumSlots; s++) if (free[s]) high = s;
      rd_offer = low >= 0 && $urandom_range(99) < load;
      rd_slot = SlotW'(low < 0 ? 0 : low);
      rd_info = random_info();
      rd_append = rd_offer && $urandom_range(99) < 70;
      wr_append = high >= 0 && (low != high || !rd_offer) && $urandom_range(99) < load;
      wr_slot = SlotW'(high < 0 ? 0 : high);
      wr_info = random_info();
      for (int s = 0; s < NumSlots; s++) begin
        if (!(u_fv.rd_pend_q[s] || u_fv.wr_pend_q[s])) begin
          done[s] = 1'b0;
        end else if (!done[s] && $urandom_range(99) < 10) begin
          done[s] = 1'b1;
          resp[s] = 2'($urandom_range(3));
          data_valid[s] = $urandom_range(9) != 0;
        end
        filling[s] = $urandom_range(99) < 5;
      end
      sender_busy = $urandom_range(99) < 30;
      sender_slot = SlotW'($urandom_range(NumSlots - 1));
      ram_data = {4{32'($urandom())}};
      r_ready = $urandom_range(99) < 70;
      b_ready = $urandom_range(99) < 70;
      flush = $urandom_range(999) < 3;
      if (u_fv.rd_release || u_fv.wr_release) releases++;
    end
    @(negedge clk);
    {rd_offer, rd_append, wr_append, flush} = '0;
    $display("tb_fv_reorder: %0d releases in %0d cycles", releases, Cycles);
    if (releases >= MinReleases) begin
      $display("PASS tb_fv_reorder");
    end else begin
      $error("tb_fv_reorder: too few releases");
    end
    $finish;
  end

endmodule
