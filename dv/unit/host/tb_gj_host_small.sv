// Host port testbench, small build

module tb_gj_host_small;
  import gj_pkg::*;

  tb_gj_host #(.Cfg(GjSmallCfg)) tb ();

endmodule
