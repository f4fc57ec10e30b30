// Load return lane monitor

module gj_fwd_mon
  import gj_pkg::*;
#(
    parameter int unsigned Threads = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  int unsigned lane_writes[MaxThreads][ReturnLanes];
  int unsigned lane_lands [MaxThreads][ReturnLanes];
  int unsigned losses     [MaxThreads];
  int unsigned full_cycles;
  int unsigned write_hist [ReturnLanes+1];
  int unsigned land_hist  [ReturnLanes+1];

  function automatic void clear();
    foreach (lane_writes[t, n]) begin
      lane_writes[t][n] = 0;
      lane_lands[t][n]  = 0;
    end
    foreach (losses[t]) losses[t] = 0;
    full_cycles = 0;
    foreach (write_hist[n]) begin
      write_hist[n] = 0;
      land_hist[n]  = 0;
    end
  endfunction

  initial clear();

  // Count lane writes, replay landings and lost loads per thread and lane
  always @(posedge clk_i) begin
    if (rst_ni) begin
      int unsigned used;
      int unsigned landed;
      used = 0;
      landed = 0;
      for (int n = 0; n < ReturnLanes; n++) begin
        if (u_dut.u_lsu.lane_o[n].valid) begin
          lane_writes[u_dut.u_lsu.lane_o[n].thread][n]++;
          used++;
        end
        if (u_dut.u_lsu.mland_o[n].valid) begin
          lane_lands[u_dut.u_lsu.mland_o[n].thread][n]++;
          landed++;
        end
      end
      for (int s = 0; s < 2; s++)
      if (u_dut.u_lsu.mloss_o[s].valid) losses[u_dut.u_lsu.mloss_o[s].thread]++;
      if (used == ReturnLanes) full_cycles++;
      write_hist[used]++;
      land_hist[landed]++;
    end
  end

endmodule
