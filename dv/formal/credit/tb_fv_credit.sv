// Random run of the credit harness on a link and on the local port.
module tb_fv_credit;
  import tmw_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned ResetAt = 20000;
  localparam int unsigned MinGrants = 10000;
  localparam int unsigned DeadEvery = 3000;  // a death in each such period
  localparam int unsigned MinDeadCycles = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned grants[2];
  int unsigned starved[2];  // cycles with a VC out of credit
  int unsigned revivals[2];
  int unsigned holding = 0;  // revivals of the local port with flits in the receiver

  always #5 clk = ~clk;

  // HARNESSES
  // Index 0 is a mesh link, index 1 the local port. Inputs change on the
  // falling edge. The receiver drains at a rate of its own, so the sender
  // runs out of credit in some phases.
  for (genvar i = 0; i < 2; i++) begin : g_port
    logic                   grant;
    logic [      VcW-1:0]   grant_vc;
    flit_type_e             ftype;
    logic                   cfg_valid;
    logic [     NumVcs-1:0] ret;
    logic [CreditCodeW-1:0] flip;
    logic [     NumVcs-1:0] has_credit;
    logic [     NumVcs-1:0] occupied;
    logic                   dead;

    fv_credit #(
      .LinkPort(i == 0)
    ) u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .grant_i     (grant),
      .grant_vc_i  (grant_vc),
      .ftype_i     (ftype),
      .cfg_valid_i (cfg_valid),
      .ret_i       (ret),
      .flip_i      (flip),
      .dead_i      (dead),
      .has_credit_o(has_credit),
      .occupied_o  (occupied)
    );

    // DEATH AND REVIVAL
    // The port dies once in every DeadEvery cycles, with credits out. After
    // MinDeadCycles a link stops the grants except tails of open packets, and
    // it revives in the cycle after one in which the harness finds both ends
    // empty. The local port revives after 1 to MinDeadCycles cycles, mostly
    // with flits still in the receiver, and takes grants all the while.
    int unsigned death_at;
    int unsigned dead_for;
    int unsigned local_dead_for;
    logic        closing;
    logic        revive;

    initial begin
      int unsigned seed;
      int unsigned drain;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed * 2 + i));
      {grant, grant_vc, cfg_valid, ret, flip, dead, revive} = '0;
      ftype = FlitBody;
      grants[i] = 0;
      starved[i] = 0;
      revivals[i] = 0;
      drain = 50;
      death_at = 500 + $urandom_range(DeadEvery - 1000);
      @(posedge rst_n);
      for (int unsigned c = 0; c < Cycles; c++) begin
        @(negedge clk);
        if (c % 1000 == 0) drain = 10 + $urandom_range(80);
        if (revive) begin
          dead = 1'b0;
          revive = 1'b0;
          revivals[i]++;
          death_at = (c / DeadEvery + 1) * DeadEvery + 500 + $urandom_range(DeadEvery - 1000);
        end else if (!dead && c == death_at) begin
          dead = 1'b1;
          dead_for = 0;
          local_dead_for = 1 + $urandom_range(MinDeadCycles - 1);
        end else if (dead) begin
          dead_for++;
        end
        closing = dead && dead_for >= (i == 0 ? MinDeadCycles : local_dead_for);
        grant_vc = VcW'($urandom_range(NumVcs - 1));
        grant = has_credit[grant_vc] && $urandom_range(99) < 70;
        if (u_fv.grant_open_q[grant_vc]) ftype = $urandom_range(1) ? FlitBody : FlitTail;
        else ftype = $urandom_range(1) ? FlitHead : FlitHeadTail;
        if (closing && i == 0) begin
          grant = u_fv.grant_open_q[grant_vc] && $urandom_range(99) < 50;
          ftype = FlitTail;
        end
        cfg_valid = i == 0 && !grant && $urandom_range(99) < 20;
        ret = '0;
        if (i == 0) begin
          int unsigned v;
          v = $urandom_range(NumVcs - 1);
          ret[v] = occupied[v] && $urandom_range(99) < drain;
        end else begin
          for (int v = 0; v < NumVcs; v++) ret[v] = occupied[v] && $urandom_range(99) < drain / 2;
        end
        flip = '0;
        if (i == 0 && $urandom_range(99) < 10) flip[$urandom_range(CreditCodeW - 1)] = 1'b1;
        if (grant) grants[i]++;
        if (has_credit != '1) starved[i]++;
        if (closing && i == 0 && !grant && $urandom_range(99) < 50) begin
          ret = '0;
          #1;
          revive = u_fv.revive_ok;
        end else if (closing && i == 1) begin
          revive = 1'b1;
          if (occupied != '0) holding++;
        end
      end
      @(negedge clk);
      {grant, cfg_valid, ret, flip} = '0;
    end
  end

  // RESETS AND END
  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (ResetAt) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles - ResetAt + 2) @(negedge clk);
    $display("tb_fv_credit: link %0d grants, %0d cycles short of credit", grants[0], starved[0]);
    $display("tb_fv_credit: local %0d grants, %0d cycles short of credit", grants[1], starved[1]);
    $display("tb_fv_credit: %0d revivals of the link, %0d of the local port, %0d of them with flits in the receiver",
             revivals[0], revivals[1], holding);
    if (grants[0] >= MinGrants && grants[1] >= MinGrants && starved[0] > 0 && starved[1] > 0
        && revivals[0] >= Cycles / DeadEvery - 2 && revivals[1] >= Cycles / DeadEvery - 2
        && holding >= revivals[1] / 2) begin
      $display("PASS tb_fv_credit");
    end else begin
      $error("tb_fv_credit: too little traffic");
    end
    $finish;
  end

endmodule
