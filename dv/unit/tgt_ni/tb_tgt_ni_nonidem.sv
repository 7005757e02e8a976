// Target NI unit test on a tile whose target is non-idempotent.
module tb_tgt_ni_nonidem;

  tb_tgt_ni #(
    .TileIndex(5),
    .TopName  ("tb_tgt_ni_nonidem")
  ) u_tb ();

endmodule
