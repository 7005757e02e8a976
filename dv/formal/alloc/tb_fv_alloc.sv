// Random run of the allocator harness under the input unit contract.
module tb_fv_alloc;
  import tmw_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinGrants = 40000;
  localparam int unsigned Threshold = 0;

  // HARNESS
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  vc_front_t [NumPorts-1:0][NumVcs-1:0] front;
  logic      [NumPorts-1:0][NumVcs-1:0] has_credit;
  logic      [NumPorts-1:0]             out_dead;
  logic      [NumPorts-1:0]             cfg_pending;
  logic      [NumPorts-1:0][NumVcs-1:0] vc_grant;

  always #5 clk = ~clk;

  fv_alloc #(
    .Threshold(Threshold)
  ) u_fv (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .front_i        (front),
    .has_credit_i   (has_credit),
    .out_dead_i     (out_dead),
    .cfg_pending_i  (cfg_pending),
    .age_threshold_i(8'(Threshold)),
    .vc_grant_o     (vc_grant)
  );

  // INPUT VCS
  // Each input VC holds one packet at a time, of 1 to 5 flits, to a random
  // output port and VC. The front changes only after it was granted.
  logic [NumPorts-1:0][NumVcs-1:0] popped;
  int unsigned left[NumPorts][NumVcs];  // flits of the packet still to come
  int unsigned grants = 0;

  always @(posedge clk) popped <= vc_grant;

  function automatic void next_flit(int p, int v);
    vc_front_t f;
    f = front[p][v];
    if (left[p][v] == 0) begin
      if ($urandom_range(99) < 30) begin
        f = '0;
      end else begin
        left[p][v] = 1 + $urandom_range(4);
        f.valid = 1'b1;
        f.head = 1'b1;
        f.tail = left[p][v] == 1;
        f.out_port = port_e'($urandom_range(NumPorts - 1));
        f.out_vc = VcW'($urandom_range(NumVcs - 1));
        f.early = !f.out_vc[0] && f.out_port inside {PortN, PortS, PortW} && $urandom_range(1);
        f.qos = QosW'($urandom_range(NumQos - 1));
        left[p][v]--;
      end
    end else begin
      f.valid = 1'b1;
      f.head = 1'b0;
      f.early = 1'b0;
      f.tail = left[p][v] == 1;
      f.qos = QosW'($urandom_range(NumQos - 1));
      left[p][v]--;
    end
    front[p][v] = f;
  endfunction

  // STIMULUS
  initial begin
    int unsigned seed;
    int unsigned credit_rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    front = '0;
    has_credit = '1;
    out_dead = '0;
    cfg_pending = '0;
    for (int p = 0; p < NumPorts; p++) for (int v = 0; v < NumVcs; v++) left[p][v] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    credit_rate = 80;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(negedge clk);
      if (c % 500 == 0) credit_rate = 30 + $urandom_range(70);
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (popped[p][v]) grants++;
          if (popped[p][v] || !front[p][v].valid) next_flit(p, v);
          has_credit[p][v] = $urandom_range(99) < credit_rate;
        end
        out_dead[p] = $urandom_range(999) < 5;
        cfg_pending[p] = $urandom_range(99) < 5;
      end
    end
    @(negedge clk);
    $display("tb_fv_alloc: %0d grants in %0d cycles", grants, Cycles);
    if (grants >= MinGrants) begin
      $display("PASS tb_fv_alloc");
    end else begin
      $error("tb_fv_alloc: too few grants");
    end
    $finish;
  end

endmodule
