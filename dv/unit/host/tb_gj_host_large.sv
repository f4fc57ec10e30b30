// Host port testbench, large build

module tb_gj_host_large;
  import gj_pkg::*;

  tb_gj_host #(.Cfg(GjLargeCfg)) tb ();

endmodule
