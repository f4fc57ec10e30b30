// Commit-trace monitor

module gj_trace_mon
  import gj_pkg::*;
  import gj_ref_pkg::*;
#(
    parameter int unsigned Threads = 4,
    parameter int unsigned VecBits = 512
) (
    input logic clk_i,
    input logic rst_ni
);

  vec_t                   seen                                [MaxThreads][NumKinds] [32][$];
  logic            [15:0] pcs                                 [MaxThreads][       $];
  longint unsigned        writes = 0;
  // Print every commit and write with +commits
  bit                     verbose = $test$plusargs("commits");
  longint unsigned        cycles = 0;

  function automatic void clear();
    foreach (seen[t, k, i]) seen[t][k][i].delete();
    foreach (pcs[t]) pcs[t].delete();
    writes = 0;
  endfunction

  // Collect every architectural write in the cycle it happens
  always @(posedge clk_i) begin
    cycles++;
    if (rst_ni) begin
      for (int j = 0; j < $size(u_dut.u_scalar.trace_swb); j++)
      if (u_dut.u_scalar.trace_swb[j].valid)
        record(u_dut.u_scalar.trace_swb[j].thread, KindScalar, u_dut.u_scalar.trace_swb[j].idx,
               vec_t'(u_dut.u_scalar.trace_swb[j].data));
      for (int j = 0; j < $size(u_dut.u_scalar.trace_pwb); j++)
      if (u_dut.u_scalar.trace_pwb[j].valid)
        record(u_dut.u_scalar.trace_pwb[j].thread, KindPred, u_dut.u_scalar.trace_pwb[j].idx,
               vec_t'(u_dut.u_scalar.trace_pwb[j].data));
      for (int j = 0; j < $size(u_dut.u_vrf.trace_vwb); j++)
      if (u_dut.u_vrf.trace_vwb[j].valid)
        record(u_dut.u_vrf.trace_vwb[j].thread, KindVec, u_dut.u_vrf.trace_vwb[j].idx,
               vec_t'(u_dut.u_vrf.trace_vdata[j]));
      for (int j = 0; j < $size(u_dut.u_agu.trace_awb); j++)
      if (u_dut.u_agu.trace_awb[j].valid)
        record(u_dut.u_agu.trace_awb[j].thread,
               u_dut.u_agu.trace_awb[j].idx < 8 ? KindAddr : KindMod,
               u_dut.u_agu.trace_awb[j].idx % 8, vec_t'(u_dut.u_agu.trace_awb[j].data));
      for (int t = 0; t < Threads; t++)
      if (u_dut.u_ctrl.trace_commit[t]) begin
        pcs[t].push_back(u_dut.u_ctrl.trace_pc[t]);
        if (verbose)
          $display("cycle %0d commit: thread %0d PC %h", cycles, t, u_dut.u_ctrl.trace_pc[t]);
      end
    end
  end

  function automatic void record(int unsigned thread, gj_kind_e kind, int unsigned idx,
                                 vec_t value);
    seen[thread][kind][idx].push_back(value);
    if (verbose)
      $display(
          "cycle %0d write: thread %0d kind %0d index %0d value %h",
          cycles,
          thread,
          kind,
          idx,
          value
      );
    writes++;
  endfunction

  // Compare one thread with the model running it alone, per register in program order
  function automatic int unsigned compare(int unsigned thread, gj_ref_thread model);
    int unsigned mismatches = 0;
    string       names          [NumKinds] = '{"R", "P", "A", "M", "V", "ACC", "GOLD"};
    for (int k = 0; k < NumKinds; k++) begin
      if (k inside {KindAcc, KindGold}) continue;
      for (int i = 0; i < 32; i++) begin
        int unsigned n_seen = seen[thread][k][i].size();
        int unsigned n_model = model.trace[k][i].size();
        for (int unsigned w = 0; w < (n_seen > n_model ? n_seen : n_model); w++) begin
          if (w >= n_seen || w >= n_model || seen[thread][k][i][w] !== model.trace[k][i][w]) begin
            mismatches++;
            $error("thread %0d %s%0d write %0d of %0d/%0d: seen %h, model %h", thread, names[k], i,
                   w, n_seen, n_model, w < n_seen ? seen[thread][k][i][w] : 'x,
                   w < n_model ? model.trace[k][i][w] : 'x);
            break;
          end
        end
      end
    end
    if (pcs[thread] != model.pc_trace) begin
      mismatches++;
      $error("thread %0d committed %0d bundles, model %0d", thread, pcs[thread].size(),
             model.pc_trace.size());
      for (int unsigned w = 0; w < pcs[thread].size() && w < model.pc_trace.size(); w++)
      if (pcs[thread][w] != model.pc_trace[w]) begin
        $error("thread %0d bundle %0d at PC %h, model %h", thread, w, pcs[thread][w],
               model.pc_trace[w]);
        break;
      end
    end
    $display("trace: thread %0d, %0d bundles, %0d mismatching registers or PCs", thread,
             pcs[thread].size(), mismatches);
    return mismatches;
  endfunction

endmodule
