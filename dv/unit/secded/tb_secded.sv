// Exhaustive single and double error checks of every link code.
module tb_secded;
  import tmw_pkg::*;

  localparam int unsigned Trials = 200;

  int errors = 0;

  task automatic note_error(string msg);
    errors++;
    if (errors < 10) $error("%s", msg);
  endtask

  // One encoder and decoder pair per link word width
  for (genvar g = 0; g < 4; g++) begin : g_code
    localparam int unsigned W = (g == 0) ? FlitW : (g == 1) ? CtrlW : (g == 2) ? CreditWordW : MirrorW;
    localparam int unsigned CW = tmw_pkg::secded_check_bits(W) + W;

    logic [W-1:0]  data;
    logic [CW-1:0] code;
    logic [CW-1:0] received;
    logic [W-1:0]  decoded;
    logic          corrected;
    logic          uncorrectable;

    tmw_secded_enc #(.DataW(W)) u_enc (
      .data_i(data),
      .code_o(code)
    );

    tmw_secded_dec #(.DataW(W)) u_dec (
      .code_i         (received),
      .data_o         (decoded),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
    );

    task automatic run();
      int unsigned a;
      int unsigned b;
      // all-zero and all-one words never decode as good or corrected
      received = '0;
      #1;
      if (!uncorrectable) note_error($sformatf("width %0d: all-zero word accepted", W));
      received = '1;
      #1;
      if (!uncorrectable) note_error($sformatf("width %0d: all-one word accepted", W));
      for (int t = 0; t < Trials; t++) begin
        for (int k = 0; k < W; k++) data[k] = 1'($urandom());
        #1;
        received = code;
        #1;
        if (decoded !== data || corrected || uncorrectable) begin
          note_error($sformatf("width %0d: clean word misread", W));
        end
        a = $urandom_range(CW - 1);
        received = code ^ (CW'(1) << a);
        #1;
        if (decoded !== data || !corrected || uncorrectable) begin
          note_error($sformatf("width %0d: single error at %0d not corrected", W, a));
        end
        b = $urandom_range(CW - 1);
        if (b != a) begin
          received = code ^ (CW'(1) << a) ^ (CW'(1) << b);
          #1;
          if (!uncorrectable || corrected) begin
            note_error($sformatf("width %0d: double error at %0d,%0d missed", W, a, b));
          end
        end
      end
    endtask
  end

  initial begin
    g_code[0].run();
    g_code[1].run();
    g_code[2].run();
    g_code[3].run();
    $display("checked %0d widths at %0t", 4, $time);
    if (errors == 0) $display("PASS tb_secded");
    else $error("FAIL tb_secded: %0d errors", errors);
    $finish;
  end

endmodule
