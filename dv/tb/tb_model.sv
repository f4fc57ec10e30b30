// Reference model against py3gpp and NumPy

module tb_model;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;

  gj_cfg_t     Cfg = GjLargeCfg;
  int unsigned Lanes = 32;
  int unsigned VecBytes = 64;
  localparam int unsigned InBase = 32'h1000;
  localparam int unsigned OutBase = 32'h2000;
  localparam int unsigned GoldBase = 32'h3000;
  localparam int unsigned GoldCases = 8;

  int unsigned errors = 0;
  string       outdir;
  int          seed;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // Run the vector generator and stop if it cannot run
  task automatic make_vectors(string what, string file, string options);
    string command;
    int    rc;
    command = $sformatf("python3 dv/model/ref_vectors.py %s --seed %0d --out %s %s", what, seed,
                        file, options);
    $display("tb_model: %s", command);
    rc = $system(command);
    if (rc != 0) begin
      $error("vector generator failed with %0d", rc);
      $fatal(1, "TEST FAILED");
    end
  endtask

  function automatic int open_or_die(string file);
    int fd = $fopen(file, "r");
    if (fd == 0) begin
      $error("cannot read %s", file);
      $fatal(1, "TEST FAILED");
    end
    return fd;
  endfunction

  function automatic vec_t read_vector(gj_ref_thread model, logic [31:0] addr);
    vec_t value = '0;
    for (int unsigned k = 0; k < VecBytes; k++) value[8*k+:8] = model.mem[addr+k];
    return value;
  endfunction

  function automatic logic [31:0] read_word(gj_ref_thread model, logic [31:0] addr);
    return {model.mem[addr+3], model.mem[addr+2], model.mem[addr+1], model.mem[addr]};
  endfunction

  function automatic void pad(gj_program prog, int unsigned bundles);
    repeat (bundles) void'(prog.bundle('{c_nop()}));
  endfunction

  // Gold generator: GINIT, GGEN, GJMP, GGEN per case
  task automatic gold_test();
    gj_program           prog;
    gj_ref_thread        model;
    int                  fd;
    logic         [31:0] cinit [GoldCases];
    logic         [19:0] jump  [GoldCases];
    logic         [63:0] first [GoldCases];
    logic         [63:0] after [GoldCases];
    string               file;

    file = {outdir, "/gold_vectors.txt"};
    make_vectors("gold", file, $sformatf("--cases %0d", GoldCases));
    fd = open_or_die(file);
    for (int unsigned i = 0; i < GoldCases; i++)
      if ($fscanf(fd, "%h %h %h %h", cinit[i], jump[i], first[i], after[i]) != 4) begin
        $error("short gold vector file");
        $fatal(1, "TEST FAILED");
      end
    $fclose(fd);

    prog = new(0);
    for (int unsigned i = 0; i < GoldCases; i++) begin
      prog.load_const(1, cinit[i]);
      prog.load_const(2, 32'(jump[i]));
      prog.load_const(3, GoldBase + 16 * i);
      void'(prog.bundle('{v_alu(ValGinit, 0, 1), m_amov(0, 3)}));
      pad(prog, 3);
      void'(prog.bundle('{v_alu(ValGgen, 0, 0)}));
      void'(prog.bundle('{v_alu(ValGjmp, 0, 2)}));
      pad(prog, 3);
      void'(prog.bundle('{v_alu(ValGgen, 1, 0)}));
      void'(prog.bundle('{m_mem(MemStv, 0, 0, 0, SlotM0), m_mem(MemStv, 1, 0, 4, SlotM1)}));
    end
    void'(prog.bundle('{c_halt()}));

    model = new(Cfg, 0);
    model.load_program(0, prog.words);
    if (model.run(10000) != RunHalted)
      fail($sformatf("gold program ended in state %0d", model.state));
    for (int unsigned i = 0; i < GoldCases; i++) begin
      logic [63:0] got_first;
      logic [63:0] got_after;
      got_first = {read_word(model, GoldBase + 16 * i + 4), read_word(model, GoldBase + 16 * i)};
      got_after = {
        read_word(model, GoldBase + 16 * i + 12), read_word(model, GoldBase + 16 * i + 8)
      };
      if (got_first !== first[i])
        fail(
            $sformatf(
            "gold case %0d c_init %h: first 64 bits %h, py3gpp %h", i, cinit[i], got_first, first[i]
            ));
      if (got_after !== after[i])
        fail($sformatf("gold case %0d jump %0d: %h, py3gpp %h", i, jump[i], got_after, after[i]));
    end
    $display("tb_model: %0d Gold cases compared", GoldCases);
  endtask

  // Vector MAC, readout and permute against NumPy
  task automatic kernel_test();
    gj_program           prog;
    gj_ref_thread        model;
    int                  fd;
    vec_t                inputs  [5];
    vec_t                expected[6];
    logic         [31:0] scalar;
    logic         [ 7:0] shift0;
    logic         [ 7:0] shift1;
    logic         [31:0] rmax;
    logic         [31:0] rargmax;
    string               file;
    byte unsigned        image   [$];

    file = {outdir, "/kernel_vectors.txt"};
    make_vectors("kernel", file, $sformatf("--lanes %0d", Lanes));
    fd = open_or_die(file);
    foreach (inputs[i]) void'($fscanf(fd, "%h", inputs[i]));
    void'($fscanf(fd, "%h %h %h", scalar, shift0, shift1));
    foreach (expected[i]) void'($fscanf(fd, "%h", expected[i]));
    if ($fscanf(fd, "%h %h", rmax, rargmax) != 2) begin
      $error("short kernel vector file");
      $fatal(1, "TEST FAILED");
    end
    $fclose(fd);

    prog = new(0);
    prog.load_const(1, InBase);
    prog.load_const(2, OutBase);
    prog.load_const(5, scalar);
    prog.load_const(8, VecBytes);
    void'(prog.bundle('{m_amov(0, 1, SlotM0), m_amov(1, 2, SlotM1), s_alu(SopAdd, 9, 8, 8)}));
    void'(prog.bundle('{m_mmov(0, 8, SlotM0), m_mmov(1, 8, SlotM1)}));
    for (int unsigned k = 0; k < 5; k += 2) begin
      word_t ops[$];
      ops.push_back(m_post(MemLdvp, k, 0, AmodLinear, SlotM0));
      if (k + 1 < 5) ops.push_back(m_mem(MemLdv, k + 1, 0, VecBytes / 2, SlotM1));
      void'(prog.bundle(ops));
      void'(prog.bundle('{m_aaddi(0, 0, VecBytes / 2 * 2, SlotM0)}));
    end
    pad(prog, 3);
    void'(prog.bundle(
        '{
            v_mac(MacMul, 0, 0, 1, 0, SlotV0),
            v_mac(MacCmul, 1, 0, 1, 0, SlotV1),
            v_alu(ValAdds, 11, 0, 1)
        }
    ));
    void'(prog.bundle(
        '{
            v_mac(MacMac, 0, 2, 3, 0, SlotV0),
            v_mac(MacCmacj, 1, 2, 3, 0, SlotV1),
            v_alu(ValShuf, 12, 2, 3)
        }
    ));
    void'(prog.bundle(
        '{
            v_mac(MacMsus, 0, 0, 5, 0, SlotV0),
            v_mac(MacCmac, 1, 0, 3, 1, SlotV1),
            v_alu(ValSflip, 13, 0, 4)
        }
    ));
    void'(prog.bundle('{v_mac(MacMov, 2, 1, 0, 0, SlotV0), v_alu(ValRmax, 6, 1)}));
    void'(prog.bundle('{v_mac(MacMac, 2, 0, 0, 0, SlotV1), v_alu(ValRargmax, 7, 1)}));
    pad(prog, 2);
    void'(prog.bundle('{v_rd(8, 0, shift0, SlotV0), v_rd(9, 1, shift1, SlotV1)}));
    void'(prog.bundle('{v_rd(10, 2, 0, SlotV0)}));
    pad(prog, 2);
    for (int unsigned k = 8; k < 14; k++)
      void'(prog.bundle('{m_post(MemStvp, k, 1, AmodLinear, SlotM0)}));
    void'(prog.bundle(
        '{m_mem(MemStw, 6, 1, 0, SlotM0), m_mem(MemStw, 7, 1, 1, SlotM1), c_mfcr(10, CrStatus)}
    ));
    void'(prog.bundle('{m_mem(MemStw, 10, 1, 2, SlotM0)}));
    void'(prog.bundle('{c_halt()}));

    model = new(Cfg, 0);
    model.load_program(0, prog.words);
    for (int unsigned i = 0; i < 5; i++)
      for (int unsigned k = 0; k < VecBytes; k++) image.push_back(inputs[i][8*k+:8]);
    model.load_data(InBase, image);
    model.m[1] = VecBytes;
    if (model.run(1000) != RunHalted)
      fail($sformatf("kernel program ended in state %0d", model.state));

    foreach (expected[i]) begin
      vec_t got = read_vector(model, OutBase + VecBytes * i);
      for (int unsigned l = 0; l < Lanes; l++)
      if (got[16*l+:16] !== expected[i][16*l+:16])
        fail($sformatf(
             "kernel result %0d lane %0d: model %h, NumPy %h",
             i,
             l,
             got[16*l+:16],
             expected[i][16*l+:16]
             ));
    end
    if (read_word(model, OutBase + 6 * VecBytes) !== rmax)
      fail($sformatf("VRMAX %h, NumPy %h", read_word(model, OutBase + 6 * VecBytes), rmax));
    if (read_word(model, OutBase + 6 * VecBytes + 4) !== rargmax)
      fail($sformatf("VRARGMAX %h, NumPy %h", read_word(model, OutBase + 6 * VecBytes + 4), rargmax
           ));
    if (read_word(model, OutBase + 6 * VecBytes + 8) !== 32'h1)
      fail("saturating VRD left the sticky flag clear");
    $display("tb_model: %0d kernel results compared over %0d lanes", 8, Lanes);
  endtask

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/dv";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("small")) Cfg = GjSmallCfg;
    Lanes    = Cfg.vec_bits / 16;
    VecBytes = Cfg.vec_bits / 8;
    $display("tb_model: %0d lanes, seed %0d", Lanes, seed);
    void'($system({"mkdir -p ", outdir}));
    gold_test();
    kernel_test();
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
