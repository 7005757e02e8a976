// Per-initiator QoS regulator: AxQOS to level map, token bucket and outstanding limits.
module tmw_qos_reg
  import tmw_pkg::*;
#(
  parameter tmw_cfg_t Cfg = TmwCfgDefault
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ni_ctrl_t            ctrl_i,           // timeout and force_critical belong to the NI
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic     [     3:0] axqos_i,
  output logic     [QosW-1:0] level_o,
  input  logic                req_valid_i,
  input  logic                req_write_i,
  input  logic     [     2:0] req_flits_i,
  output logic                allow_o,
  output logic                read_room_o,      // below the outstanding limit, from flops
  output logic                write_room_o,
  output logic                read_allow_o,     // a one-flit read would be allowed, from flops
  input  logic                inject_i,
  input  logic                complete_i,
  input  logic                complete_write_i
);

  localparam int unsigned TokenW = 8;
  localparam int unsigned FracW = 8;  // bucket_rate counts flits per 256 cycles
  localparam int unsigned LevelW = TokenW + FracW + 1;
  localparam int unsigned CountW = 6;
  localparam logic [TokenW-1:0] MaxPacketFlits = TokenW'(1 + MaxDataFlits);
  localparam logic [TokenW-1:0] ResetTokens = (Cfg.limits.bucket_depth < MaxPacketFlits) ?
      MaxPacketFlits : Cfg.limits.bucket_depth;

  // LEVEL MAP
  assign level_o = ctrl_i.qos_map[axqos_i];

  // TOKEN BUCKET
  // The bucket holds tokens in 1/256 flit. Each cycle adds bucket_rate, the sum
  // is capped at the depth, and an injection then spends whole flits. A depth
  // below the largest packet would block that packet forever, so the cap is
  // never below it. The bucket starts full at the reset depth, so the first
  // packets after reset see no extra latency.
  logic [TokenW-1:0] tokens_q;
  logic [ FracW-1:0] frac_q;
  logic [TokenW-1:0] depth;
  logic [LevelW-1:0] refill;
  logic [LevelW-2:0] cap;
  logic [LevelW-2:0] capped;
  logic [TokenW-1:0] tokens_kept;
  logic [TokenW-1:0] tokens_spent;

  assign depth = (ctrl_i.bucket_depth < MaxPacketFlits) ? MaxPacketFlits : ctrl_i.bucket_depth;
  assign refill = {1'b0, tokens_q, frac_q} + LevelW'(ctrl_i.bucket_rate);
  assign cap = {depth, FracW'(0)};
  assign capped = (refill > {1'b0, cap}) ? cap : refill[LevelW-2:0];
  // The injection is decided late, so it only selects between the two sums
  assign tokens_kept = capped[FracW+:TokenW];
  assign tokens_spent = tokens_kept - TokenW'(req_flits_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= ResetTokens;
      frac_q   <= '0;
    end else begin
      tokens_q <= inject_i ? tokens_spent : tokens_kept;
      frac_q   <= capped[FracW-1:0];
    end
  end

  // OUTSTANDING
  logic [CountW-1:0] reads_q;
  logic [CountW-1:0] writes_q;
  logic              read_in;
  logic              read_out;
  logic              write_in;
  logic              write_out;
  logic [CountW-1:0] reads_up_q;    // reads_q + 1
  logic [CountW-1:0] reads_down_q;  // reads_q - 1
  logic [CountW-1:0] writes_up_q;
  logic [CountW-1:0] writes_down_q;

  assign read_in   = inject_i && !req_write_i;
  assign write_in  = inject_i && req_write_i;
  assign read_out  = complete_i && !complete_write_i;
  assign write_out = complete_i && complete_write_i;

  // The injection arrives late, so the counts one up and one down are kept in
  // registers and it only selects among them. Synthesis folds a select between
  // two sums of one register into a single adder behind the select.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q       <= '0;
      reads_up_q    <= CountW'(1);
      reads_down_q  <= '1;
      writes_q      <= '0;
      writes_up_q   <= CountW'(1);
      writes_down_q <= '1;
    end else begin
      case ({read_in, read_out})
        2'b10: begin
          reads_q      <= reads_up_q;
          reads_up_q   <= reads_q + CountW'(2);
          reads_down_q <= reads_q;
        end
        2'b01: begin
          reads_q      <= reads_down_q;
          reads_up_q   <= reads_q;
          reads_down_q <= reads_q - CountW'(2);
        end
        default: ;
      endcase
      case ({write_in, write_out})
        2'b10: begin
          writes_q      <= writes_up_q;
          writes_up_q   <= writes_q + CountW'(2);
          writes_down_q <= writes_q;
        end
        2'b01: begin
          writes_q      <= writes_down_q;
          writes_up_q   <= writes_q;
          writes_down_q <= writes_q - CountW'(2);
        end
        default: ;
      endcase
    end
  end

  // ALLOW
  logic tokens_ok;
  logic limit_ok;

  assign tokens_ok = tokens_q >= TokenW'(req_flits_i);
  assign read_room_o  = reads_q < ctrl_i.rd_limit;
  assign write_room_o = writes_q < ctrl_i.wr_limit;
  assign read_allow_o = read_room_o && tokens_q != '0;
  assign limit_ok  = req_write_i ? write_room_o : read_room_o;
  assign allow_o   = req_valid_i && tokens_ok && limit_ok;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it.
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_flits_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> req_flits_i >= 3'd1 && TokenW'(req_flits_i) <= MaxPacketFlits);
  a_inject_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_i |-> allow_o);
  a_spend_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inject_i |-> capped[FracW+:TokenW] >= TokenW'(req_flits_i));
  a_read_complete_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_out |-> reads_q != '0);
  a_write_complete_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_out |-> writes_q != '0);
  a_count_neighbours :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reads_up_q == reads_q + 1'b1 && reads_down_q == reads_q - 1'b1
    && writes_up_q == writes_q + 1'b1 && writes_down_q == writes_q - 1'b1);
  a_reads_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_in |-> reads_q != '1);
  a_writes_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_in |-> writes_q != '1);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
