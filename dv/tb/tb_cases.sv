// Test programs on the reference model alone

module tb_cases;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;

  gj_cfg_t     Cfg = GjLargeCfg;
  int unsigned errors = 0;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("small")) Cfg = GjSmallCfg;
    foreach (CaseNames[c]) begin
      gj_test_case tc = build_case(CaseNames[c], Cfg, seed);
      for (int unsigned t = 0; t < Cfg.threads; t++) begin
        gj_ref_thread model;
        int unsigned  trace_writes;
        if (tc.progs[t] == null) continue;
        model = new(Cfg, t);
        trace_writes = 0;
        model.pc = 16'(tc.progs[t].base);
        model.load_program(tc.progs[t].base, tc.progs[t].words);
        void'(model.run(tc.max_bundles));
        foreach (model.trace[k, i]) trace_writes += model.trace[k][i].size();
        $display(
            "tb_cases: %s thread %0d, %0d words, %0d bundles run, %0d register writes, state %0d fault %0d",
            tc.name, t, tc.progs[t].words.size(), model.bundles, trace_writes, model.state,
            model.fault);
        if (model.state != RunHalted) begin
          errors++;
          $error("%s thread %0d did not halt cleanly (state %0d, fault %0d at %h)", tc.name, t,
                 model.state, model.fault, model.fault_pc);
        end
        if (tc.progs[t].words.size() > 4096) begin
          errors++;
          $error("%s thread %0d program overruns its 16 KiB code window", tc.name, t);
        end
      end
    end
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
