// Random run of the target window harness on an idempotent and a non-idempotent target.
module tb_fv_tgt_window;
  import tmw_pkg::*;
  import tmw_tgt_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned ResetEvery = 3000;
  localparam int unsigned SeqRange = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned execs[2];
  int unsigned parks[2];
  int unsigned cached[2];
  int unsigned reexecs[2];
  int unsigned refused[2];

  always #5 clk = ~clk;

  // HARNESSES
  // Index 0 is the idempotent tile 0, index 1 the non-idempotent tile 5.
  // Each source sends copies around its own next sequence number: the next
  // one, resends of the last few, a few early ones, with a base below.
  for (genvar i = 0; i < 2; i++) begin : g_target
    logic [NumReqVcs-1:0]            new_valid;
    logic [NumReqVcs-1:0]            new_source;
    logic [NumReqVcs-1:0][SeqW-1:0]  new_seq;
    logic [NumReqVcs-1:0][BaseW-1:0] new_base;
    logic [1:0][SeqRange-1:0]        write;
    logic [NumReqVcs-1:0]            new_attempt;
    logic [NumReqVcs-1:0]            new_poisoned;
    alg_e [NumReqVcs-1:0]            new_alg;
    logic                            cpl_start;
    logic                            cpl_pick;
    logic [1:0]                      cpl_resp;
    logic                            cpl_backlog;
    logic                            ar_pop;
    logic                            wr_pop;
    logic                            rsp_pop;

    fv_tgt_window #(
      .Tile    (tile_t'(i == 0 ? 0 : 5)),
      .SeqRange(SeqRange)
    ) u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .new_valid_i   (new_valid),
      .new_source_i  (new_source),
      .new_seq_i     (new_seq),
      .new_base_i    (new_base),
      .new_attempt_i (new_attempt),
      .new_poisoned_i(new_poisoned),
      .new_alg_i     (new_alg),
      .write_i       (write),
      .cpl_start_i   (cpl_start),
      .cpl_pick_i    (cpl_pick),
      .cpl_resp_i    (cpl_resp),
      .cpl_backlog_i (cpl_backlog),
      .ar_pop_i      (ar_pop),
      .wr_pop_i      (wr_pop),
      .rsp_pop_i     (rsp_pop)
    );

    int unsigned next_seq[2];

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_fv.exec) execs[i]++;
        if (u_fv.expect_park) parks[i]++;
        if (u_fv.expect_cached) cached[i]++;
        if (u_fv.expect_reexec) reexecs[i]++;
        if (u_fv.expect_refused) refused[i]++;
      end
    end

    initial begin
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed * 2 + i));
      {new_valid, new_source, new_seq, new_base, new_attempt, new_poisoned, new_alg} = '0;
      {cpl_start, cpl_pick, cpl_resp, cpl_backlog, ar_pop, wr_pop, rsp_pop} = '0;
      for (int s = 0; s < 2; s++) for (int q = 0; q < SeqRange; q++) write[s][q] = $urandom_range(1);
      execs[i] = 0;
      parks[i] = 0;
      cached[i] = 0;
      reexecs[i] = 0;
      refused[i] = 0;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          next_seq = '{0, 0};
          for (int s = 0; s < 2; s++) for (int q = 0; q < SeqRange; q++) write[s][q] = $urandom_range(1);
          continue;
        end
        for (int v = 0; v < NumReqVcs; v++) begin
          int unsigned s;
          int unsigned pick;
          int unsigned seq;
          s = $urandom_range(1);
          pick = $urandom_range(99);
          if (pick < 45) seq = next_seq[s];
          else if (pick < 90) seq = next_seq[s] - $urandom_range(next_seq[s] < 12 ? next_seq[s] : 12);
          else seq = next_seq[s] + 1 + $urandom_range(2);
          if (seq >= SeqRange) seq = SeqRange - 1;
          if (pick < 45 && next_seq[s] < SeqRange - 1 && $urandom_range(99) < 60) next_seq[s]++;
          new_valid[v] = $urandom_range(99) < 60;
          new_source[v] = 1'(s);
          new_seq[v] = SeqW'(seq);
          new_base[v] = BaseW'($urandom_range(seq < 3 ? seq : 3));
          new_attempt[v] = $urandom_range(99) < 75;
          new_poisoned[v] = $urandom_range(99) < 5;
          new_alg[v] = alg_e'($urandom_range(1));
        end
        cpl_start = $urandom_range(99) < 40;
        cpl_pick = $urandom_range(1);
        cpl_resp = 2'($urandom_range(3));
        cpl_backlog = $urandom_range(99) < 20;
        ar_pop = $urandom_range(99) < 60;
        wr_pop = $urandom_range(99) < 60;
        rsp_pop = $urandom_range(99) < 50;
      end
    end
  end

  // RESETS AND END
  // The reset changes just after a falling edge, so the stimulus of that
  // edge sees its old value in every simulator.
  initial begin
    repeat (3) @(negedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned c = 1; c <= Cycles; c++) begin
      @(negedge clk);
      if (c % ResetEvery == 0) begin
        #1 rst_n = 1'b0;
        @(negedge clk);
        #1 rst_n = 1'b1;
      end
    end
    for (int i = 0; i < 2; i++) begin
      $display("tb_fv_tgt_window: tile %0d: %0d executions, %0d parked, %0d cached, %0d re-executed, %0d refused",
               i == 0 ? 0 : 5, execs[i], parks[i], cached[i], reexecs[i], refused[i]);
    end
    if (execs[0] > 1000 && execs[1] > 1000 && parks[0] > 100 && parks[1] > 100 && cached[0] > 100
        && cached[1] > 100 && reexecs[0] > 100 && refused[1] > 100) begin
      $display("PASS tb_fv_tgt_window");
    end else begin
      $error("tb_fv_tgt_window: too few window cases");
    end
    $finish;
  end

endmodule
