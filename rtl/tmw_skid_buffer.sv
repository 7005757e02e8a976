// Two-entry register slice that cuts valid, ready and data at full throughput.
module tmw_skid_buffer #(
  parameter type data_t = logic
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  in_valid_i,
  output logic  in_ready_o,
  input  data_t in_data_i,
  output logic  out_valid_o,
  input  logic  out_ready_i,
  output data_t out_data_o
);

  logic  live_q;  // out of reset, so input may be taken
  logic  main_valid_q;
  logic  spare_valid_q;
  data_t main_data_q;
  data_t spare_data_q;

  assign in_ready_o  = live_q && !spare_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (!main_valid_q || out_ready_i) begin
        main_valid_q  <= spare_valid_q || (in_valid_i && in_ready_o);
        spare_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || out_ready_i) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data_i;
    end
    // The spare entry is read only once spare_valid_q is set, so it follows the input while
    // it is empty, which keeps the late out_ready_i off its enables
    if (!spare_valid_q) begin
      spare_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_no_spare_without_main :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> main_valid_q);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
