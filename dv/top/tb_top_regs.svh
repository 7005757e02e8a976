// REGISTER ACCESS
// Offsets of the register note, written out here so the testbench does not take them from the
// design's own package.
localparam logic [15:0] RegId = 16'h0000;
localparam logic [15:0] RegFaultCtrl = 16'h0010;
localparam logic [15:0] RegRestore = 16'h0014;
localparam logic [15:0] RegLifetime = 16'h0018;
localparam logic [15:0] RegLinkKillV = 16'h0024;
localparam logic [15:0] RegErrFirst = 16'h3000;
localparam logic [15:0] RegIrqStatus = 16'h3020;
localparam logic [15:0] RegCntIni = 16'h3140;
localparam logic [15:0] RegCntTgt = 16'h3180;

localparam logic [31:0] IdValue = 32'h544D_574E;
localparam logic [31:0] FaultCtrlReset = 32'h0040_1004;
localparam logic [31:0] LifetimeReset = 32'h0100_0400;
localparam logic [31:0] NiCtrlForceCritical = 32'h0001_0000;
localparam logic [31:0] QosMapReset = 32'hFFAA_5500;
localparam logic [31:0] BucketReset = 32'h0000_40FF;
localparam logic [31:0] LimitsReset = 32'h0000_2020;

localparam int EventTimeout = 0;
localparam int EventCrcDrop = 5;
localparam int EventStaleDrop = 6;
localparam int EventDupDrop = 7;

function automatic logic [15:0] router_reg(int router, int index);
  return 16'h1000 + 16'(16 * router) + 16'(4 * index);
endfunction

function automatic logic [15:0] ni_reg(int tile, int index);
  return 16'h2000 + 16'(16 * tile) + 16'(4 * index);
endfunction

task automatic apb_read(logic [15:0] addr, output logic [31:0] data);
  logic error;
  u_apb.read(addr, data, error);
  if (error) test_error($sformatf("APB read of %h answered PSLVERR", addr));
endtask

// A register write that must read back as written
task automatic apb_write_check(logic [15:0] addr, logic [31:0] data);
  logic [31:0] seen;
  logic error;
  u_apb.write(addr, data, error);
  if (error) test_error($sformatf("APB write of %h to %h answered PSLVERR", data, addr));
  apb_read(addr, seen);
  if (seen != data) test_error($sformatf("register %h reads %h after a write of %h", addr, seen, data));
endtask

task automatic clear_first_error();
  logic error;
  u_apb.write(RegErrFirst, 32'h3, error);
endtask

// The lifetime is one register for every NI. A test that shortens it keeps
// the answer allowance at zero unless it asks for one, so that its copies are
// judged by the lifetime alone.
task automatic set_lifetime(int unsigned lifetime, int unsigned allowance = 0);
  apb_write_check(RegLifetime, (32'(allowance) << 16) | 32'(lifetime));
endtask
