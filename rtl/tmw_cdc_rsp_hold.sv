// Response register of the target crossing, with the flag of a response that matched no request.
module tmw_cdc_rsp_hold #(
  parameter type data_t = logic
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  live_i,        // out of reset, so responses may be taken
  input  logic  drain_i,       // only flagged responses are passed on
  // SLAVE SIDE
  input  logic  valid_i,
  input  data_t data_i,
  output logic  ready_o,
  output logic  take_o,        // a response is taken at this edge
  input  logic  known_i,       // the response taken at the last edge has a lane
  // FIFO SIDE
  output logic  push_valid_o,
  output logic  push_stray_o,  // the held response matched no request
  output data_t push_data_o,
  input  logic  push_ready_i
);

  logic  held_q;
  logic  fresh_q;  // taken at the last edge, so looked up in this cycle
  logic  stray_q;
  data_t hold_q;
  logic  stray;
  logic  leave;

  assign ready_o = live_i && (!held_q || push_ready_i);
  assign take_o  = valid_i && ready_o;

  assign stray        = fresh_q ? !known_i : stray_q;
  assign push_valid_o = held_q && (!drain_i || stray);
  assign push_stray_o = stray;
  assign push_data_o  = hold_q;
  assign leave        = push_ready_i || (drain_i && !stray);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      fresh_q <= 1'b0;
      stray_q <= 1'b0;
    end else begin
      held_q  <= take_o || (held_q && !leave);
      fresh_q <= take_o;
      stray_q <= stray;
    end
  end

  // The register loads on every edge with the ready high, because the valid comes late from
  // the port. An edge with the ready high and no response leaves it empty.
  always_ff @(posedge clk_i) begin
    if (ready_o) hold_q <= data_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_ready_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> held_q == $past(take_o));
  a_push_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_o && !push_ready_i |=> (push_valid_o || drain_i) && $stable(push_data_o)
      && $stable(push_stray_o));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
