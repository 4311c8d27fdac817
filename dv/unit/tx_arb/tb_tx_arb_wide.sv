// TX arbiter testbench, 1,024-bit stream and 128 peers
module tb_tx_arb_wide;

  tb_tx_arb #(
      .DATA_W(1024),
      .NUM_PEERS(128)
  ) tb ();

endmodule
