// Kernel programs on the reference model alone

module tb_kernels;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_kernels_pkg::*;

  localparam gj_cfg_t Cfg = GjLargeCfg;
  localparam string CaseList[5] = '{
      "kern_fir",
      "kern_equalizer",
      "kern_gold",
      "kern_butterfly",
      "kern_all4"
  };

  int unsigned errors = 0;

  // Run every thread alone, check latencies on the executed path and the output
  task automatic run_on_model(string name, int unsigned seed, string outdir);
    gj_kernel_case tc;
    byte unsigned  image[];
    tc = kernel_case(name, Cfg, seed, outdir);
    if (tc == null) begin
      errors++;
      $error("case %s could not be built", name);
      return;
    end
    image = new[Cfg.dmem_bytes];
    foreach (tc.data_addr[i])
      for (int unsigned k = 0; k < tc.data[i].size(); k++)
        image[(tc.data_addr[i]+k)%Cfg.dmem_bytes] = tc.data[i][k];
    for (int unsigned t = 0; t < Cfg.threads; t++) begin
      gj_ref_thread model;
      int unsigned  late;
      if (tc.progs[t] == null) continue;
      model = new(Cfg, t);
      model.mem = image;
      model.pc = 16'(tc.progs[t].base);
      model.load_program(tc.progs[t].base, tc.progs[t].words);
      void'(model.run(tc.max_bundles));
      late = check_latencies(model);
      $display("tb_kernels: %s thread %0d, %0d words, %0d bundles, state %0d, %0d latency breaks",
               name, t, tc.progs[t].words.size(), model.bundles, model.state, late);
      if (model.state != RunHalted) begin
        errors++;
        $error("%s thread %0d did not halt (state %0d, fault %0d at %h)", name, t, model.state,
               model.fault, model.fault_pc);
      end
      if (tc.progs[t].words.size() > CodeWindow / 4) begin
        errors++;
        $error("%s thread %0d overruns its code window", name, t);
      end
      errors += late;
      if (model.bundles < tc.min_bundles[t]) begin
        errors++;
        $error("%s thread %0d ran %0d bundles, its loops need at least %0d", name, t,
               model.bundles, tc.min_bundles[t]);
      end
      for (int unsigned k = 0; k < Cfg.dmem_bytes; k++)
      if (model.mem_written[k]) image[k] = model.mem[k];
    end
    errors += check_expected(tc, image, "model");
    $display("tb_kernels: %s compared with NumPy, %0d errors so far", name, errors);
  endtask

  initial begin
    string outdir;
    int    seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/kernels";
    void'($system({"mkdir -p ", outdir}));
    foreach (CaseList[c]) run_on_model(CaseList[c], seed, outdir);
    if (errors != 0) begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
