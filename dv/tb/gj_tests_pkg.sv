// Top-level test cases

package gj_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_gen_pkg::*;

  class gj_test_case;
    string                  name;
    gj_program              progs            [MaxThreads];
    logic            [31:0] data_addr        [         $];
    byte unsigned           data             [         $] [$];
    int unsigned            max_bundles                        = 20000;
    longint unsigned        max_cycles                         = 400000;
    bit                     dma_errors                         = 1'b0;
    bit                     zero_stall                         = 1'b0;
    bit                     expect_replays                     = 1'b0;
    bit                     loaded_reads_only                  = 1'b0;

    function new(string name);
      this.name = name;
    endfunction

    function int unsigned thread_count();
      int unsigned n = 0;
      foreach (progs[t]) if (progs[t] != null) n++;
      return n;
    endfunction

    function void add_data(logic [31:0] addr, byte unsigned bytes[$]);
      data_addr.push_back(addr);
      data.push_back(bytes);
    endfunction

    function void add_random_data(logic [31:0] addr, int unsigned count, int unsigned seed);
      byte unsigned bytes[$];
      logic [31:0] x = 32'h1234_5678 ^ seed;
      for (int unsigned k = 0; k < count; k++) begin
        x = x * 32'd1664525 + 32'd1013904223;
        bytes.push_back(x[31:24]);
      end
      add_data(addr, bytes);
    endfunction
  endclass

  // Common pieces
  function automatic void nops(gj_program prog, int unsigned count);
    repeat (count) void'(prog.bundle('{c_nop()}));
  endfunction

  function automatic void set_areg(gj_program prog, int unsigned areg, logic [31:0] value,
                                   int unsigned scratch = 30);
    prog.load_const(scratch, value);
    void'(prog.bundle('{m_amov(areg, scratch)}));
  endfunction

  // Store R0-R31 at addr, then halt
  function automatic void dump_and_halt(gj_program prog, logic [31:0] addr, bit vectors = 1'b0,
                                        int unsigned vec_bytes = 64);
    prog.load_const(31, addr);
    void'(prog.bundle('{m_amov(7, 31)}));
    for (int unsigned r = 0; r < NumSregs; r += 2)
    void'(prog.bundle(
        '{m_mem(MemStw, r, 7, int'(r), SlotM0), m_mem(MemStw, r + 1, 7, int'(r + 1), SlotM1)}
    ));
    if (vectors) begin
      prog.load_const(31, vec_bytes);
      void'(prog.bundle('{m_aaddi(7, 7, 64), m_mmov(7, 31, SlotM1)}));
      void'(prog.bundle('{m_aaddi(7, 7, 64)}));
      for (int unsigned v = 0; v < NumVregs; v++)
      void'(prog.bundle('{m_post(MemStvp, v, 7, AmodLinear)}));
    end
    void'(prog.bundle('{c_halt()}));
  endfunction

  // Clear every scalar and vector register, since the DUT starts from random state
  function automatic void zero_scalars(gj_program prog);
    for (int unsigned r = 0; r < NumSregs; r += 2)
    void'(prog.bundle('{s_movi(r, 0, SlotS0), s_movi(r + 1, 0, SlotS1)}));
    for (int unsigned v = 0; v < NumVregs; v++) void'(prog.bundle('{v_alu(ValSplat, v, 0)}));
  endfunction

  // Scalar ALU, multiply and compares
  function automatic gj_test_case scalar_case(gj_cfg_t cfg);
    gj_test_case tc = new("scalar_ops");
    gj_program prog = new(0);
    gj_sop_e alu[] = '{
        SopAdd,
        SopSub,
        SopAnd,
        SopOr,
        SopXor,
        SopShl,
        SopShr,
        SopSra,
        SopMin,
        SopMax
    };
    gj_sop_e imm[] = '{SopAddi, SopAndi, SopOri, SopXori, SopShli, SopShri, SopSrai};
    zero_scalars(prog);
    prog.load_const(1, 32'h8765_4321);
    prog.load_const(2, 32'h0000_0013);
    prog.load_const(3, 32'hffff_fff0);
    foreach (alu[i])
    void'(prog.bundle(
        '{s_alu(alu[i], 4 + i, 1, 2, SlotS0), s_alu(alu[i], 14 + i % 4, 3, 1, SlotS1)}
    ));
    foreach (imm[i])
    void'(prog.bundle('{s_alui(imm[i], 4 + i, 1, -77, SlotS0), s_alui(imm[i], 20, 3, 5, SlotS1)}));
    void'(prog.bundle('{s_alu(SopMul, 24, 1, 3, SlotS0), s_alu(SopMulh, 25, 1, 3, SlotS1)}));
    nops(prog, 1);
    void'(prog.bundle('{s_cmp(SopCmplt, 1, 1, 2, SlotS0), s_cmp(SopCmpltu, 2, 1, 2, SlotS1)}));
    void'(prog.bundle(
        '{
            s_cmpi(SopCmpgti, 3, 3, -17, SlotS0),
            s_cmp(SopCmple, 4, 2, 2, SlotS1),
            c_plog(CopPxor, 5, 1, 2)
        }
    ));
    void'(prog.bundle(
        '{guard(s_movi(26, 111), 1), guard(s_movi(27, 222, SlotS1), 2, 1), c_plog(CopPnot, 6, 3)}
    ));
    void'(prog.bundle('{guard(s_movi(28, 333), 5), guard(s_movi(29, 444, SlotS1), 6)}));
    void'(prog.bundle('{c_mfcr(30, CrThreadId)}));
    dump_and_halt(prog, 32'h100);
    tc.progs[0] = prog;
    return tc;
  endfunction

  // Branches, BRL, JR and loops of counts 0 to 3, nested
  function automatic gj_test_case control_case(gj_cfg_t cfg);
    gj_test_case tc = new("control_ops");
    gj_program   prog = new(32'h40);
    int unsigned at;
    int unsigned inner;
    zero_scalars(prog);
    void'(prog.bundle('{s_movi(1, 3), s_movi(2, 0, SlotS1)}));
    at = prog.bundle('{c_br(0)});
    void'(prog.bundle('{s_movi(10, 99)}));
    prog.patch(at, c_br((prog.pc() - at) / 4) | 32'h8000_0000);
    at = prog.bundle('{c_brl(0), s_alui(SopAddi, 11, 11, 1)});
    void'(prog.bundle('{s_alui(SopAddi, 12, 12, 1)}));
    void'(prog.bundle('{c_br(3)}));
    prog.patch(at, c_brl((prog.pc() - at) / 4) | 32'h8000_0000);
    void'(prog.bundle('{s_alui(SopAddi, 13, 13, 5)}));
    void'(prog.bundle('{c_jr(31)}));
    void'(prog.bundle('{s_alui(SopAddi, 14, 14, 1)}));
    for (int unsigned count = 0; count < 4; count++) begin
      void'(prog.bundle('{s_movi(3, count)}));
      at = prog.bundle('{c_loop(0, 3, 0)});
      void'(prog.bundle('{s_alui(SopAddi, 15, 15, 1)}));
      void'(prog.bundle('{s_alui(SopAddi, 16, 16, 2), s_alu(SopAdd, 17, 17, 16, SlotS1)}));
      prog.patch(at, c_loop(0, 3, (prog.pc() - at) / 4) | 32'h8000_0000);
    end
    at = prog.bundle('{c_loopi(0, 3, 0)});
    void'(prog.bundle('{s_alui(SopAddi, 18, 18, 1)}));
    inner = prog.bundle('{c_loopi(1, 2, 0)});
    void'(prog.bundle('{s_alui(SopAddi, 19, 19, 1)}));
    prog.patch(inner, c_loopi(1, 2, (prog.pc() - inner) / 4) | 32'h8000_0000);
    void'(prog.bundle('{s_alui(SopAddi, 20, 20, 1)}));
    prog.patch(at, c_loopi(0, 3, (prog.pc() - at) / 4) | 32'h8000_0000);
    void'(prog.bundle('{c_mfcr(21, CrLoopBase + 2)}));
    dump_and_halt(prog, 32'h200);
    tc.progs[0] = prog;
    return tc;
  endfunction

  // Loads, stores and post-update modes, unaligned vectors and a wrap over the top
  function automatic gj_test_case memory_case(gj_cfg_t cfg);
    gj_test_case tc = new("memory_ops");
    gj_program   prog = new(0);
    int unsigned top = cfg.dmem_bytes;
    int unsigned vb = cfg.vec_bits / 8;
    zero_scalars(prog);
    tc.add_random_data(32'h0f00, 256, 14);
    tc.add_random_data(32'h1000, 2048, 11);
    tc.add_random_data(top - 256, 256, 12);
    tc.add_random_data(0, 256, 13);
    set_areg(prog, 0, 32'h1000);
    set_areg(prog, 1, top - 2);
    set_areg(prog, 2, 32'h1400);
    prog.load_const(5, {16'd16, 16'd12});
    prog.load_const(6, {16'd0, 16'd8});
    prog.load_const(7, {16'd0, 16'hfffc});
    void'(prog.bundle('{m_mmov(4, 5, SlotM0), m_mmov(5, 6, SlotM1)}));
    void'(prog.bundle('{m_mmov(6, 7, SlotM0), m_amov(4, 0, SlotM1)}));
    void'(prog.bundle('{m_aaddi(5, 0, 0, SlotM0), m_aaddi(6, 2, 64, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdv, 0, 0, 3, SlotM0), m_mem(MemLdv, 1, 1, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdw, 1, 0, 5, SlotM0), m_mem(MemLdh, 2, 0, 7, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdhu, 3, 0, 9, SlotM0), m_mem(MemLdb, 4, 0, -3, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdbu, 8, 0, 33, SlotM0)}));
    for (int unsigned i = 0; i < 6; i++) begin
      void'(prog.bundle(
          '{
              m_post(MemLdwp, 9 + i, 4, AmodCircular, SlotM0),
              m_post(MemLdhp, 15 + i, 5, AmodBitrev, SlotM1)
          }
      ));
    end
    void'(prog.bundle(
        '{m_post(MemStwp, 1, 6, AmodLinear, SlotM0), m_mem(MemStb, 4, 2, 1, SlotM1)}
    ));
    nops(prog, 2);
    void'(prog.bundle('{m_mem(MemStv, 0, 2, 7, SlotM0), m_mem(MemSth, 2, 2, 40, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 1, 1, -5, SlotM0)}));
    void'(prog.bundle('{m_mem(MemLdv, 2, 2, 7, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdv, 3, 1, -5, SlotM0), m_mem(MemLdw, 21, 2, 20, SlotM1)}));
    nops(prog, 3);
    void'(prog.bundle('{m_amov(7, 0), s_movi(22, vb)}));
    dump_and_halt(prog, 32'h3000, 1'b1, vb);
    tc.progs[0] = prog;
    return tc;
  endfunction

  // Random legal schedules on one to four threads
  function automatic gj_test_case random_case(string name, gj_cfg_t cfg, int unsigned seed,
                                              int unsigned threads, bit single_mem,
                                              int unsigned bundles);
    gj_test_case tc = new($sformatf("%s_s%0d", name, seed));
    for (int unsigned t = 0; t < threads && t < cfg.threads; t++) begin
      gj_gen        gen = new(cfg, seed, t);
      byte unsigned bytes                   [$];
      gen.body_bundles = bundles;
      gen.dual_mem = !single_mem;
      if (single_mem) begin
        gen.branch_pct = 0;
        gen.loop_pct   = 0;
      end
      tc.progs[t] = gen.build();
      gen.data_image(bytes);
      tc.add_data(gen.data_base, bytes);
    end
    tc.zero_stall = single_mem && threads == 1;
    return tc;
  endfunction

  // A 3-cycle readout and a 1-cycle move to one vector register at distances 1 to 4
  function automatic gj_test_case mac_move_case(gj_cfg_t cfg);
    gj_test_case tc = new("dr8_mac_move_waw");
    gj_program   prog = new(0);
    zero_scalars(prog);
    set_areg(prog, 0, 32'h1000);
    prog.load_const(1, 32'h0000_1234);
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    void'(prog.bundle('{v_mac(MacMov, 0, 1, 0)}));
    nops(prog, 2);
    for (int unsigned distance = 1; distance <= 4; distance++) begin
      void'(prog.bundle('{v_rd(2, 0, 0), s_alui(SopAddi, 1, 1, 1)}));
      nops(prog, distance - 1);
      void'(prog.bundle('{v_alu(ValSplat, 2, 1)}));
      nops(prog, 1);
      void'(prog.bundle('{m_mem(MemStv, 2, 0, int'(distance * cfg.vec_bits / 16))}));
    end
    void'(prog.bundle('{c_nop()}));
    dump_and_halt(prog, 32'h2000);
    tc.progs[0] = prog;
    return tc;
  endfunction

  // A compare that guards the next bundle, alone, with no stalls
  function automatic gj_test_case compare_guard_case(gj_cfg_t cfg);
    gj_test_case tc = new("dr3_compare_guard");
    gj_program   prog = new(0);
    zero_scalars(prog);
    for (int unsigned i = 0; i < 16; i++) begin
      void'(prog.bundle('{s_cmpi(SopCmplti, 1, 2, 8, SlotS0), s_alui(SopAddi, 2, 2, 1, SlotS1)}));
      void'(prog.bundle(
          '{guard(s_alui(SopAddi, 3, 3, 1), 1), guard(s_alui(SopAddi, 4, 4, 1, SlotS1), 1, 1)}
      ));
    end
    dump_and_halt(prog, 32'h100);
    tc.progs[0]   = prog;
    tc.zero_stall = 1'b1;
    return tc;
  endfunction

  // Another thread that keeps one bank busy with loads
  // It reads the lines eight below and eight above addr, which share its bank but none of its
  // bytes. Order across threads is free, so a load of bytes that the thread under test
  // stores could not be compared with the model.
  function automatic gj_program hammer(int unsigned thread, logic [31:0] addr, int unsigned rounds,
                                       int unsigned vb);
    gj_program   prog = new(thread * 32'h4000);
    int unsigned at;
    set_areg(prog, 0, addr - 8 * vb);
    set_areg(prog, 1, addr + 8 * vb);
    prog.load_const(2, rounds);

    // Loop over three loads a round
    at = prog.bundle('{c_loop(0, 2, 0)});
    void'(prog.bundle('{m_mem(MemLdv, 0, 0, 0, SlotM0), m_mem(MemLdv, 1, 1, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdv, 2, 1, 0, SlotM0)}));
    prog.patch(at, c_loop(0, 2, (prog.pc() - at) / 4) | 32'h8000_0000);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Dump and halt thread 0, with thread 1 hammering its line so that its accesses replay
  function automatic void hammered_case(gj_test_case tc, gj_cfg_t cfg, gj_program prog,
                                        logic [31:0] line);
    int unsigned vb = cfg.vec_bits / 8;
    dump_and_halt(prog, 32'h4000, 1'b1, vb);
    tc.expect_replays = cfg.threads > 1;
    tc.progs[0] = prog;
    if (cfg.threads > 1) tc.progs[1] = hammer(1, line, 64, vb);
  endfunction

  // M0 and M1 order with M0's first line lost, both slot orders
  function automatic gj_test_case slot_order_case(gj_cfg_t cfg);
    gj_test_case tc = new("dr1_slot_order");
    gj_program prog = new(0);
    int unsigned vb = cfg.vec_bits / 8;
    logic [31:0] line = 32'h8 * vb;
    zero_scalars(prog);
    tc.add_random_data(0, 32 * vb, 21);
    set_areg(prog, 0, line + 6);
    set_areg(prog, 1, line + vb);
    for (int unsigned i = 0; i < 8; i++) begin
      void'(prog.bundle(
          '{
              v_alu(ValSplat, 4 + i, i),
              m_mem(MemLdv, i, 0, 0, SlotM0),
              m_mem(MemStv, 3, 1, int'(i), SlotM1)
          }
      ));
      void'(prog.bundle('{m_mem(MemStv, 12, 0, int'(i), SlotM0), m_mem(MemLdv, 13, 1, 0, SlotM1)}));
      nops(prog, 3);
      void'(prog.bundle('{m_mem(MemStv, 13, 1, 64 + int'(i) * 2, SlotM0)}));
    end
    void'(prog.bundle('{c_nop()}));
    hammered_case(tc, cfg, prog, line);
    return tc;
  endfunction

  // A load that loses, with a consumer and a 1-cycle writer at exactly latency 4, then a multiply consumer too early
  function automatic gj_test_case lost_load_case(gj_cfg_t cfg);
    gj_test_case tc = new("dr2_lost_load");
    gj_program prog = new(0);
    int unsigned vb = cfg.vec_bits / 8;
    logic [31:0] line = 32'h10 * vb;
    zero_scalars(prog);
    tc.add_random_data(0, 32 * vb, 22);
    set_areg(prog, 0, line);
    for (int unsigned i = 0; i < 8; i++) begin
      void'(prog.bundle(
          '{m_mem(MemLdv, 1, 0, int'(i), SlotM0), m_mem(MemLdw, 5, 0, int'(i), SlotM1)}
      ));
      nops(prog, 3);
      void'(prog.bundle(
          '{v_alu(ValAdd, 2 + i, 1, 1), s_alu(SopAdd, 6 + i, 5, 5), v_mac(MacMov, i % 8, 1, 0)}
      ));
      void'(prog.bundle('{s_alu(SopMul, 20, 6, 6), v_alu(ValSplat, 1, 5)}));
      void'(prog.bundle('{s_alu(SopAdd, 21, 20, 20)}));
    end
    void'(prog.bundle('{m_amov(6, 0)}));
    hammered_case(tc, cfg, prog, line);
    return tc;
  endfunction

  // A replayed store followed by a same-thread load of the same line
  function automatic gj_test_case replay_store_load_case(gj_cfg_t cfg);
    gj_test_case tc = new("cc_replay_store_load");
    gj_program prog = new(0);
    int unsigned vb = cfg.vec_bits / 8;
    logic [31:0] line = 32'h18 * vb;
    zero_scalars(prog);
    tc.add_random_data(0, 40 * vb, 23);
    set_areg(prog, 0, line);
    for (int unsigned i = 0; i < 8; i++) begin
      void'(prog.bundle('{s_movi(1, 100 + i), v_alu(ValAdd, i, i, i)}));
      void'(prog.bundle('{m_mem(MemStw, 1, 0, int'(i))}));
      void'(prog.bundle('{m_mem(MemLdw, 10 + i, 0, int'(i)), m_mem(MemLdv, i, 0, 0, SlotM1)}));
      void'(prog.bundle('{m_mem(MemStv, i, 0, int'(vb / 2 * (i % 2)), SlotM1)}));
    end
    nops(prog, 3);
    hammered_case(tc, cfg, prog, line);
    return tc;
  endfunction

  // One thread fills its replay entries with two memory operations a bundle while others run
  function automatic gj_test_case replay_fill_case(gj_cfg_t cfg, int unsigned seed);
    gj_test_case tc = new("dr7_replay_fill");
    gj_program   prog = new(0);
    int unsigned vb = cfg.vec_bits / 8;
    zero_scalars(prog);
    tc.add_random_data(0, 64 * vb, 24);
    set_areg(prog, 0, 0);
    set_areg(prog, 1, 8 * vb);
    for (int unsigned i = 0; i < 40; i++)
    void'(prog.bundle(
        '{
            m_mem(MemLdv, i % 16, 0, int'((i % 4) * vb / 2), SlotM0),
            m_mem(MemStv, (i + 5) % 16, 1, int'((i % 3) * vb / 2), SlotM1)
        }
    ));
    nops(prog, 3);
    dump_and_halt(prog, 32'h8000, 1'b1, vb);
    tc.expect_replays = cfg.threads > 1;
    tc.progs[0] = prog;
    for (int unsigned t = 1; t < cfg.threads; t++) begin
      gj_gen        gen = new(cfg, seed, t);
      byte unsigned bytes                   [$];
      gen.body_bundles = 60;
      tc.progs[t] = gen.build();
      gen.data_image(bytes);
      tc.add_data(gen.data_base, bytes);
    end
    return tc;
  endfunction

  // An unaligned vector load and store across the top of memory
  function automatic gj_test_case wrap_case(gj_cfg_t cfg);
    gj_test_case tc = new("cc_wrap_top");
    gj_program   prog = new(0);
    int unsigned vb = cfg.vec_bits / 8;
    zero_scalars(prog);
    tc.add_random_data(cfg.dmem_bytes - 4 * vb, 4 * vb, 25);
    tc.add_random_data(0, 4 * vb, 26);
    set_areg(prog, 0, cfg.dmem_bytes - 6);
    set_areg(prog, 1, cfg.dmem_bytes - vb / 2);
    void'(prog.bundle('{m_mem(MemLdv, 0, 0, 0, SlotM0), m_mem(MemLdv, 1, 1, 0, SlotM1)}));
    nops(prog, 3);
    void'(prog.bundle('{v_alu(ValXor, 2, 0, 1)}));
    void'(prog.bundle('{m_mem(MemStv, 2, 1, -1, SlotM0)}));
    void'(prog.bundle('{m_mem(MemLdv, 3, 0, 1, SlotM1)}));
    nops(prog, 3);
    dump_and_halt(prog, 32'h1000, 1'b1, vb);
    tc.progs[0] = prog;
    return tc;
  endfunction

  // Gold generator with GINIT, GGEN and GJMP
  function automatic gj_test_case gold_case(gj_cfg_t cfg);
    gj_test_case tc = new("gold_ops");
    gj_program   prog = new(0);
    zero_scalars(prog);
    prog.load_const(1, 32'h1d2c_3b4a);
    prog.load_const(2, 1234);
    void'(prog.bundle('{v_alu(ValGinit, 0, 1)}));
    nops(prog, 3);
    void'(prog.bundle('{v_alu(ValGgen, 0, 0)}));
    void'(prog.bundle('{v_alu(ValGgen, 1, 0)}));
    void'(prog.bundle('{v_alu(ValSflip, 5, 1, 0)}));
    void'(prog.bundle('{v_alu(ValGjmp, 0, 2)}));
    nops(prog, 3);
    void'(prog.bundle('{v_alu(ValGgen, 2, 0)}));
    void'(prog.bundle('{c_mfcr(3, CrGoldX1)}));
    void'(prog.bundle('{c_mfcr(4, CrGoldX2)}));
    nops(prog, 2);
    void'(prog.bundle('{c_mfcr(5, CrGoldX1), s_alui(SopAddi, 6, 4, 0)}));
    dump_and_halt(prog, 32'h100, 1'b1, cfg.vec_bits / 8);
    tc.progs[0] = prog;
    return tc;
  endfunction

  // Test by name
  // Taken branch inside a loop body, on every other iteration
  function automatic gj_test_case branch_loop_case(gj_cfg_t cfg);
    gj_test_case tc = new("sr2_branch_in_loop");
    gj_program   prog = new(0);
    int unsigned at;
    int unsigned br;
    zero_scalars(prog);
    void'(prog.bundle('{s_movi(3, 6)}));
    at = prog.bundle('{c_loop(0, 3, 0)});
    void'(prog.bundle('{s_alui(SopAddi, 15, 15, 1)}));
    void'(prog.bundle('{s_alui(SopAndi, 4, 15, 1)}));
    void'(prog.bundle('{s_cmpi(SopCmpeqi, 1, 4, 1)}));
    br = prog.bundle('{guard(c_br(0), 1)});
    void'(prog.bundle('{s_alui(SopAddi, 16, 16, 1)}));
    prog.patch(br, guard(c_br((prog.pc() - br) / 4), 1) | 32'h8000_0000);
    void'(prog.bundle('{s_alui(SopAddi, 17, 17, 1)}));
    prog.patch(at, c_loop(0, 3, (prog.pc() - at) / 4) | 32'h8000_0000);
    void'(prog.bundle('{c_mfcr(21, CrLoopBase + 2)}));
    dump_and_halt(prog, 32'h200);
    tc.progs[0] = prog;
    return tc;
  endfunction

  function automatic gj_test_case build_case(string name, gj_cfg_t cfg, int unsigned seed);
    gj_test_case tc = select_case(name, cfg, seed);
    if (tc != null) tc.loaded_reads_only = 1'b1;
    return tc;
  endfunction

  function automatic gj_test_case select_case(string name, gj_cfg_t cfg, int unsigned seed);
    case (name)
      "scalar_ops": return scalar_case(cfg);
      "control_ops": return control_case(cfg);
      "sr2_branch_in_loop": return branch_loop_case(cfg);
      "memory_ops": return memory_case(cfg);
      "gold_ops": return gold_case(cfg);
      "dr1_slot_order": return slot_order_case(cfg);
      "dr2_lost_load": return lost_load_case(cfg);
      "dr3_compare_guard": return compare_guard_case(cfg);
      "dr7_replay_fill": return replay_fill_case(cfg, seed);
      "dr8_mac_move_waw": return mac_move_case(cfg);
      "cc_replay_store_load": return replay_store_load_case(cfg);
      "cc_wrap_top": return wrap_case(cfg);
      "random_alone": return random_case(name, cfg, seed, 1, 1'b1, 200);
      "random_t1": return random_case(name, cfg, seed, 1, 1'b0, 200);
      "random_t2": return random_case(name, cfg, seed, 2, 1'b0, 200);
      "random_t4": return random_case(name, cfg, seed, 4, 1'b0, 200);
      "random_long": return random_case(name, cfg, seed, 4, 1'b0, 1000);
      default: return null;
    endcase
  endfunction

  localparam string CaseNames[17] = '{
      "sr2_branch_in_loop",
      "scalar_ops",
      "control_ops",
      "memory_ops",
      "gold_ops",
      "dr1_slot_order",
      "dr2_lost_load",
      "dr3_compare_guard",
      "dr7_replay_fill",
      "dr8_mac_move_waw",
      "cc_replay_store_load",
      "cc_wrap_top",
      "random_alone",
      "random_t1",
      "random_t2",
      "random_t4",
      "random_long"
  };

endpackage
