// APB4 master model with one blocking write and one blocking read task.
module tb_apb_master (
    input  logic        clk_i,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [15:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic [31:0] prdata_i,
    input  logic        pready_i,
    input  logic        pslverr_i
);

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // A transfer that waits longer than this for PREADY is an error
  localparam int MaxWait = 256;

  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic error);
    int waited = 0;
    @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    pstrb_o <= write ? 4'hf : 4'h0;
    @(posedge clk_i);
    penable_o <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!pready_i && waited < MaxWait);
    if (!pready_i) $error("tb_apb_master: no PREADY for %s at %h", write ? "write" : "read", addr);
    rdata = prdata_i;
    error = pslverr_i || !pready_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic error);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, error);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic error);
    transfer(1'b0, addr, '0, data, error);
  endtask

endmodule
