// Fails when the register header or the testbench map differs from what the generator writes now.
module tb_regs_header;
  timeunit 1ns; timeprecision 1ps;

  // The check runs after time 0, so that the build, which stops at time 0, never runs it
  initial begin
    int status;
    #1;
    status = $system("python3 scripts/gen_regs_header.py --check");
    if (status == 0) begin
      $display("PASS tb_regs_header");
    end else begin
      $error("tb_regs_header: generator check exited with %0d", status);
    end
    $finish;
  end
endmodule
