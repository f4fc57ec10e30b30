// Kernel programs and target cases

package gj_kernels_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;

  localparam int unsigned CodeWindow = 32'h4000;
  localparam int unsigned DataWindow = 32'h1_0000;
  localparam int unsigned VecBytes = 64;
  localparam int unsigned ReadoutShift = 15;

  // Layout offsets shared with dv/model/kernels.py
  localparam int unsigned FirTable = 36;
  localparam int unsigned FirX = 32'h1000;
  localparam int unsigned FirOut = 32'h8000;
  localparam int unsigned EqOut = 32'h9000;
  localparam int unsigned GoldOut = 32'h8000;
  localparam int unsigned FftQuarter = 32'h900;
  localparam int unsigned FftW12 = 32'h6000;
  localparam int unsigned FftW3 = 32'h7800;
  localparam int unsigned FftOut = 32'h9000;

  // Data sizes of one pass
  localparam int unsigned FirBlocks = 16;
  localparam int unsigned EqBlocks = 16;
  localparam int unsigned GoldSteps = 64;
  localparam int unsigned FftGroups = 16;

  typedef enum int {
    KernFir,
    KernEq,
    KernGold,
    KernFft
  } gj_kernel_e;

  localparam string KernelNames[4] = '{"fir", "equalizer", "gold", "butterfly"};

  // Scalar registers of every kernel
  localparam int unsigned RegZero = 0;
  localparam int unsigned RegRepeats = 20;
  localparam int unsigned RegCount = 21;
  localparam int unsigned RegScratch = 30;

  // A case with expected output regions and an optional measurement window
  class gj_kernel_case extends gj_test_case;
    logic            [31:0] expect_addr  [         $];
    byte unsigned           expect_data  [         $] [$];
    int unsigned            warmup                         = 0;
    int unsigned            window                         = 0;
    longint unsigned        window_cycles                  = 0;
    longint unsigned        window_ops   [MaxThreads];
    bit                     window_ok                      = 1'b0;
    int unsigned            min_bundles  [MaxThreads];
    bit                     start_dma                      = 1'b0;
    logic            [31:0] dma_local                      = '0;
    int unsigned            dma_row_bytes                  = 0;
    int unsigned            dma_local_stride               = 0;
    logic            [31:0] dma_status_end                 = '0;

    function new(string name);
      super.new(name);
      foreach (window_ops[t]) window_ops[t] = 0;
      foreach (min_bundles[t]) min_bundles[t] = 0;
    endfunction

    function real ops_per_cycle();
      longint unsigned total = 0;
      foreach (window_ops[t]) total += window_ops[t];
      return window_cycles == 0 ? 0.0 : real'(total) / real'(window_cycles);
    endfunction
  endclass

  // Common program pieces
  function automatic void set_const(gj_program prog, int unsigned rd, logic [31:0] value);
    if ($signed(value) >= -4096 && $signed(value) < 4096)
      void'(prog.bundle('{s_movi(rd, int'(value))}));
    else prog.load_const(rd, value);
  endfunction

  function automatic void set_modifier(gj_program prog, int unsigned index,
                                       logic [15:0] length_words, logic [15:0] increment);
    prog.load_const(RegScratch, {length_words, increment});
    void'(prog.bundle('{m_mmov(index, RegScratch)}));
  endfunction

  function automatic void set_address(gj_program prog, int unsigned index, logic [31:0] value);
    set_const(prog, RegScratch, value);
    void'(prog.bundle('{m_amov(index, RegScratch)}));
  endfunction

  function automatic void clear_vectors(gj_program prog, int unsigned first, int unsigned count);
    for (int unsigned v = first; v < first + count; v++)
    void'(prog.bundle('{v_alu(ValSplat, v, RegZero)}));
  endfunction

  function automatic void clear_accumulators(gj_program prog);
    for (int unsigned acc = 0; acc < NumAccs; acc += 2)
    void'(prog.bundle(
        '{v_mac(MacClr, acc, 0, 0, 0, SlotV0), v_mac(MacClr, acc + 1, 0, 0, 0, SlotV1)}
    ));
  endfunction

  function automatic word_t load_next(int unsigned vd, int unsigned areg, gj_slot_e slot = SlotM0);
    return m_post(MemLdvp, vd, areg, AmodLinear, slot);
  endfunction

  function automatic word_t store_next(int unsigned vs, int unsigned areg, gj_slot_e slot = SlotM1);
    return m_post(MemStvp, vs, areg, AmodLinear, slot);
  endfunction

  // Open a loop level, returning the set-up bundle's PC for close_loop
  function automatic int unsigned open_loop(gj_program prog, int unsigned level,
                                            int unsigned count_reg);
    return prog.bundle('{c_loop(level, count_reg, 0)});
  endfunction

  function automatic void close_loop(gj_program prog, int unsigned at, int unsigned level,
                                     int unsigned count_reg);
    word_t w = prog.words[(at-prog.base)/4];
    word_t patched = c_loop(level, count_reg, (prog.pc() - at) / 4);
    patched[31] = w[31];
    prog.patch(at, patched);
  endfunction

  function automatic void prologue(gj_program prog, int unsigned repeats);
    void'(prog.bundle('{s_movi(RegZero, 0)}));
    set_const(prog, RegRepeats, repeats);
  endfunction

  // 32-tap complex FIR, two blocks of 16 outputs per pass of the block loop
  function automatic gj_program fir_program(int unsigned thread, int unsigned blocks,
                                            int unsigned repeats);
    gj_program prog = new(thread * CodeWindow);
    logic [31:0] base = thread * DataWindow;
    int unsigned rep_at;
    int unsigned block_at;
    int unsigned tap_at;

    // Set up pointers, modifiers and cleared state
    prologue(prog, repeats);
    set_const(prog, RegCount, blocks / 2);
    set_const(prog, 1, base + FirX);
    set_const(prog, 2, base);
    set_const(prog, 3, base + FirOut - 2 * VecBytes);
    set_modifier(prog, 0, 0, 4);
    set_modifier(prog, 1, FirTable * VecBytes / 4, VecBytes);
    set_modifier(prog, 2, 0, VecBytes);
    clear_accumulators(prog);
    clear_vectors(prog, 8, 2);

    // Repeat the whole pass
    rep_at = open_loop(prog, 0, RegRepeats);
    void'(prog.bundle('{m_amov(0, 1, SlotM0), m_amov(1, 2, SlotM1)}));
    void'(prog.bundle('{m_amov(2, 3, SlotM0)}));
    block_at = open_loop(prog, 1, RegCount);
    for (int unsigned half = 0; half < 2; half++) begin
      int unsigned acc_re = 2 * half;
      int unsigned acc_im = 2 * half + 1;
      int unsigned prev_re = 2 * (1 - half);
      int unsigned prev_im = prev_re + 1;

      // Load the first four taps, read out the block before
      void'(prog.bundle(
          '{
              v_mac(MacClr, acc_re, 0, 0, 0, SlotV0),
              v_mac(MacClr, acc_im, 0, 0, 0, SlotV1),
              load_next(0, 0, SlotM0),
              m_post(MemLdvp, 4, 1, AmodCircular, SlotM1)
          }
      ));
      void'(prog.bundle(
          '{
              v_alu(ValOr, 10, 8, 9),
              load_next(1, 0, SlotM0),
              m_post(MemLdvp, 5, 1, AmodCircular, SlotM1)
          }
      ));
      void'(prog.bundle(
          '{
              v_rd(8, prev_re, ReadoutShift, SlotV0),
              v_rd(9, prev_im, ReadoutShift, SlotV1),
              load_next(2, 0, SlotM0),
              m_post(MemLdvp, 6, 1, AmodCircular, SlotM1)
          }
      ));

      // Taps four at a time, each load used four bundles later
      tap_at = prog.bundle('{c_loopi(2, 8, 0), load_next(3, 0, SlotM0),
                             m_post(MemLdvp, 7, 1, AmodCircular, SlotM1)});
      for (int unsigned j = 0; j < 4; j++)
      void'(prog.bundle(
          '{
              v_mac(MacCmac, acc_re, j, 4 + j, 0, SlotV0),
              v_mac(MacCmac, acc_im, j, 4 + j, 1, SlotV1),
              load_next(j, 0, SlotM0),
              m_post(MemLdvp, 4 + j, 1, AmodCircular, SlotM1)
          }
      ));
      prog.patch(tap_at, c_loopi(2, 8, (prog.pc() - tap_at) / 4));

      // Step back to the next block, store the block two before
      void'(prog.bundle('{m_aaddi(0, 0, -80, SlotM0), store_next(10, 2, SlotM1)}));
    end
    close_loop(prog, block_at, 1, RegCount);

    // Drain the last two blocks
    void'(prog.bundle('{v_alu(ValOr, 10, 8, 9)}));
    void'(prog.bundle(
        '{
            store_next(10, 2, SlotM1),
            v_rd(8, 2, ReadoutShift, SlotV0),
            v_rd(9, 3, ReadoutShift, SlotV1)
        }
    ));
    void'(prog.bundle('{c_nop()}));
    void'(prog.bundle('{c_nop()}));
    void'(prog.bundle('{v_alu(ValOr, 10, 8, 9)}));
    void'(prog.bundle('{store_next(10, 2, SlotM1)}));
    close_loop(prog, rep_at, 0, RegRepeats);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // 4x4 complex matrix times vector per subcarrier, one block of 16 per 20 bundles
  function automatic gj_program eq_program(int unsigned thread, int unsigned blocks,
                                           int unsigned repeats);
    gj_program prog = new(thread * CodeWindow);
    logic [31:0] base = thread * DataWindow;
    int unsigned rep_at;
    int unsigned block_at;

    // Set up pointers, modifiers and cleared state
    prologue(prog, repeats);
    set_const(prog, RegCount, blocks);
    set_const(prog, 1, base);
    set_const(prog, 2, base + EqOut - 4 * VecBytes);
    set_modifier(prog, 0, 0, VecBytes);
    set_modifier(prog, 1, 0, VecBytes);
    clear_accumulators(prog);
    clear_vectors(prog, 8, 8);

    // Repeat the whole pass
    rep_at = open_loop(prog, 0, RegRepeats);
    void'(prog.bundle('{m_amov(0, 1, SlotM0), m_amov(1, 2, SlotM1)}));
    for (int unsigned k = 0; k < 4; k++) void'(prog.bundle('{load_next(k, 0)}));
    for (int unsigned k = 0; k < 4; k++) void'(prog.bundle('{load_next(4 + k, 0)}));

    // Rows on V0 and V1 halves, readout, merge, store the block before
    block_at = open_loop(prog, 1, RegCount);
    for (int unsigned m = 0; m < 20; m++) begin
      word_t ops[$];
      if (m < 16) begin
        int unsigned row = m / 4;
        int unsigned col = m % 4;
        gj_macop_e   opc = (col == 0) ? MacCmul : MacCmac;
        ops.push_back(v_mac(opc, 2 * row, 4 + m % 4, col, 0, SlotV0));
        ops.push_back(v_mac(opc, 2 * row + 1, 4 + m % 4, col, 1, SlotV1));
      end else begin
        ops.push_back(v_rd(8 + m - 16, 2 * (m - 16), ReadoutShift, SlotV0));
        ops.push_back(v_rd(12 + m - 16, 2 * (m - 16) + 1, ReadoutShift, SlotV1));
      end
      if (m == 19) ops.push_back(v_alu(ValOr, 8, 8, 12));
      if (m < 3) ops.push_back(v_alu(ValOr, 9 + m, 9 + m, 13 + m));
      ops.push_back(load_next((m >= 12 && m < 16) ? m - 12 : 4 + m % 4, 0, SlotM0));
      if (m < 4) ops.push_back(store_next(8 + m, 1, SlotM1));
      void'(prog.bundle(ops));
    end
    close_loop(prog, block_at, 1, RegCount);

    // Store the last block
    for (int unsigned m = 0; m < 4; m++) begin
      word_t ops[$];
      if (m < 3) ops.push_back(v_alu(ValOr, 9 + m, 9 + m, 13 + m));
      ops.push_back(store_next(8 + m, 1, SlotM1));
      void'(prog.bundle(ops));
    end
    close_loop(prog, rep_at, 0, RegRepeats);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Gold descrambling, 64 soft bits per four bundles
  function automatic gj_program gold_program(int unsigned thread, int unsigned steps,
                                             int unsigned repeats, logic [31:0] cinit);
    gj_program prog = new(thread * CodeWindow);
    logic [31:0] base = thread * DataWindow;
    int unsigned rep_at;
    int unsigned step_at;

    // Set up pointers, modifiers and the seed
    prologue(prog, repeats);
    set_const(prog, RegCount, steps);
    set_const(prog, 1, base);
    set_const(prog, 2, base + GoldOut - VecBytes);
    set_const(prog, 4, cinit);
    set_modifier(prog, 0, 0, VecBytes);
    set_modifier(prog, 1, 0, VecBytes);
    clear_vectors(prog, 5, 1);

    // Repeat from the initial state
    rep_at = open_loop(prog, 0, RegRepeats);
    void'(prog.bundle('{v_alu(ValGinit, 0, 4), m_amov(0, 1, SlotM0), m_amov(1, 2, SlotM1)}));
    void'(prog.bundle('{load_next(2, 0)}));
    void'(prog.bundle('{load_next(3, 0)}));

    // Bits 31:0 flip the first vector, bits 63:32 rotated down flip the second
    step_at = open_loop(prog, 1, RegCount);
    void'(prog.bundle('{v_alu(ValGgen, 0, 0), store_next(5, 1)}));
    void'(prog.bundle('{v_alui(ValRot, 1, 0, 2)}));
    void'(prog.bundle('{v_alu(ValSflip, 4, 2, 0), load_next(2, 0)}));
    void'(prog.bundle('{v_alu(ValSflip, 5, 3, 1), load_next(3, 0), store_next(4, 1)}));
    close_loop(prog, step_at, 1, RegCount);
    void'(prog.bundle('{store_next(5, 1)}));
    close_loop(prog, rep_at, 0, RegRepeats);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Radix-4 butterflies with twiddles, software pipelined over three groups in 13 bundles
  function automatic gj_program fft_program(int unsigned thread, int unsigned groups,
                                            int unsigned repeats);
    gj_program prog = new(thread * CodeWindow);
    logic [31:0] base = thread * DataWindow;
    int unsigned rep_at;
    int unsigned group_at;

    // Set up pointers, modifiers and cleared state
    prologue(prog, repeats);
    set_const(prog, RegCount, groups + 2);
    for (int unsigned q = 0; q < 4; q++) set_const(prog, 1 + q, base + q * FftQuarter);
    set_const(prog, 5, base + FftW12);
    set_const(prog, 6, base + FftW3);
    set_const(prog, 7, base + FftOut - 8 * VecBytes + 3 * VecBytes);
    for (int unsigned k = 0; k < 6; k++) set_modifier(prog, k, 0, VecBytes);
    set_modifier(prog, 6, 0, 4 * VecBytes);
    clear_accumulators(prog);
    clear_vectors(prog, 0, NumVregs);

    // Repeat the whole pass
    rep_at = open_loop(prog, 0, RegRepeats);
    void'(prog.bundle('{m_amov(0, 1, SlotM0), m_amov(1, 2, SlotM1)}));
    void'(prog.bundle('{m_amov(2, 3, SlotM0), m_amov(3, 4, SlotM1)}));
    void'(prog.bundle('{m_amov(4, 5, SlotM0), m_amov(5, 6, SlotM1)}));
    void'(prog.bundle('{m_amov(6, 7, SlotM0)}));

    // One bundle per residue of the 13-bundle schedule
    group_at = open_loop(prog, 1, RegCount);
    void'(prog.bundle(
        '{
            load_next(0, 1, SlotM0),
            load_next(1, 3, SlotM1),
            v_alu(ValAdd, 10, 2, 0),
            v_rd(8, 2, ReadoutShift, SlotV0),
            v_rd(7, 3, ReadoutShift, SlotV1)
        }
    ));
    void'(prog.bundle(
        '{
            load_next(2, 0, SlotM0),
            load_next(3, 2, SlotM1),
            v_alu(ValOr, 13, 11, 12),
            v_mac(MacCmul, 4, 3, 6, 0, SlotV0),
            v_mac(MacCmul, 5, 3, 6, 1, SlotV1)
        }
    ));
    void'(prog.bundle('{load_next(4, 4, SlotM0), load_next(5, 5, SlotM1), v_alu(ValOr, 9, 9, 4)}));
    void'(prog.bundle(
        '{load_next(6, 4, SlotM0), m_mem(MemStv, 9, 6, 64, SlotM1), v_alu(ValOr, 8, 8, 7)}
    ));
    void'(prog.bundle(
        '{
            m_mem(MemStv, 10, 6, 32, SlotM0),
            m_mem(MemStv, 8, 6, 96, SlotM1),
            v_alu(ValSub, 7, 0, 1),
            v_rd(11, 4, ReadoutShift, SlotV0),
            v_rd(12, 5, ReadoutShift, SlotV1)
        }
    ));
    void'(prog.bundle('{store_next(13, 6, SlotM0), v_alu(ValSwap, 7, 7)}));
    void'(prog.bundle('{v_alu(ValSub, 8, 2, 3)}));
    void'(prog.bundle('{v_alu(ValConj, 7, 7)}));
    void'(prog.bundle('{v_alu(ValAdd, 9, 8, 7)}));
    void'(prog.bundle(
        '{
            v_alu(ValSub, 4, 8, 7),
            v_mac(MacCmul, 0, 9, 4, 0, SlotV0),
            v_mac(MacCmul, 1, 9, 4, 1, SlotV1)
        }
    ));
    void'(prog.bundle(
        '{
            v_alu(ValAdd, 2, 2, 3),
            v_mac(MacCmul, 2, 4, 5, 0, SlotV0),
            v_mac(MacCmul, 3, 4, 5, 1, SlotV1)
        }
    ));
    void'(prog.bundle('{v_alu(ValAdd, 0, 0, 1)}));
    void'(prog.bundle(
        '{
            v_alu(ValSub, 3, 2, 0),
            v_rd(9, 0, ReadoutShift, SlotV0),
            v_rd(4, 1, ReadoutShift, SlotV1)
        }
    ));
    close_loop(prog, group_at, 1, RegCount);

    // Nested loops must not end on one bundle
    void'(prog.bundle('{c_nop()}));
    close_loop(prog, rep_at, 0, RegRepeats);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Run the reference generator and read its image into the case
  function automatic bit load_image(gj_kernel_case tc, string file, gj_kernel_e kernel,
                                    int unsigned seed, int unsigned count, logic [31:0] base,
                                    output logic [31:0] cinit);
    string command;
    int    fd;
    string kind;
    cinit = '0;
    command = $sformatf(
        "python3 dv/model/kernels.py %s --seed %0d --count %0d --base 0x%0h --out %s",
        KernelNames[kernel],
        seed,
        count,
        base,
        file
    );
    $display("kernels: %s", command);
    if ($system(command) != 0) begin
      $error("kernel reference generator failed");
      return 1'b0;
    end
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $error("cannot read %s", file);
      return 1'b0;
    end
    forever begin
      logic         [31:0] addr;
      int unsigned         vectors;
      byte unsigned        bytes   [$];
      if ($fscanf(fd, "%s", kind) != 1) begin
        $error("%s ends without its end line", file);
        $fclose(fd);
        return 1'b0;
      end
      if (kind == "param") begin
        string name;
        if ($fscanf(fd, "%s %h", name, cinit) != 2) break;
        continue;
      end
      if ($fscanf(fd, "%h %d", addr, vectors) != 2) break;
      if (kind == "end") begin
        $fclose(fd);
        return 1'b1;
      end
      for (int unsigned v = 0; v < vectors; v++) begin
        logic [8*VecBytes-1:0] value;
        if ($fscanf(fd, "%h", value) != 1) begin
          $error("%s: short region at %h", file, addr);
          $fclose(fd);
          return 1'b0;
        end
        for (int unsigned k = 0; k < VecBytes; k++) bytes.push_back(value[8*k+:8]);
      end
      if (kind == "in") tc.add_data(addr, bytes);
      else if (kind == "out") begin
        tc.expect_addr.push_back(addr);
        tc.expect_data.push_back(bytes);
      end else break;
    end
    $error("%s: unreadable line", file);
    $fclose(fd);
    return 1'b0;
  endfunction

  // Place one kernel on a thread with its data and expected output
  function automatic bit add_kernel(gj_kernel_case tc, gj_kernel_e kernel, int unsigned thread,
                                    int unsigned repeats, int unsigned seed, string outdir);
    logic        [31:0] base = thread * DataWindow;
    logic        [31:0] cinit;
    int unsigned        count;
    string              file;
    count = (kernel == KernFir) ? FirBlocks : (kernel == KernEq) ? EqBlocks :
        (kernel == KernGold) ? GoldSteps : FftGroups;
    file = $sformatf("%s/%s_t%0d_s%0d.txt", outdir, KernelNames[kernel], thread, seed);
    if (!load_image(tc, file, kernel, seed + thread, count, base, cinit)) return 1'b0;
    case (kernel)
      KernFir: begin
        tc.progs[thread] = fir_program(thread, count, repeats);
        tc.min_bundles[thread] = repeats * count * 36;
      end
      KernEq: begin
        tc.progs[thread] = eq_program(thread, count, repeats);
        tc.min_bundles[thread] = repeats * count * 20;
      end
      KernGold: begin
        tc.progs[thread] = gold_program(thread, count, repeats, cinit);
        tc.min_bundles[thread] = repeats * count * 4;
      end
      default: begin
        tc.progs[thread] = fft_program(thread, count, repeats);
        tc.min_bundles[thread] = repeats * (count + 2) * 13;
      end
    endcase
    return 1'b1;
  endfunction

  // Repeat counts that run a kernel alone for about 2,500 and 22,000 cycles
  function automatic int unsigned short_repeats(gj_kernel_e kernel);
    case (kernel)
      KernFir:  return 4;
      KernEq:   return 8;
      KernGold: return 10;
      default:  return 11;
    endcase
  endfunction

  function automatic int unsigned long_repeats(gj_kernel_e kernel);
    case (kernel)
      KernFir:  return 40;
      KernEq:   return 72;
      KernGold: return 90;
      default:  return 100;
    endcase
  endfunction

  // Cases by name: one kernel alone, all four together, or the SMT window run
  function automatic gj_kernel_case kernel_case(string name, gj_cfg_t cfg, int unsigned seed,
                                                string outdir);
    gj_kernel_case tc = new(name);
    tc.max_bundles = 400_000;
    tc.max_cycles  = 2_000_000;
    if (cfg.threads < 4 || cfg.vec_bits != 512) begin
      $error("kernel cases need the large build");
      return null;
    end
    for (int k = 0; k < 4; k++) begin
      gj_kernel_e kernel = gj_kernel_e'(k);
      string      alone = {"kern_", KernelNames[k]};
      if (name == alone || name == {alone, "_window"}) begin
        if (!add_kernel(
                tc,
                kernel,
                k,
                name == alone ? short_repeats(
                    kernel
                ) : short_repeats(
                    kernel
                ) + 2,
                seed,
                outdir
            ))
          return null;
        if (name != alone) begin
          tc.warmup = 500;
          tc.window = 2000;
        end
        return tc;
      end
    end
    if (name == "kern_all4" || name == "kern_smt") begin
      for (int k = 0; k < 4; k++) begin
        gj_kernel_e kernel = gj_kernel_e'(k);
        if (!add_kernel(
                tc,
                kernel,
                k,
                name == "kern_all4" ? short_repeats(
                    kernel
                ) : long_repeats(
                    kernel
                ),
                seed,
                outdir
            ))
          return null;
      end
      if (name == "kern_smt") begin
        tc.warmup = 1000;
        tc.window = 20_000;
      end
      return tc;
    end
    return null;
  endfunction

  // Random vector loads and stores, two a bundle, on four circular buffers of the thread
  localparam int unsigned ReplayRegion = 32'h8000;
  localparam int unsigned ReplayBuffer = 32'h4000;

  function automatic gj_program replay_program(int unsigned thread, int unsigned seed,
                                               int unsigned rounds);
    gj_program prog = new(thread * CodeWindow);
    logic [31:0] base = thread * ReplayRegion;
    logic [31:0] state = 32'h9e37_79b9 ^ (seed * 32'd7919) ^ (thread * 32'd104729);
    int unsigned loop_at;

    // Seeded steps for a fixed program per seed
    prologue(prog, rounds);
    for (int unsigned v = 8; v < 16; v++) begin
      set_const(prog, 1, 32'h100 * thread + v * 32'h111);
      void'(prog.bundle('{v_alu(ValSplat, v, 1)}));
    end
    for (int unsigned k = 0; k < 4; k++) begin
      int increment;
      state = state * 32'd1664525 + 32'd1013904223;
      increment = 2 * (64 + int'(state[28:16] % 4000));
      if (state[31]) increment = -increment;
      set_modifier(prog, k, ReplayBuffer / 4, 16'(increment));
      state = state * 32'd1664525 + 32'd1013904223;
      set_address(prog, k, base + 2 * (state[23:8] % (ReplayBuffer / 2)));
    end

    // Body of 32 bundles, both memory slots busy, loads rotate over V0 to V7
    loop_at = open_loop(prog, 0, RegRepeats);
    for (int unsigned b = 0; b < 32; b++) begin
      word_t       ops    [$];
      int unsigned first;
      int unsigned second;
      state  = state * 32'd1664525 + 32'd1013904223;
      first  = state[17:16];
      second = (first + 1 + state[19:18] % 3) % 4;
      for (int unsigned s = 0; s < 2; s++) begin
        gj_slot_e    slot = s ? SlotM1 : SlotM0;
        int unsigned areg = s ? second : first;
        bit          store = state[20+s];
        bit          post = state[22+s] | state[24+s];
        int          offset = int'(state[26+3*s+:3]) * 9;
        int unsigned vreg = store ? 8 + state[10+3*s+:3] : (2 * b + s) % 8;
        if (post) ops.push_back(m_post(store ? MemStvp : MemLdvp, vreg, areg, AmodCircular, slot));
        else ops.push_back(m_mem(store ? MemStv : MemLdv, vreg, areg, offset, slot));
      end
      void'(prog.bundle(ops));
    end
    close_loop(prog, loop_at, 0, RegRepeats);
    for (int unsigned k = 0; k < 3; k++) void'(prog.bundle('{c_nop()}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  function automatic gj_kernel_case replay_case(gj_cfg_t cfg, int unsigned seed,
                                                int unsigned rounds);
    gj_kernel_case tc = new("kern_replay");
    tc.max_bundles = 200_000;
    tc.start_dma   = 1'b1;

    // Place the inbound rows above the threads' buffers, in the upper half of either build
    tc.dma_local        = cfg.dmem_bytes / 2;
    tc.dma_row_bytes    = cfg.dmem_bytes / 128;
    tc.dma_local_stride = tc.dma_row_bytes * 63 / 128;
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      tc.progs[t] = replay_program(t, seed, rounds);
      tc.add_random_data(t * ReplayRegion, ReplayBuffer + 4 * VecBytes, seed * 16 + t);
    end
    return tc;
  endfunction

  // Source registers of one operation, as kind and index
  function automatic void sources(word_t w, output int kinds[$], output int idxs[$],
                                  output bit mac_acc);
    gj_insn_t op = gj_insn_t'(w);
    kinds.delete();
    idxs.delete();
    mac_acc = 1'b0;
    if (op.gpred != 0) begin
      kinds.push_back(KindPred);
      idxs.push_back(op.gpred);
    end
    case (op.slot)
      SlotS0, SlotS1: begin
        if (op.opc == SopMovsh) begin
          kinds.push_back(KindScalar);
          idxs.push_back(op.d);
        end else if (op.opc != SopNop && op.opc != SopMovi) begin
          kinds.push_back(KindScalar);
          idxs.push_back(op.a);
          if (!(op.opc inside {[SopAddi : SopSrai], [SopCmpeqi : SopCmpgti]})) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.b);
          end
        end
      end
      SlotC: begin
        if (op.opc == CopLoop) begin
          kinds.push_back(KindScalar);
          idxs.push_back(w[15:11]);
        end else if (op.opc inside {CopJr, CopMtcr}) begin
          kinds.push_back(KindScalar);
          idxs.push_back(op.a);
        end else if (op.opc inside {CopPand, CopPor, CopPxor, CopPandn, CopPnot}) begin
          kinds.push_back(KindPred);
          idxs.push_back(op.a);
          kinds.push_back(KindPred);
          idxs.push_back(op.b);
        end
      end
      SlotV0, SlotV1: begin
        if (op.opc == MacRd) begin
          kinds.push_back(KindAcc);
          idxs.push_back(op.a[2:0]);
        end else if (op.opc != MacNop && op.opc != MacClr) begin
          kinds.push_back(KindVec);
          idxs.push_back(op.a);
          if (op.opc inside {MacMuls, MacMacs, MacMsus}) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.b);
          end else if (op.opc != MacMov) begin
            kinds.push_back(KindVec);
            idxs.push_back(op.b);
          end
          mac_acc = op.opc inside {MacMac, MacMsu, MacMacs, MacMsus, [MacCmul : MacCmulj]};
        end
      end
      SlotV2: begin
        if (op.opc inside {ValSplat, ValGinit, ValGjmp}) begin
          kinds.push_back(KindScalar);
          idxs.push_back(op.a);
        end else if (op.opc == ValGgen) begin
          kinds.push_back(KindGold);
          idxs.push_back(0);
        end else if (op.opc != ValNop) begin
          kinds.push_back(KindVec);
          idxs.push_back(op.a);
          if (op.opc inside {[ValAdd : ValMax], ValCmpgt, ValCmpeq, ValSflip, ValShuf}) begin
            kinds.push_back(KindVec);
            idxs.push_back(op.b);
          end
        end
        if (op.opc == ValGjmp) begin
          kinds.push_back(KindGold);
          idxs.push_back(0);
        end
      end
      default: begin
        if (op.opc inside {MemAmov, MemMmov}) begin
          kinds.push_back(KindScalar);
          idxs.push_back(op.a);
        end else if (op.opc != MemNop) begin
          kinds.push_back(KindAddr);
          idxs.push_back(op.a[2:0]);
          if (op.opc == MemAadd) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.b);
          end
          if (op.opc inside {MemLdvp, MemStvp, [MemLdwp : MemStbp]}) begin
            kinds.push_back(KindMod);
            idxs.push_back(op.a[2:0]);
          end
          if (op.opc inside {MemStv, MemStvp}) begin
            kinds.push_back(KindVec);
            idxs.push_back(op.d);
          end else if (op.opc inside {MemStw, MemSth, MemStb, MemStwp, MemSthp, MemStbp}) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.d);
          end
        end
      end
    endcase
  endfunction

  // Declared latency of a destination written by an operation
  function automatic int unsigned latency(word_t w, int kind);
    gj_insn_t op = gj_insn_t'(w);
    case (op.slot)
      SlotS0, SlotS1: return op.opc inside {SopMul, SopMulh} ? 2 : 1;
      SlotV0, SlotV1: return 3;
      SlotV2: begin
        if (op.opc inside {ValGinit, ValGjmp}) return 4;
        if (op.opc inside {ValShuf, ValRot, ValRmax, ValRargmax, ValExt}) return 2;
        return 1;
      end
      SlotC: return 1;
      default: return (kind == KindAddr || kind == KindMod) ? 1 : 4;
    endcase
  endfunction

  // Check the latency rule along the path the model executed
  function automatic int unsigned check_latencies(gj_ref_thread model, int unsigned limit = 10);
    int unsigned ready      [NumKinds][32];
    bit          by_mac     [NumKinds][32];
    int unsigned errors = 0;
    foreach (ready[k, i]) begin
      ready[k][i]  = 0;
      by_mac[k][i] = 1'b0;
    end
    foreach (model.pc_trace[n]) begin
      word_t ops[$];
      int unsigned at = model.pc_trace[n] / 4;
      for (int unsigned k = 0; k < PacketOps; k++) begin
        ops.push_back(model.pmem[at+k]);
        if (model.pmem[at+k][31]) break;
      end

      // Sources first, then destinations, as the bundle reads before it writes
      foreach (ops[i]) begin
        int kinds[$];
        int idxs[$];
        bit mac_acc;
        sources(ops[i], kinds, idxs, mac_acc);
        foreach (kinds[j])
        if (n < ready[kinds[j]][idxs[j]]) begin
          errors++;
          if (errors <= limit)
            $error(
                "thread %0d bundle %0d at %h reads register %0d.%0d early",
                model.thread_id,
                n,
                model.pc_trace[n],
                kinds[j],
                idxs[j]
            );
        end
      end
      foreach (ops[i]) begin
        int kinds[$];
        int idxs[$];
        bit mac_acc;
        gj_insn_t op = gj_insn_t'(ops[i]);
        sources(ops[i], kinds, idxs, mac_acc);
        model.dests(ops[i], kinds, idxs);
        foreach (kinds[j]) begin
          bit chained = mac_acc && kinds[j] == KindAcc && by_mac[kinds[j]][idxs[j]];
          if (n < ready[kinds[j]][idxs[j]] && !chained) begin
            errors++;
            if (errors <= limit)
              $error(
                  "thread %0d bundle %0d at %h writes register %0d.%0d early",
                  model.thread_id,
                  n,
                  model.pc_trace[n],
                  kinds[j],
                  idxs[j]
              );
          end
          ready[kinds[j]][idxs[j]]  = n + latency(ops[i], kinds[j]);
          by_mac[kinds[j]][idxs[j]] = op.slot inside {SlotV0, SlotV1} && op.opc != MacRd;
        end
      end
    end
    return errors;
  endfunction

  // Compare the expected regions with a memory image
  function automatic int unsigned check_expected(gj_kernel_case tc, byte unsigned image[],
                                                 string where, int unsigned limit = 10);
    int unsigned errors = 0;
    foreach (tc.expect_addr[r]) begin
      for (int unsigned k = 0; k < tc.expect_data[r].size(); k++) begin
        int unsigned addr = tc.expect_addr[r] + k;
        if (image[addr] !== tc.expect_data[r][k]) begin
          errors++;
          if (errors <= limit)
            $error(
                "%s: %s byte %h is %h, NumPy %h",
                tc.name,
                where,
                addr,
                image[addr],
                tc.expect_data[r][k]
            );
        end
      end
    end
    return errors;
  endfunction

endpackage
