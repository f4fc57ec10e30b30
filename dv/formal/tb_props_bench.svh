// Property bench clock and reset

  logic        clk_i;
  logic        rst_ni;
  int unsigned cycles;
  logic        done;

  tb_props_bench u_bench (
      .clk_o   (clk_i),
      .rst_no  (rst_ni),
      .cycles_o(cycles),
      .quiet_o (),
      .done_o  (done)
  );
