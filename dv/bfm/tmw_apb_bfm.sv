// APB4 master with tasks: one transfer at a time, back to back when called again at once.
module tmw_apb_bfm #(
  parameter int unsigned AddrW   = 16,
  parameter int unsigned DataW   = 32,
  parameter int unsigned MaxWait = 16
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  int                 cycle_i,
  output logic               psel_o,
  output logic               penable_o,
  output logic               pwrite_o,
  output logic [  AddrW-1:0] paddr_o,
  output logic [  DataW-1:0] pwdata_o,
  output logic [DataW/8-1:0] pstrb_o,
  output logic [        2:0] pprot_o,
  input  logic [  DataW-1:0] prdata_i,
  input  logic               pready_i,
  input  logic               pslverr_i
);

  time free_at;  // negedge at which the last transfer ended
  int  access_cycle;  // cycle of the last access phase that completed
  int  transfers;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    free_at = -1;
    transfers = 0;
  end

  // A call at the negedge where the previous transfer ended starts its setup
  // phase there, so the two transfers run back to back.
  task automatic transfer(input logic write, input logic [AddrW-1:0] addr,
                          input logic [DataW-1:0] wdata, input logic [DataW/8-1:0] strb,
                          output logic [DataW-1:0] rdata, output logic slverr);
    int waited;
    if ($time != free_at) @(negedge clk_i);

    // SETUP
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : DataW'($urandom);
    pstrb_o = write ? strb : '0;
    pprot_o = 3'($urandom);

    // ACCESS
    @(negedge clk_i);
    penable_o = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i) break;
      waited++;
      if (waited > MaxWait) $fatal(1, "apb: no PREADY within %0d cycles at %h", MaxWait, addr);
    end
    rdata = prdata_i;
    slverr = pslverr_i;
    access_cycle = cycle_i;
    transfers++;

    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
    free_at = $time;
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input logic [DataW/8-1:0] strb, output logic slverr);
    logic [DataW-1:0] unused_rdata;
    transfer(1'b1, addr, data, strb, unused_rdata, slverr);
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

endmodule
