// LINK CODES
// The extended Hamming code of the interface note: data bit i sits at the i-th codeword
// position that is not a power of two, and the codeword is {~parity, ~hamming, data}.
function automatic logic [FlitCodeW-1:0] secded_encode(logic [FlitW-1:0] data, int unsigned width);
  int unsigned hamming_bits = secded_check_bits(width) - 1;
  int unsigned position = 1;
  logic [15:0] hamming = '0;
  logic parity;
  logic [FlitCodeW-1:0] code = '0;
  for (int unsigned index = 0; index < width; index++) begin
    do position++; while ((position & (position - 1)) == 0);
    if (data[index]) hamming ^= 16'(position);
  end
  parity = 1'b0;
  for (int unsigned index = 0; index < width; index++) parity ^= data[index];
  for (int unsigned bit_index = 0; bit_index < hamming_bits; bit_index++) begin
    parity ^= hamming[bit_index];
  end
  for (int unsigned index = 0; index < width; index++) code[index] = data[index];
  for (int unsigned bit_index = 0; bit_index < hamming_bits; bit_index++) begin
    code[width+bit_index] = ~hamming[bit_index];
  end
  code[width+hamming_bits] = ~parity;
  return code;
endfunction

function automatic logic [CreditCodeW-1:0] credit_code(link_credit_t word);
  return CreditCodeW'(secded_encode(FlitW'(word), CreditWordW));
endfunction

// BUNDLE NAMES
// Direction 0 east, 1 west, 2 north, 3 south. A forward bundle [y][x] of a horizontal link
// joins (x,y) and (x+1,y), of a vertical link (x,y) and (x,y+1).
localparam int DirEast = 0;
localparam int DirWest = 1;
localparam int DirNorth = 2;
localparam int DirSouth = 3;

function automatic string bundle_name(int dir, int y, int x);
  string names[4] = '{"east", "west", "north", "south"};
  return $sformatf("%s[%0d][%0d]", names[dir], y, x);
endfunction

// HEAD MONITOR
// Heads that cross a watched forward bundle are decoded from the data bits of their codewords.
typedef struct {
  int             dir;
  int             y;
  int             x;
  longint         cycle;
  logic [VcW-1:0] vc;
  head_t          head;
} link_head_t;

link_head_t link_heads[$];
bit         watch_heads[4][tmw_pkg::MeshY][tmw_pkg::MeshX];
bit         head_crossed[4][tmw_pkg::MeshY][tmw_pkg::MeshX];  // at the last fabric edge
bit         link_monitor_on = 1'b1;
int         code_errors = 0;

function automatic void watch_bundle(int dir, int y, int x, bit on);
  watch_heads[dir][y][x] = on;
endfunction

// CREDIT HOLD
// Credits of one VC on one bundle are withheld so that the upstream router keeps the flits of
// that VC. A withheld credit reaches the sender as an idle word, and a refund turns an idle
// word of any VC number into a credit of the held VC. Each changed word goes out with the
// check bits of the new word and the valid bit of the old one, a single error that the
// receiver corrects away. The heartbeat and every other word pass unchanged.
// A changed word is forced from the falling edge until just past the next rising edge, and
// the bundle is released for the rest of the cycle. The credit word is registered, so the
// testbench reads the router's own word at the falling edge, which it could not do through
// a force.
localparam int HoldOff = 0;
localparam int HoldBlock = 1;
localparam int HoldRefund = 2;

int             hold_mode = HoldOff;
int             hold_dir = 0;
int             hold_y = 0;
int             hold_x = 0;
logic [VcW-1:0] hold_vc = '0;
int             hold_owed = 0;      // credits withheld and not yet refunded
int             hold_sent = 0;      // flits of the VC sent since hold_prepare, no config flits
int             hold_credited = 0;  // credits of the VC the sender received since then
bit             hold_tracking = 1'b0;

