// Directed run of the allocator harness: an early head against two streams on a flickering VC.
module tb_alloc_flicker;
  import tmw_pkg::*;

  localparam int unsigned Threshold = 0;
  localparam int unsigned Bound = Threshold + 1 + NumPorts * NumVcs;
  localparam int unsigned Cycles = 400;
  localparam int unsigned HeadInput = PortS;
  localparam int unsigned HeadVc = 0;
  localparam int unsigned StreamVc = 3;

  // HARNESS
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  vc_front_t [NumPorts-1:0][NumVcs-1:0] front;
  logic      [NumPorts-1:0][NumVcs-1:0] has_credit;
  logic      [NumPorts-1:0]             out_dead;
  logic      [NumPorts-1:0]             cfg_pending;
  logic      [NumPorts-1:0][NumVcs-1:0] vc_grant;
  logic      [NumPorts-1:0][NumVcs-1:0] popped;

  always #5 clk = ~clk;

  always @(posedge clk) popped <= vc_grant;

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

  // STIMULUS
  // Inputs N and E send endless packets on output W, VCs 2 and 3, at the top
  // level, so W grants them in turn. Output W, VC 1 has a credit in every
  // second cycle and every other VC always has one. The early head from S
  // asks for W in message class 0. With +steady it arrives in a cycle in
  // which VC 1 has no credit, so the class it is offered in its second cycle
  // is class 0, whose VC stays usable. Without it the head arrives in a
  // cycle in which VC 1 has a credit and is offered class 1.
  initial begin
    bit steady;
    int unsigned arrival;
    int unsigned waited;
    bit granted;

    steady = $test$plusargs("steady");
    arrival = steady ? 5 : 4;
    front = '0;
    has_credit = '1;
    out_dead = '0;
    cfg_pending = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int p = PortN; p <= PortE; p++) begin
      front[p][StreamVc].valid = 1'b1;
      front[p][StreamVc].head = 1'b1;
      front[p][StreamVc].tail = 1'b0;
      front[p][StreamVc].out_port = PortW;
      front[p][StreamVc].out_vc = VcW'(2 + p);
      front[p][StreamVc].early = 1'b0;
      front[p][StreamVc].qos = QosW'(NumQos - 1);
    end

    waited = 0;
    granted = 1'b0;
    for (int unsigned k = 0; k < Cycles && !granted; k++) begin
      @(posedge clk);
      #1;
      for (int p = PortN; p <= PortE; p++) begin
        if (popped[p][StreamVc]) front[p][StreamVc].head = 1'b0;
      end
      if (front[HeadInput][HeadVc].valid) begin
        if (popped[HeadInput][HeadVc]) begin
          granted = 1'b1;
          front[HeadInput][HeadVc] = '0;
        end else begin
          waited++;
        end
      end
      has_credit = '1;
      has_credit[PortW][1] = k % 2 == 0;
      if (k == arrival) begin
        front[HeadInput][HeadVc].valid = 1'b1;
        front[HeadInput][HeadVc].head = 1'b1;
        front[HeadInput][HeadVc].tail = 1'b1;
        front[HeadInput][HeadVc].out_port = PortW;
        front[HeadInput][HeadVc].out_vc = '0;
        front[HeadInput][HeadVc].early = 1'b1;
        front[HeadInput][HeadVc].qos = '0;
      end
    end

    if (!granted) begin
      $error("tb_alloc_flicker: early head not granted in %0d cycles", waited);
    end else if (waited + 1 > Bound) begin
      $error("tb_alloc_flicker: early head granted in cycle %0d of its wait (bound %0d)",
             waited + 1, Bound);
    end else begin
      $display("tb_alloc_flicker: early head granted in cycle %0d of its wait (bound %0d)",
               waited + 1, Bound);
      $display("PASS tb_alloc_flicker");
    end
    $finish;
  end

endmodule
