// RAM wrapper test: flops and each macro tiling against a behavioural model under random traffic.
module tb_ram;

  localparam int NumCases = 10;
  localparam int Cycles = 100000;
  localparam int WatchdogCycles = Cycles + 1000;

  // CASES
  // Expected kind: -1 flops, 0 fakeregfile_128x64, 1 fakeregfile_64x64, 2 fakeregfile_32x46
  typedef struct packed {
    int depth;
    int width;
    int kind;
    int rows;
    int cols;
  } case_t;

  function automatic case_t case_of(int i);
    case (i)
      0: return '{24, 160, -1, 0, 0};  // router flit buffer
      1: return '{32, 128, -1, 0, 0};  // 4,096 bits, the largest in flops
      2: return '{128, 128, 0, 1, 2};  // reorder and read assembly
      3: return '{128, 144, 0, 1, 3};  // write retention, 48 bits tied off
      4: return '{512, 20, 0, 4, 1};  // target window, depth tiled
      5: return '{200, 33, 0, 2, 1};  // depth not a multiple of the macro's
      6: return '{64, 128, 1, 1, 2};
      7: return '{96, 46, 2, 3, 1};  // three rows
      8: return '{32, 184, 2, 1, 4};
      default: return '{16, 512, 2, 1, 12};  // address narrower than the macro's
    endcase
  endfunction

  logic                clk = 1'b0;
  int unsigned         seed;
  logic [NumCases-1:0] done;
  int                  errors  [NumCases];
  int                  checks  [NumCases];
  int                  same    [NumCases];
  int                  after   [NumCases];
  int                  held    [NumCases];

  always #5 clk = ~clk;

  for (genvar i = 0; i < NumCases; i++) begin : g_case
    localparam case_t Case = case_of(i);

    tb_ram_case #(
      .Depth  (Case.depth),
      .Width  (Case.width),
      .ExpKind(Case.kind),
      .ExpRows(Case.rows),
      .ExpCols(Case.cols),
      .Cycles (Cycles)
    ) u_case (
      .clk_i   (clk),
      .seed_i  (seed),
      .done_o  (done[i]),
      .errors_o(errors[i]),
      .checks_o(checks[i]),
      .same_o  (same[i]),
      .after_o (after[i]),
      .held_o  (held[i])
    );
  end

  // RUN
  initial begin
    int total_errors;
    if (!$value$plusargs("seed=%d", seed) || seed == 0) seed = 1;
    $display("tb_ram: seed %0d, %0d cycles a case", seed, Cycles);
    for (int cycle = 0; done !== '1; cycle++) begin
      @(posedge clk);
      if (cycle > WatchdogCycles) $fatal(1, "FAIL tb_ram: watchdog at cycle %0d", cycle);
    end
    total_errors = 0;
    for (int i = 0; i < NumCases; i++) begin
      $display("case %0d: %0dx%0d, %0d cycles checked (%0d same-cycle, %0d next-cycle reads, %0d held), %0d errors",
               i, case_of(i).depth, case_of(i).width, checks[i], same[i], after[i], held[i], errors[i]);
      total_errors += errors[i];
      if (checks[i] < Cycles / 10 || same[i] == 0 || after[i] == 0 || held[i] == 0) begin
        $error("case %0d: traffic missed a kind of read", i);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("PASS tb_ram");
    else $display("FAIL tb_ram: %0d errors", total_errors);
    $finish;
  end

endmodule