// Word the sender decodes from a credit codeword, with a single data error corrected
function automatic link_credit_t credit_seen(logic [CreditCodeW-1:0] code);
  logic [CreditWordW-1:0] data = code[CreditWordW-1:0];
  if (credit_code(link_credit_t'(data)) == code) return link_credit_t'(data);
  for (int unsigned index = 0; index < CreditWordW; index++) begin
    logic [CreditWordW-1:0] flipped = data ^ (CreditWordW'(1) << index);
    if (credit_code(link_credit_t'(flipped)) == {code[CreditCodeW-1:CreditWordW], flipped}) begin
      return link_credit_t'(flipped);
    end
  end
  return link_credit_t'(data);
endfunction

// Decides the word of one cycle from the router's own word and returns whether it changes
function automatic bit hold_change(logic [CreditCodeW-1:0] live,
                                   output logic [CreditCodeW-1:0] forced);
  link_credit_t word = link_credit_t'(live[CreditWordW-1:0]);
  link_credit_t sent_word = word;
  logic [CreditCodeW-1:0] code;
  forced = live;
  if (hold_mode == HoldBlock && word.valid && word.vc == hold_vc) begin
    sent_word.valid = 1'b0;
    hold_owed++;
  end else if (hold_mode == HoldRefund && !word.valid && hold_owed > 0) begin
    sent_word.valid = 1'b1;
    sent_word.vc = hold_vc;
    hold_owed--;
  end else begin
    return 1'b0;
  end
  code = credit_code(sent_word);
  sent_word.valid = word.valid;
  forced = {code[CreditCodeW-1:CreditWordW], CreditWordW'(sent_word)};
  return 1'b1;
endfunction

`define TB_LINK_BUNDLE(fwd, bwd, d, yy, xx) \
  logic [CreditCodeW-1:0] hold_word_``fwd; \
  bit hold_forcing_``fwd = 1'b0; \
  initial forever begin \
    wait (hold_mode != HoldOff && hold_dir == d && hold_y == yy && hold_x == xx); \
    @(negedge clk); \
    if (hold_mode != HoldOff && hold_dir == d && hold_y == yy && hold_x == xx \
        && hold_change(u_dut.u_mesh.bwd[yy][xx], hold_word_``fwd)) begin \
      hold_forcing_``fwd = 1'b1; \
      force u_dut.u_mesh.bwd[yy][xx] = hold_word_``fwd; \
      @(posedge clk); \
      #1; \
      release u_dut.u_mesh.bwd[yy][xx]; \
      hold_forcing_``fwd = 1'b0; \
    end \
  end \
  always @(posedge clk) begin : link_``fwd \
    link_ctrl_t control; \
    link_credit_t credit; \
    flit_t flit; \
    control = link_ctrl_t'(u_dut.u_mesh.fwd[yy][xx].ctrl[CtrlW-1:0]); \
    credit = credit_seen(u_dut.u_mesh.bwd[yy][xx]); \
    flit = flit_t'(u_dut.u_mesh.fwd[yy][xx].flit[FlitW-1:0]); \
    if (!link_monitor_on) disable link_``fwd; \
    head_crossed[d][yy][xx] = control.ctrl.valid && control.ctrl.ftype == FlitHead; \
    if (watch_heads[d][yy][xx] && control.ctrl.valid \
        && control.ctrl.ftype inside {FlitHead, FlitHeadTail}) begin \
      link_heads.push_back('{dir: d, y: yy, x: xx, cycle: fabric_cycle, vc: control.ctrl.vc, \
                             head: head_t'(flit.payload)}); \
    end \
    if (hold_tracking && hold_dir == d && hold_y == yy && hold_x == xx) begin \
      if (hold_mode == HoldOff && !hold_forcing_``fwd \
          && (credit_code(credit) != u_dut.u_mesh.bwd[yy][xx] \
              || CtrlCodeW'(secded_encode(FlitW'(control), CtrlW)) != u_dut.u_mesh.fwd[yy][xx].ctrl)) \
      begin \
        code_errors++; \
        if (code_errors <= 5) begin \
          $error("tb_top: %s carries a word that the link code model does not reproduce (credit %h, control %h)", \
                 bundle_name(d, yy, xx), u_dut.u_mesh.bwd[yy][xx], u_dut.u_mesh.fwd[yy][xx].ctrl); \
        end \
      end \
      if (control.ctrl.valid && control.ctrl.vc == hold_vc \
          && control.ctrl.ftype != FlitConfig) begin \
        hold_sent++; \
      end \
      if (credit.valid && credit.vc == hold_vc) hold_credited++; \
    end \
  end

// The credit hold forces one element of a link array in the mesh. Such an array is a variable,
// and IEEE 1800 allows a force only on a whole variable or on a net and its constant selects,
// so slang refuses it. The simulator and Verilator take it, and the check is turned off for
// these lines and for the other link faults alone.
`pragma diagnostic push
`pragma diagnostic ignore="-Wbad-procedural-force"
for (genvar y = 0; y < tmw_pkg::MeshY; y++) begin : g_link_row
  for (genvar x = 0; x < tmw_pkg::MeshX - 1; x++) begin : g_link_h
    `TB_LINK_BUNDLE(fwd_east, bwd_east, 0, y, x)
    `TB_LINK_BUNDLE(fwd_west, bwd_west, 1, y, x)
  end
end

for (genvar y = 0; y < tmw_pkg::MeshY - 1; y++) begin : g_link_col
  for (genvar x = 0; x < tmw_pkg::MeshX; x++) begin : g_link_v
    `TB_LINK_BUNDLE(fwd_north, bwd_north, 2, y, x)
    `TB_LINK_BUNDLE(fwd_south, bwd_south, 3, y, x)
  end
end
`pragma diagnostic pop

// Starts counting flits and credits of one VC on one bundle. The bundle must be idle, so that
// the sender holds every credit of the VC.
task automatic hold_prepare(int dir, int y, int x, int vc);
  @(posedge clk);
  hold_dir = dir;
  hold_y = y;
  hold_x = x;
  hold_vc = VcW'(vc);
  hold_sent = 0;
  hold_credited = 0;
  hold_owed = 0;
  hold_tracking = 1'b1;
endtask

// Credits the sender still holds for the VC
function automatic int hold_available();
  return int'(VcDepth) - (hold_sent - hold_credited);
endfunction

task automatic hold_start();
  if (code_errors > 0) test_error("the link code model failed on the held bundle, no hold");
  @(negedge clk);
  hold_mode = HoldBlock;
  $display("tb_top: credits of VC %0d on %s withheld from cycle %0d, %0d left at the sender",
           hold_vc, bundle_name(hold_dir, hold_y, hold_x), fabric_cycle, hold_available());
endtask

// Gives back every withheld credit, then lets the bundle go
task automatic hold_end(int max_cycles);
  longint deadline;
  @(negedge clk);
  hold_mode = HoldRefund;
  $display("tb_top: %0d credits of VC %0d on %s refunded from cycle %0d", hold_owed, hold_vc,
           bundle_name(hold_dir, hold_y, hold_x), fabric_cycle);
  deadline = fabric_cycle + longint'(max_cycles);
  while (hold_owed > 0 && fabric_cycle < deadline) @(posedge clk);
  @(negedge clk);
  if (hold_owed > 0) begin
    test_error($sformatf("%0d held credits could not be refunded in %0d cycles", hold_owed,
                         max_cycles));
  end
  hold_mode = HoldOff;
endtask

// After the hold, the sender must again own every credit of an idle VC
task automatic hold_check_settled(int max_cycles);
  longint deadline = fabric_cycle + longint'(max_cycles);
  while (hold_sent != hold_credited && fabric_cycle < deadline) @(posedge clk);
  if (hold_sent != hold_credited) begin
    test_error($sformatf("%s VC %0d: %0d flits sent and %0d credits returned after the hold",
                         bundle_name(hold_dir, hold_y, hold_x), hold_vc, hold_sent,
                         hold_credited));
  end
  hold_tracking = 1'b0;
endtask
