// Cover points of the copies that a target drops, bound into every tmw_tgt_filter.
module tb_cover_filter (
  input logic clk_i,
  input logic rst_ni,
  input logic drop_behind_window,
  input logic drop_expired,
  input logic drop_window_reused
);

  cp_copy_behind_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_behind_window);

  cp_copy_expired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_expired);

  cp_copy_window_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_window_reused);

endmodule
