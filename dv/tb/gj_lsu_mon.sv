// Load-store window monitor

module gj_lsu_mon
  import gj_pkg::*;
#(
    parameter int unsigned Threads  = 4,
    parameter int unsigned VecBytes = 64
) (
    input logic clk_i,
    input logic rst_ni
);

  longint unsigned        cycle = 0;
  longint unsigned        commit_cycles[MaxThreads][$];
  logic            [15:0] commit_pcs   [MaxThreads][$];
  longint unsigned        store_cycles [MaxThreads][$];
  int unsigned            store_lines  [MaxThreads][$];
  logic            [63:0] store_masks  [MaxThreads][$];
  longint unsigned        kill_cycles  [MaxThreads][$];

  function automatic void clear();
    for (int t = 0; t < MaxThreads; t++) begin
      commit_cycles[t].delete();
      commit_pcs[t].delete();
      store_cycles[t].delete();
      store_lines[t].delete();
      store_masks[t].delete();
      kill_cycles[t].delete();
    end
  endfunction

  // Record commits, kills and thread bank writes with their cycle
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      for (int t = 0; t < Threads; t++)
      if (u_dut.u_ctrl.trace_commit[t]) begin
        commit_cycles[t].push_back(cycle);
        commit_pcs[t].push_back(u_dut.u_ctrl.trace_pc[t]);
      end
      for (int t = 0; t < Threads; t++)
      if (u_dut.u_lsu.kill_i[t]) kill_cycles[t].push_back(cycle);
      for (int b = 0; b < NumBanks; b++)
      if (u_dut.u_lsu.trace_memw[b].valid && u_dut.u_lsu.trace_memw[b].source == SrcThread) begin
        automatic int unsigned t = u_dut.u_lsu.trace_memw[b].thread;
        store_cycles[t].push_back(cycle);
        store_lines[t].push_back(u_dut.u_lsu.trace_memw[b].line);
        store_masks[t].push_back(64'(u_dut.u_lsu.trace_mask[b]));
      end
    end
  end

endmodule
