// Fetch unit testbench, small build

module tb_fetch_small;
  import gj_pkg::*;

  tb_fetch #(.Cfg(GjSmallCfg)) u_tb ();

endmodule
