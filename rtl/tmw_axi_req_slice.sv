// Register slices on the AW, W and AR channels of an AXI4 master port.
module tmw_axi_req_slice #(
  parameter type req_t = tmw_axi_pkg::tgt128_req_t,
  parameter type rsp_t = tmw_axi_pkg::tgt128_rsp_t
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  req_t slv_req_i,
  output rsp_t slv_rsp_o,
  output req_t mst_req_o,
  input  rsp_t mst_rsp_i
);

  typedef logic [$bits(slv_req_i.aw)-1:0] aw_bits_t;
  typedef logic [$bits(slv_req_i.w)-1:0] w_bits_t;
  typedef logic [$bits(slv_req_i.ar)-1:0] ar_bits_t;

  logic     aw_valid;
  logic     aw_ready;
  aw_bits_t aw_bits;
  logic     w_valid;
  logic     w_ready;
  w_bits_t  w_bits;
  logic     ar_valid;
  logic     ar_ready;
  ar_bits_t ar_bits;

  // REQUEST CHANNELS
  // Each channel has its own slice, so W is not held behind its address. The source still
  // offers the data of a burst only once its address has entered the AW slice.
  tmw_skid_buffer #(
    .data_t(aw_bits_t)
  ) u_aw_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (slv_req_i.aw_valid),
    .in_ready_o (aw_ready),
    .in_data_i  (slv_req_i.aw),
    .out_valid_o(aw_valid),
    .out_ready_i(mst_rsp_i.aw_ready),
    .out_data_o (aw_bits)
  );

  tmw_skid_buffer #(
    .data_t(w_bits_t)
  ) u_w_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (slv_req_i.w_valid),
    .in_ready_o (w_ready),
    .in_data_i  (slv_req_i.w),
    .out_valid_o(w_valid),
    .out_ready_i(mst_rsp_i.w_ready),
    .out_data_o (w_bits)
  );

  tmw_skid_buffer #(
    .data_t(ar_bits_t)
  ) u_ar_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (slv_req_i.ar_valid),
    .in_ready_o (ar_ready),
    .in_data_i  (slv_req_i.ar),
    .out_valid_o(ar_valid),
    .out_ready_i(mst_rsp_i.ar_ready),
    .out_data_o (ar_bits)
  );

  // PORTS
  always_comb begin
    mst_req_o          = slv_req_i;
    mst_req_o.aw_valid = aw_valid;
    mst_req_o.aw       = aw_bits;
    mst_req_o.w_valid  = w_valid;
    mst_req_o.w        = w_bits;
    mst_req_o.ar_valid = ar_valid;
    mst_req_o.ar       = ar_bits;

    slv_rsp_o          = mst_rsp_i;
    slv_rsp_o.aw_ready = aw_ready;
    slv_rsp_o.w_ready  = w_ready;
    slv_rsp_o.ar_ready = ar_ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=> mst_req_o.aw_valid && $stable(mst_req_o.aw));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mst_req_o.w_valid && !mst_rsp_i.w_ready |=> mst_req_o.w_valid && $stable(mst_req_o.w));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=> mst_req_o.ar_valid && $stable(mst_req_o.ar));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
