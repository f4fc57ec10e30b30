// Load-store window cases

package gj_lsu_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_gen_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;

  localparam logic [15:0] RegWaitMax = 16'h0034;
  localparam logic [15:0] RegWaitShort = 16'h0028;

  // Line numbers, the same in both builds (4096 lines of one vector each)
  localparam int unsigned HotLine = 256;
  localparam int unsigned SeedLine = 192;
  localparam int unsigned ThreadLines = 1024;
  localparam int unsigned DmaLine = 2048;
  localparam int unsigned TopLine = 4095;
  localparam int unsigned HotBank = 3;
  localparam int unsigned QuietBank = 7;

  // Kill windows, and the fault rounds that reach the grant window by construction
  localparam string KillGrantWindow = "older store granted in the kill cycle";
  localparam string KillWaitWindow = "older store waits while the thread is killed";
  localparam int unsigned FaultBuiltRounds = 8;
  localparam int unsigned FaultRounds = 16;

  // Split windows, which the built split case must reach in every pair
  localparam string SplitStoreWindow = "split store with a younger overlapping store waiting";
  localparam string SplitLoadWindow = "younger store waits behind a split load";

  // Testbench services beyond the system ones
  virtual class gj_lsu_probe;
    pure virtual function void clear();
    pure virtual function void commits(input int unsigned thread,
                                       output longint unsigned cycles[$],
                                       output logic [15:0] pcs[$]);
    pure virtual function void stores(input int unsigned thread, output longint unsigned cycles[$],
                                      output int unsigned lines[$], output logic [63:0] masks[$]);
    pure virtual function void kills(input int unsigned thread, output longint unsigned cycles[$]);
    pure virtual function void memory_pace(int unsigned latency_min, int unsigned latency_max);
  endclass

  // Store of an anchor bundle against the commit of a younger bundle, or against the thread's
  // first kill after the anchor's commit
  typedef struct {
    string       kind;
    int unsigned thread;
    logic [15:0] anchor_pc;
    logic [15:0] follow_pc;
    int unsigned line;
    logic [63:0] mask;
    int          other_line;
    int          lo;
    int          hi;
    bit          to_kill;
  } gj_window_t;

  // Hits per window kind over one test
  class gj_window_stats;
    int unsigned seen     [string];
    int unsigned hits     [string];
    int unsigned missing  [string];
    int unsigned hist     [string] [int];
    string       required [$];

    function void need(string kind);
      required.push_back(kind);
      seen[kind] = 0;
      hits[kind] = 0;
    endfunction

    function void add(string kind, int distance, bit hit);
      if (!seen.exists(kind)) seen[kind] = 0;
      if (!hits.exists(kind)) hits[kind] = 0;
      seen[kind]++;
      if (hit) hits[kind]++;
      if (!hist.exists(kind) || !hist[kind].exists(distance)) hist[kind][distance] = 0;
      hist[kind][distance]++;
    endfunction

    function void lost(string kind);
      if (!missing.exists(kind)) missing[kind] = 0;
      missing[kind]++;
    endfunction

    // Print every kind and fail a required kind that was never hit
    function void report(gj_sys_env env);
      foreach (seen[kind]) begin
        string line = "";
        foreach (hist[kind][d]) line = {line, $sformatf(" %0d:%0d", d, hist[kind][d])};
        $display("lsu: window '%s' hit %0d of %0d, write minus commit or kill cycles%s", kind, hits[kind],
                 seen[kind], line);
      end
      foreach (missing[kind])
        $display("lsu: window '%s' not measurable %0d times (no matching commit or write)", kind,
                 missing[kind]);
      foreach (required[i])
        if (hits[required[i]] == 0)
          env.fail($sformatf("window '%s' was never hit, so the case missed it", required[i]));
    endfunction
  endclass

  // One run: programs, regions, DMA traffic and the windows to measure
  class gj_lsu_case;
    string                          name;
    gj_run                          run;
    bit                             own_regions [MaxThreads];
    gj_region_t                     regions     [MaxThreads] [NumRegions];
    gj_window_t                     windows     [         $];
    int unsigned                    start_delay = 30;
    int unsigned                    max_bundles = 20000;
    bit                             dma_in = 1'b0;
    logic                    [31:0] dma_in_local;
    int unsigned                    dma_in_row;
    bit                             dma_out = 1'b0;
    logic                    [31:0] dma_out_local;
    int unsigned                    dma_out_row;
    int unsigned                    latency_min = 4;
    int unsigned                    latency_max = 12;
    bit                             expect_replays = 1'b1;
    int unsigned                    issue_share [MaxThreads];

    function new(string name);
      this.name = name;
      run = new();
      foreach (own_regions[t]) own_regions[t] = 1'b0;
      foreach (issue_share[t]) issue_share[t] = 0;
    endfunction

    function void window(string kind, int unsigned thread, logic [15:0] anchor_pc,
                         logic [15:0] follow_pc, int unsigned line, logic [63:0] mask, int lo,
                         int hi, int other_line = -1, bit to_kill = 1'b0);
      windows.push_back('{kind, thread, anchor_pc, follow_pc, line, mask, other_line, lo, hi,
                          to_kill});
    endfunction

    // Inbound rows of row bytes, all at one place, and outbound reads likewise
    function void dma_traffic(bit inbound, logic [31:0] in_local, int unsigned in_row,
                              bit outbound, logic [31:0] out_local, int unsigned out_row);
      dma_in        = inbound;
      dma_in_local  = in_local;
      dma_in_row    = in_row;
      dma_out       = outbound;
      dma_out_local = out_local;
      dma_out_row   = out_row;
    endfunction
  endclass

  // Addresses
  function automatic int unsigned vbytes(gj_cfg_t cfg);
    return cfg.vec_bits / 8;
  endfunction

  function automatic logic [31:0] line_addr(gj_cfg_t cfg, int unsigned line);
    return line * vbytes(cfg);
  endfunction

  // Byte mask of [addr, addr + bytes) inside one line, wrapping at the top
  function automatic logic [63:0] line_mask(gj_cfg_t cfg, logic [31:0] addr, int unsigned bytes,
                                            int unsigned line);
    logic [63:0] mask = '0;
    for (int unsigned k = 0; k < bytes; k++) begin
      int unsigned at = (addr + k) % cfg.dmem_bytes;
      if (at / vbytes(cfg) == line) mask[at%vbytes(cfg)] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int unsigned line_of(gj_cfg_t cfg, logic [31:0] addr);
    return (addr % cfg.dmem_bytes) / vbytes(cfg);
  endfunction

  // Thread 0: zeroed registers, six address registers on the hot bank, store data from seeds
  function automatic void thread_init(gj_cfg_t cfg, gj_program prog, int unsigned bank,
                                      logic [31:0] seed_addr);
    int unsigned vb = vbytes(cfg);
    zero_scalars(prog);
    for (int unsigned k = 0; k < 6; k++) set_areg(prog, k, line_addr(cfg, HotLine + bank + 8 * k));
    set_areg(prog, 6, seed_addr);
    prog.load_const(30, vb);
    void'(prog.bundle('{m_mmov(6, 30)}));
    for (int unsigned v = 0; v < 8; v++) void'(prog.bundle('{m_post(MemLdvp, v, 6, AmodLinear)}));
    void'(prog.bundle('{m_post(MemLdvp, 15, 6, AmodLinear)}));
    for (int unsigned r = 1; r <= 8; r += 2)
    void'(prog.bundle(
        '{s_movi(r, int'(37 * r + 5)), s_movi(r + 1, -int'(91 * r + 3), SlotS1)}
    ));
    nops(prog, 4);
  endfunction

  // Another thread that keeps one bank busy with its own lines, stores and loads mixed
  function automatic gj_program hammer_program(gj_cfg_t cfg, int unsigned thread,
                                               int unsigned bank, int unsigned rounds,
                                               int unsigned spacing, bit light = 1'b0);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = vbytes(cfg);
    int unsigned first = ThreadLines * thread + HotLine + bank;
    int unsigned at;
    zero_scalars(prog);
    for (int unsigned k = 0; k < 4; k++) set_areg(prog, k, line_addr(cfg, first + 8 * k));
    void'(prog.bundle('{s_movi(1, int'(1000 + thread)), s_movi(4, int'(77 * thread), SlotS1)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    void'(prog.bundle('{v_alu(ValSplat, 2, 4)}));
    void'(prog.bundle('{v_alu(ValXor, 3, 1, 2)}));
    prog.load_const(2, rounds);

    // Loop over one bank, two accesses a bundle, or one bundle a round when light
    at = prog.bundle('{c_loop(0, 2, 0)});
    void'(prog.bundle('{m_mem(MemStv, 1, 0, 0, SlotM0), m_mem(MemLdv, 8, 1, 0, SlotM1)}));
    if (!light) begin
      void'(prog.bundle(
          '{m_mem(MemStv, 2, 2, 0, SlotM0), m_mem(MemStv, 3, 1, int'(vb / 4), SlotM1)}
      ));
      void'(prog.bundle('{m_mem(MemLdv, 9, 2, 0, SlotM0), m_mem(MemStw, 1, 0, 1, SlotM1)}));
      void'(prog.bundle('{m_mem(MemLdv, 10, 3, int'(vb / 4), SlotM1)}));
    end
    nops(prog, spacing);
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  function automatic void hammer_image(gj_cfg_t cfg, gj_image image, int unsigned thread,
                                       int unsigned bank, int unsigned seed);
    image.add_random(line_addr(cfg, ThreadLines * thread + HotLine + bank), 32 * vbytes(cfg), seed);
  endfunction

  // Hammer threads on the given banks, one bank per thread in turn
  // Light hammers issue one bundle a round and space rounds by spacing times their number
  function automatic void add_hammers(gj_cfg_t cfg, gj_lsu_case lc, int unsigned banks[$],
                                      int unsigned rounds, int unsigned seed,
                                      int unsigned spacing = 0);
    for (int unsigned t = 1; t < cfg.threads; t++) begin
      int unsigned bank = banks[(t-1)%banks.size()];
      bit          light = spacing != 0;
      int unsigned gap = light ? spacing * t + (seed + t) % 3 : (seed + t) % 3;
      lc.run.add(t, hammer_program(cfg, t, bank, light ? rounds * 4 / (1 + gap) : rounds, gap,
                                   light));
      hammer_image(cfg, lc.run.image, t, bank, 100 * seed + t);
    end
  endfunction

  // Inbound DMA rows onto the DMA lines and outbound reads of them, both repeated
  function automatic void add_dma(gj_cfg_t cfg, gj_lsu_case lc, int unsigned bank,
                                  int unsigned lines = 8);
    lc.dma_traffic(1'b1, line_addr(cfg, DmaLine + bank), lines * vbytes(cfg), 1'b1,
                   line_addr(cfg, DmaLine + 8 + bank), lines * vbytes(cfg));
    lc.latency_min = 2;
    lc.latency_max = 6;
  endfunction

  // Store and load pairs on the hot bank at distances of one and two bundles
  //
  // Patterns: 0 vector then the same vector, 1 vector then a word inside it, 2 unaligned
  // vector then the same, 3 half inside a stored word, 4 word then a vector over it,
  // 5 vector then a vector half over it, 6 half and word then a vector over both.
  // Patterns 0 to 3 forward, 4 to 6 wait for the store.
  function automatic void store_load_body(gj_cfg_t cfg, gj_lsu_case lc, gj_program prog,
                                          int unsigned iterations, int unsigned busy,
                                          int unsigned pattern_mask, int unsigned bank,
                                          int unsigned rest);
    int unsigned vb = vbytes(cfg);
    int unsigned i = 0;
    int unsigned emitted = 0;
    while (emitted < iterations) begin
      int unsigned pattern = i % 7;
      int unsigned k = i % 6;
      int unsigned gap = 1 + (i / 7) % 2;
      bit          store_m1 = (i / 14) % 2;
      gj_slot_e    ss = store_m1 ? SlotM1 : SlotM0;
      gj_slot_e    ls = store_m1 ? SlotM0 : SlotM1;
      int unsigned src = i % 8;
      int unsigned vdst = 8 + i % 7;
      int unsigned sdst = 10 + i % 10;
      int unsigned sreg = 1 + i % 8;
      logic [31:0] base = line_addr(cfg, HotLine + bank + 8 * k);
      logic [31:0] store_at;
      int unsigned store_bytes;
      int unsigned anchor;
      int unsigned follow;
      word_t       store_op;
      word_t       load_op;
      bit          forward = pattern < 4;
      i++;
      if (!pattern_mask[pattern]) continue;
      emitted++;

      // Keep the bank busy from this thread too, on the other lines
      for (int unsigned b = 0; b < busy; b++)
      void'(prog.bundle(
          '{
              m_mem(MemLdv, 8 + (b + i) % 7, (k + 1 + b) % 6, 0, SlotM0),
              m_mem(MemLdv, 8 + (b + i + 3) % 7, (k + 3 + b) % 6, 0, SlotM1)
          }
      ));
      case (pattern)
        0: begin
          store_at = base;
          store_bytes = vb;
          store_op = m_mem(MemStv, src, k, 0, ss);
          load_op = m_mem(MemLdv, vdst, k, 0, ls);
        end
        1: begin
          store_at = base;
          store_bytes = vb;
          store_op = m_mem(MemStv, src, k, 0, ss);
          load_op = m_mem(MemLdw, sdst, k, int'((i * 5) % (vb / 4)), ls);
        end
        2: begin
          store_at = base + vb / 2 + 2 * (i % 4);
          store_bytes = vb;
          store_op = m_mem(MemStv, src, k, int'(vb / 4 + i % 4), ss);
          load_op = m_mem(MemLdv, vdst, k, int'(vb / 4 + i % 4), ls);
        end
        3: begin
          store_at = base + 12;
          store_bytes = 4;
          store_op = m_mem(MemStw, sreg, k, 3, ss);
          load_op = m_mem((i % 2) ? MemLdh : MemLdhu, sdst, k, 7, ls);
        end
        4: begin
          store_at = base + 8;
          store_bytes = 4;
          store_op = m_mem(MemStw, sreg, k, 2, ss);
          load_op = m_mem(MemLdv, vdst, k, 0, ls);
        end
        5: begin
          store_at = base;
          store_bytes = vb;
          store_op = m_mem(MemStv, src, k, 0, ss);
          load_op = m_mem(MemLdv, vdst, k, int'(vb / 4), ls);
        end
        default: begin
          void'(prog.bundle('{m_mem(MemSth, sreg, k, 1, ss)}));
          store_at = base + 4;
          store_bytes = 4;
          store_op = m_mem(MemStw, (sreg % 8) + 1, k, 1, ss);
          load_op = m_mem(MemLdv, vdst, k, 0, ls);
        end
      endcase

      // The store, fillers for the gap, then the load, which also changes the store's source
      anchor = prog.bundle('{store_op});
      if (gap == 2) void'(prog.bundle('{s_alui(SopAddi, 20, 20, 1)}));
      follow = prog.bundle(
          '{
              load_op,
              v_alu(ValAdd, src, src, 15),
              s_alui(SopAddi, sreg, sreg, int'(i % 50) + 1, SlotS1)
          }
      );
      // Name the window without an empty literal, which Verilator 5.052 prints as a space
      lc.window(gap == 1 ? "load 1 bundle after a waiting store" :
                    $sformatf("load %0d bundles after a waiting store", gap),
                0, 16'(anchor), 16'(follow), line_of(cfg, store_at),
                line_mask(cfg, store_at, store_bytes, line_of(cfg, store_at)), 0, 1000);
      if (forward)
        lc.window("forward in the store's grant cycle", 0, 16'(anchor), 16'(follow),
                  line_of(cfg, store_at),
                  line_mask(cfg, store_at, store_bytes, line_of(cfg, store_at)), 0, 1);

      // Let the bank drain, for a changing number of bundles
      if (rest != 0)
        for (int unsigned r = 0; r < rest + i % 3; r++)
        void'(prog.bundle('{s_alui(SopAddi, 21, 21, int'(r) + 1)}));
    end
  endfunction

  function automatic void hot_image(gj_cfg_t cfg, gj_image image, int unsigned bank,
                                    int unsigned seed);
    image.add_random(line_addr(cfg, SeedLine), 16 * vbytes(cfg), seed);
    image.add_random(line_addr(cfg, HotLine + bank), 48 * vbytes(cfg), seed + 1);
  endfunction

  // Same-thread store then load, one and two bundles apart, with other threads on the bank
  function automatic gj_lsu_case store_load_case(gj_cfg_t cfg, int unsigned seed, string name,
                                                 bit hammers, bit dma, int unsigned busy,
                                                 int unsigned pattern_mask,
                                                 int unsigned iterations,
                                                 int unsigned spacing = 0,
                                                 int unsigned rest = 0,
                                                 int unsigned dma_lines = 8);
    gj_lsu_case       lc = new(name);
    gj_program        prog = new(code_base(0));
    int unsigned      banks[$] = '{HotBank};
    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    store_load_body(cfg, lc, prog, iterations, busy, pattern_mask, HotBank, rest);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    hot_image(cfg, lc.run.image, HotBank, seed);
    if (hammers) add_hammers(cfg, lc, banks, 60 + iterations * 3, seed, spacing);
    if (dma) add_dma(cfg, lc, HotBank, dma_lines);

    // Start thread 0 while the hammers still run, whatever the seed
    lc.start_delay = 20 + 3 * (seed % 16);
    return lc;
  endfunction

  // An older access waits in its entry while a younger bundle of the thread faults
  //
  // The first FaultBuiltRounds rounds place the older store's grant in the kill cycle by
  // construction. Thread 0 alone uses the hot bank and goes first at issue, so its bundles reach
  // EX2 in consecutive cycles, and the bank serves its accesses one a cycle in age order. Pairs
  // of stores ahead of the older bundle queue on the bank until the faulting bundle's EX2. The
  // other rounds leave the hot bank to other threads and the DMA, where the grant moves.
  function automatic gj_lsu_case fault_case(gj_cfg_t cfg, int unsigned round, int unsigned seed);
    gj_lsu_case  lc = new($sformatf("lsu_fault_kill round %0d", round));
    gj_program   prog = new(code_base(0));
    int unsigned vb = vbytes(cfg);
    logic [31:0] guard_lo = 3 * cfg.dmem_bytes / 4;
    int unsigned shape = round % 4;
    int unsigned gap = (round / 4) % 2;
    bit          built = round < FaultBuiltRounds;
    int unsigned banks[$] = '{built ? QuietBank : HotBank};
    int unsigned pairs;
    int unsigned older;
    logic [31:0] store_at;
    int unsigned store_bytes;
    bit          has_store = shape != 1;
    int unsigned spacing;

    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    set_areg(prog, 7, guard_lo);
    set_areg(prog, 6, line_addr(cfg, HotLine + HotBank + 48));

    // Warm up with traffic on the bank
    for (int unsigned b = 0; b < 4 + round % 3; b++)
    void'(prog.bundle(
        '{
            m_mem(MemLdv, 8 + b % 4, 1 + b % 5, 0, SlotM0),
            m_mem(MemStv, b % 8, 2 + b % 4, 0, SlotM1)
        }
    ));

    // Queue pairs of stores on the bank, so that the older store is granted as many cycles
    // after its EX2 as there are bundles from it to the faulting one. Each pair's M1 store loses
    // to its M0 store and every access waits for all older ones. In shape 3 the older bundle's
    // own load goes first, so one pair fewer is needed.
    if (built) begin
      nops(prog, 8);
      pairs = shape == 3 ? gap : gap + 1;
      if (pairs > 1)
      void'(prog.bundle('{m_mem(MemStv, 2, 6, 0, SlotM0), m_mem(MemStv, 6, 2, 0, SlotM1)}));
      if (pairs > 0)
      void'(prog.bundle('{m_mem(MemStv, 0, 4, 0, SlotM0), m_mem(MemStv, 1, 5, 0, SlotM1)}));
    end

    // The older bundle, then the faulting one, then what must never run
    case (shape)
      0: begin
        store_at = line_addr(cfg, HotLine + HotBank);
        store_bytes = vb;
        older = prog.bundle('{m_mem(MemStv, 3, 0, 0, SlotM0), s_movi(21, 5)});
      end
      1: begin
        store_at = 0;
        store_bytes = 0;
        older = prog.bundle(
            '{m_mem(MemLdv, 12, 1, 0, SlotM1), m_mem(MemLdw, 22, 2, 3, SlotM0)}
        );
      end
      2: begin
        store_at = line_addr(cfg, HotLine + HotBank) + vb / 2 + 2;
        store_bytes = vb;
        older = prog.bundle(
            '{m_mem(MemStv, 4, 0, int'(vb / 4 + 1), SlotM0), m_mem(MemLdw, 23, 1, 2, SlotM1)}
        );
      end
      default: begin
        store_at = line_addr(cfg, HotLine + HotBank + 24) + 8;
        store_bytes = 4;
        older = prog.bundle(
            '{m_mem(MemLdv, 13, 2, 0, SlotM0), m_mem(MemStw, 5, 3, 2, SlotM1)}
        );
      end
    endcase
    if (gap) void'(prog.bundle('{s_movi(24, 9)}));
    void'(prog.bundle(
        '{
            m_mem(MemStw, 6, 7, 4 + int'(round), (round % 2) ? SlotM1 : SlotM0),
            s_movi(25, 99),
            v_alu(ValSplat, 14, 25)
        }
    ));
    void'(prog.bundle('{s_movi(26, 7), m_mem(MemStv, 1, 0, 0)}));
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    hot_image(cfg, lc.run.image, HotBank, seed + round);

    // Read-only page at guard_lo, the rest open
    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = '{
        enable: 1'b1,
        read: 1'b1,
        write: 1'b1,
        exec: 1'b1,
        base: 32'h0,
        limit: guard_lo - 1
    };
    lc.regions[0][1] = '{
        enable: 1'b1,
        read: 1'b1,
        write: 1'b0,
        exec: 1'b0,
        base: guard_lo,
        limit: guard_lo + 32'hff
    };
    lc.regions[0][2] = '{
        enable: 1'b1,
        read: 1'b1,
        write: 1'b1,
        exec: 1'b1,
        base: guard_lo + 32'h100,
        limit: 32'hffff_ffff
    };

    // Measure the older store against the kill of the younger bundle. The bank inputs are
    // registered at the end of EX2 and kill gates only their write enable, so the hazard is a
    // replay granted in the kill cycle, whose bank write lands one cycle after it.
    if (has_store) begin
      lc.window(KillWaitWindow, 0, 16'(older), 16'(older), line_of(cfg, store_at),
                line_mask(cfg, store_at, store_bytes, line_of(cfg, store_at)), 1, 1000, -1, 1'b1);
      lc.window(KillGrantWindow, 0, 16'(older), 16'(older), line_of(cfg, store_at),
                line_mask(cfg, store_at, store_bytes, line_of(cfg, store_at)), 1, 1, -1, 1'b1);
    end

    // Built rounds keep light hammers and a one-line DMA stream on the quiet bank, and thread 0
    // takes a full issue share so that their bundles never delay its own. Traffic rounds put
    // full or light hammers and the DMA on the hot bank.
    if (built) begin
      add_hammers(cfg, lc, banks, 40, seed + round, 1 + round % 3);
      if (round % 2) add_dma(cfg, lc, QuietBank, 1);
      lc.issue_share[0] = 255;
    end else begin
      spacing = round % 3 == 0 ? 0 : 1 + round % 3;
      add_hammers(cfg, lc, banks, 40, seed + round, spacing);
      if (round % 2) add_dma(cfg, lc, HotBank);
    end
    lc.start_delay = 20 + 7 * (round % 8);
    return lc;
  endfunction

  // An unaligned access whose first line waits on the hot bank while its second is done, and a
  // younger overlapping store of the thread
  //
  // A built case reaches both windows by construction, whatever the seed. Thread 0 alone uses
  // the hot bank and goes first at issue, and before each older bundle it queues pairs of stores
  // to its other hot lines, one pair more than the bundles from the older one to the younger one.
  // The older access's first line then waits on the bank behind them while its second line, on
  // the next bank, is done, and the younger bundle commits before that first line is written.
  // The traffic case leaves the hot bank to the other threads, where the wait depends on the seed.
  function automatic gj_lsu_case split_case(gj_cfg_t cfg, int unsigned seed,
                                            int unsigned iterations, bit built = 1'b0);
    gj_lsu_case  lc = new(built ? "lsu_split_built" : "lsu_split_younger_store");
    gj_program   prog = new(code_base(0));
    int unsigned vb = vbytes(cfg);
    int unsigned banks[$] = '{built ? QuietBank : HotBank};
    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    for (int unsigned i = 0; i < iterations; i++) begin
      int unsigned k = i % 6;
      int unsigned shape = i % 5;
      int unsigned gap = 1 + (i / 5) % 2;
      logic [31:0] base = line_addr(cfg, HotLine + HotBank + 8 * k);
      int          imm = int'(vb / 2 - 1 - i % (vb / 4 - 1));
      logic [31:0] older_at = base + 2 * imm;
      logic [31:0] younger_at;
      int unsigned younger_bytes;
      int unsigned older;
      int unsigned younger;
      word_t       younger_op;
      bit          older_store = shape != 2;
      case (shape)
        0: begin
          younger_at = (older_at & ~32'h3) + 4;
          younger_bytes = 4;
          younger_op = m_mem(MemStw, 1 + i % 8, k, int'((younger_at - base) / 4), SlotM1);
        end
        1: begin
          younger_at = line_addr(cfg, HotLine + HotBank + 8 * k + 1) + 4;
          younger_bytes = 4;
          younger_op = m_mem(MemStw, 1 + i % 8, k, int'((younger_at - base) / 4), SlotM0);
        end
        2: begin
          younger_at = line_addr(cfg, HotLine + HotBank + 8 * k + 1);
          younger_bytes = vb;
          younger_op = m_mem(MemStv, i % 8, k, int'(vb / 2), SlotM1);
        end
        3: begin
          younger_at = older_at + 6;
          younger_bytes = vb;
          younger_op = m_mem(MemStv, (i + 3) % 8, k, imm + 3, SlotM0);
        end
        default: begin
          younger_at = older_at + vb - 2;
          younger_bytes = 2;
          younger_op = m_mem(MemSth, 1 + i % 8, k, imm + int'(vb / 2) - 1, SlotM1);
        end
      endcase

      // Drain the bank, then queue stores on the other hot lines ahead of the older bundle. The
      // sixth store is a word at the start of the older access's own line, below its bytes.
      if (built) begin
        nops(prog, 8);
        for (int unsigned p = 0; p <= gap; p++)
        void'(prog.bundle(
            '{
                m_mem(MemStv, (i + p) % 8, (k + 1 + 2 * p) % 6, 0, SlotM0),
                p < 2 ? m_mem(MemStv, (i + p + 4) % 8, (k + 2 + 2 * p) % 6, 0, SlotM1) :
                        m_mem(MemStw, 1 + i % 8, k, 0, SlotM1)
            }
        ));
      end
      if (older_store) older = prog.bundle('{m_mem(MemStv, i % 8, k, imm, SlotM0)});
      else older = prog.bundle('{m_mem(MemLdv, 8 + i % 7, k, imm, SlotM0)});
      if (gap == 2) void'(prog.bundle('{s_alui(SopAddi, 20, 20, 1)}));
      younger = prog.bundle('{younger_op, v_alu(ValAdd, i % 8, i % 8, 15)});

      // Read both lines back after the pair
      void'(prog.bundle(
          '{m_mem(MemLdv, 8 + (i + 1) % 7, k, imm, SlotM0), m_mem(MemLdv, 8 + (i + 2) % 7, k,
                                                                   int'(vb / 2), SlotM1)}
      ));
      if (older_store)
        lc.window(SplitStoreWindow, 0, 16'(older),
                  16'(younger), line_of(cfg, older_at),
                  line_mask(cfg, older_at, vb, line_of(cfg, older_at)), 0, 1000,
                  int'(line_of(cfg, older_at)) + 1);
      else
        lc.window(SplitLoadWindow, 0, 16'(younger), 16'(younger),
                  line_of(cfg, younger_at),
                  line_mask(cfg, younger_at, younger_bytes, line_of(cfg, younger_at)), 1, 1000);
    end
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    hot_image(cfg, lc.run.image, HotBank, seed);

    // Keep the traffic case's thread 0 inside the hammers' run for any seed
    if (built) begin
      add_hammers(cfg, lc, banks, 40, seed, 1 + seed % 3);
      lc.issue_share[0] = 255;
      lc.start_delay = 20 + 7 * (seed % 8);
    end else begin
      add_hammers(cfg, lc, banks, 60 + 4 * iterations, seed);
      lc.start_delay = 20 + 5 * (seed % 16);
    end
    return lc;
  endfunction

  // Unaligned accesses over the top of memory with store and load pairs, the top line's bank
  // and line 0's bank both contended
  function automatic gj_lsu_case wrap_case(gj_cfg_t cfg, int unsigned seed,
                                           int unsigned iterations);
    gj_lsu_case  lc = new("lsu_wrap_top");
    gj_program   prog = new(code_base(0));
    int unsigned vb = vbytes(cfg);
    int unsigned banks[$] = '{7, 0, 7};
    logic [31:0] top = line_addr(cfg, TopLine);
    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    set_areg(prog, 0, top);
    set_areg(prog, 1, 0);
    for (int unsigned i = 0; i < iterations; i++) begin
      int unsigned shape = i % 5;
      int unsigned gap = 1 + (i / 5) % 2;
      int          imm = int'(vb / 2) - 1 - int'(i % (vb / 2 - 1));
      logic [31:0] wrap_at = top + 2 * imm;
      int unsigned anchor;
      int unsigned follow;
      logic [31:0] store_at;
      int unsigned store_bytes;
      word_t       first_op;
      word_t       second_op;
      case (shape)
        0: begin
          store_at = wrap_at;
          store_bytes = vb;
          first_op = m_mem(MemStv, i % 8, 0, imm, SlotM0);
          second_op = m_mem(MemLdv, 8 + i % 7, 0, imm, SlotM1);
        end
        1: begin
          store_at = 4 * (i % 4);
          store_bytes = 4;
          first_op = m_mem(MemStw, 1 + i % 8, 1, int'(i % 4), SlotM1);
          second_op = m_mem(MemLdv, 8 + i % 7, 0, int'(vb / 2) - 1 - int'(i % 3), SlotM0);
        end
        2: begin
          store_at = wrap_at;
          store_bytes = vb;
          first_op = m_mem(MemStv, i % 8, 0, imm, SlotM1);
          second_op = m_mem(MemLdw, 10 + i % 10, 1, 0, SlotM0);
        end
        3: begin
          store_at = top;
          store_bytes = vb;
          first_op = m_mem(MemStv, i % 8, 0, 0, SlotM0);
          second_op = m_mem(MemLdv, 8 + i % 7, 0, imm, SlotM1);
        end
        default: begin
          store_at = wrap_at + 4;
          store_bytes = vb;
          first_op = m_mem(MemLdv, 8 + i % 7, 0, imm, SlotM0);
          second_op = m_mem(MemStv, i % 8, 0, imm + 2, SlotM1);
        end
      endcase
      anchor = prog.bundle('{first_op});
      if (gap == 2) void'(prog.bundle('{s_alui(SopAddi, 20, 20, 1)}));
      follow = prog.bundle('{second_op, v_alu(ValAdd, i % 8, i % 8, 15)});
      if (shape != 4)
        lc.window("wrapping access after a waiting store", 0, 16'(anchor), 16'(follow),
                  line_of(cfg, store_at),
                  line_mask(cfg, store_at, store_bytes, line_of(cfg, store_at)), 0, 1000);
    end
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    lc.run.image.add_random(line_addr(cfg, SeedLine), 16 * vb, seed);
    lc.run.image.add_random(line_addr(cfg, TopLine - 3), 4 * vb, seed + 1);
    lc.run.image.add_random(0, 4 * vb, seed + 2);
    add_hammers(cfg, lc, banks, 60 + 4 * iterations, seed);
    add_dma(cfg, lc, 0);
    lc.start_delay = 20 + 5 * (seed % 16);
    return lc;
  endfunction

  // M0 and M1 of one bundle on overlapping bytes, in both orders, on a contended bank
  function automatic gj_lsu_case slot_case(gj_cfg_t cfg, int unsigned seed,
                                           int unsigned iterations);
    gj_lsu_case  lc = new("lsu_slot_overlap");
    gj_program   prog = new(code_base(0));
    int unsigned vb = vbytes(cfg);
    int unsigned banks[$] = '{HotBank};
    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    for (int unsigned i = 0; i < iterations; i++) begin
      int unsigned k = i % 6;
      int unsigned shape = i % 6;
      bit          swap = (i / 6) % 2;
      logic [31:0] base = line_addr(cfg, HotLine + HotBank + 8 * k);
      int unsigned src = i % 8;
      int unsigned vdst = 8 + i % 7;
      int unsigned sdst = 10 + i % 10;
      int unsigned sreg = 1 + i % 8;
      word_t       m0;
      word_t       m1;
      logic [31:0] store_at;
      int unsigned store_bytes;
      int unsigned at;
      case (shape)
        0: begin
          m0 = m_mem(MemStv, src, k, 0, SlotM0);
          m1 = m_mem(MemLdv, vdst, k, 0, SlotM1);
          store_at = base;
          store_bytes = vb;
        end
        1: begin
          m0 = m_mem(MemLdv, vdst, k, 0, SlotM0);
          m1 = m_mem(MemStv, src, k, 0, SlotM1);
          store_at = base;
          store_bytes = vb;
        end
        2: begin
          m0 = m_mem(MemStv, src, k, int'(vb / 4) + 1, SlotM0);
          m1 = m_mem(MemLdw, sdst, k, int'(vb / 4) + 1, SlotM1);
          store_at = base + vb / 2 + 2;
          store_bytes = vb;
        end
        3: begin
          m0 = m_mem(MemStw, sreg, k, 2, SlotM0);
          m1 = m_mem(MemLdv, vdst, k, 0, SlotM1);
          store_at = base + 8;
          store_bytes = 4;
        end
        4: begin
          m0 = m_mem(MemStv, src, k, 0, SlotM0);
          m1 = m_mem(MemStv, (src + 1) % 8, k, int'(vb / 4), SlotM1);
          store_at = base;
          store_bytes = vb;
        end
        default: begin
          m0 = m_mem(MemLdw, sdst, k, 1, SlotM0);
          m1 = m_mem(MemStw, sreg, k, 1, SlotM1);
          store_at = base + 4;
          store_bytes = 4;
        end
      endcase

      // Word order changes nothing, the encoded slot decides
      if (swap) at = prog.bundle('{m1, m0, v_alu(ValAdd, src, src, 15)});
      else at = prog.bundle('{m0, m1, v_alu(ValAdd, src, src, 15)});
      void'(prog.bundle(
          '{
              m_mem(MemLdv, 8 + (i + 3) % 7, k, 0, SlotM0),
              s_alui(SopAddi, sreg, sreg, int'(i % 40) + 1)
          }
      ));
      lc.window("same-bundle pair with its store waiting", 0, 16'(at), 16'(at),
                line_of(cfg, store_at),
                line_mask(cfg, store_at, store_bytes, line_of(cfg, store_at)),
                1, 1000);
    end
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    hot_image(cfg, lc.run.image, HotBank, seed);
    add_hammers(cfg, lc, banks, 60 + 3 * iterations, seed);
    add_dma(cfg, lc, HotBank);
    lc.start_delay = 20 + 5 * (seed % 16);
    return lc;
  endfunction

  // Protection of accesses that wrap over the top, lie above the memory size or span a hole
  function automatic gj_lsu_case region_case(gj_cfg_t cfg, int unsigned round,
                                             int unsigned seed);
    gj_lsu_case  lc = new($sformatf("lsu_wrap_regions round %0d", round));
    gj_program   prog = new(code_base(0));
    int unsigned vb = vbytes(cfg);
    logic [31:0] top = cfg.dmem_bytes;
    logic [31:0] hole = line_addr(cfg, HotLine + 64);
    logic [31:0] at;
    word_t       access;
    gj_region_t  open = '{
        enable: 1'b1,
        read: 1'b1,
        write: 1'b1,
        exec: 1'b1,
        base: 32'h0,
        limit: top - 1
    };

    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = open;
    case (round)
      0: begin
        at = top - 6;
        access = m_mem(MemLdv, 8, 0, 0);
      end
      1: begin
        at = top - vb / 2;
        access = m_mem(MemStv, 1, 0, 0, SlotM1);
      end
      2: begin
        at = top + 32'h100;
        access = m_mem(MemLdw, 10, 0, 0);
      end
      3: begin
        at = top + top - 2;
        access = m_mem(MemSth, 2, 0, 0, SlotM1);
      end
      4: begin
        // A hole of 16 bytes under the middle of a vector
        at = hole - 8;
        lc.regions[0][0].limit = hole - 1;
        lc.regions[0][2] = open;
        lc.regions[0][2].base = hole + 16;
        lc.regions[0][2].limit = 32'hffff_ffff;
        access = m_mem(MemLdv, 9, 0, 0);
      end
      5: begin
        // The top 256 bytes read-only, a store that wraps out of them
        at = top - 4;
        lc.regions[0][0].limit = top - 257;
        lc.regions[0][1] = open;
        lc.regions[0][1].base = top - 256;
        lc.regions[0][1].write = 1'b0;
        access = m_mem(MemStv, 3, 0, 0);
      end
      default: begin
        at = top - 2 * vb;
        access = m_mem(MemLdv, 11, 0, 0);
      end
    endcase

    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    set_areg(prog, 0, at);
    void'(prog.bundle('{access, s_movi(21, 5)}));
    void'(prog.bundle('{m_mem(MemLdv, 12, 0, 0), s_movi(22, 6)}));
    nops(prog, 3);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    lc.run.image.add_random(line_addr(cfg, SeedLine), 16 * vb, seed);
    lc.run.image.add_random(top - 4 * vb, 4 * vb, seed + 1);
    lc.run.image.add_random(0, 32'h100 + 2 * vb, seed + 2);
    lc.run.image.add_random(hole - 2 * vb, 4 * vb, seed + 4);
    lc.expect_replays = 1'b0;
    lc.start_delay = 0;
    return lc;
  endfunction

  // Random programs biased to same-thread store and load pairs on a few lines
  class gj_lsu_gen extends gj_gen;
    int unsigned pair_pct = 45;
    int unsigned span = 64;
    bit          pair_open = 1'b0;
    int unsigned pair_areg;
    int          pair_offset;
    int unsigned pair_bytes;
    int unsigned pair_age;
    int unsigned pair_pc;

    // Every pair emitted: store bundle, load bundle, store bytes
    int unsigned store_pcs [$];
    int unsigned load_pcs  [$];
    logic [31:0] store_at  [$];
    int unsigned store_size[$];

    function new(gj_cfg_t cfg, int unsigned seed, int unsigned thread);
      super.new(cfg, seed, thread);
      span = vec_bytes;
    endfunction

    // Address registers A0 to A3 as the prologue sets them
    function automatic logic [31:0] base_of(int unsigned areg);
      logic [31:0] first = areg % 2 ? data_base + data_bytes / 2 : data_base + 1024;
      return areg >= 2 ? first + 32 : first;
    endfunction

    // Byte offset of size bytes, aligned, within span of the base
    function automatic int hot_offset(int unsigned bytes);
      int offset = int'(pick(2 * span + 1)) - int'(span);
      if (bytes == vec_bytes) return offset & ~1;
      return offset & ~int'(bytes - 1);
    endfunction

    function automatic word_t access(bit store, int unsigned bytes, int unsigned reg_num,
                                     int unsigned areg, int offset, gj_slot_e slot);
      gj_memop_e opc;
      int        scale = bytes == vec_bytes ? 2 : int'(bytes);
      case (bytes)
        1: opc = store ? MemStb : (pick(2) ? MemLdb : MemLdbu);
        2: opc = store ? MemSth : (pick(2) ? MemLdh : MemLdhu);
        4: opc = store ? MemStw : MemLdw;
        default: opc = store ? MemStv : MemLdv;
      endcase
      return m_mem(opc, reg_num, areg, offset / scale, slot);
    endfunction

    // A store that opens a pair, or the load that closes it
    virtual function automatic bit mem_op(gj_slot_e slot, ref word_t ops[$],
                                          ref int unsigned writes[$], ref int unsigned lats[$]);
      if (pair_open && pair_age++ > 3) pair_open = 1'b0;
      if (pair_open && chance(70)) begin
        int unsigned bytes;
        int          offset;
        int          reg_num;
        case (pick(4))
          0: begin
            bytes  = pair_bytes;
            offset = pair_offset;
          end
          1: begin
            // A vector over the stored bytes
            bytes  = vec_bytes;
            offset = (pair_offset & ~1) - 2 * int'(pick(vec_bytes / 2 - 1));
          end
          2: begin
            // A word inside or across the stored bytes
            bytes  = 4;
            offset = ((pair_offset + int'(pick(pair_bytes))) & ~3);
          end
          default: begin
            // A vector half over the stored bytes
            bytes  = vec_bytes;
            offset = (pair_offset & ~1) + int'(vec_bytes / 2);
          end
        endcase
        if (bytes == vec_bytes) reg_num = pick_free(RegV, NumVregs, writes);
        else reg_num = pick_free(RegR, NumSregs, writes, FirstReserved);
        if (reg_num < 0) return 1'b0;
        ops.push_back(guarded(access(1'b0, bytes, reg_num, pair_areg, offset, slot)));
        writes.push_back((bytes == vec_bytes ? RegV : RegR) + reg_num);
        lats.push_back(LatLoad);
        pair_open = 1'b0;
        store_pcs.push_back(pair_pc);
        load_pcs.push_back(prog.pc());
        store_at.push_back(base_of(pair_areg) + pair_offset);
        store_size.push_back(pair_bytes);
        return 1'b1;
      end
      if (chance(pair_pct)) begin
        int unsigned sizes[4] = '{1, 2, 4, vec_bytes};
        int unsigned bytes = sizes[pick(4)];
        int          reg_num;
        pair_areg   = pick(4);
        pair_offset = hot_offset(bytes);
        pair_bytes  = bytes;
        reg_num     = bytes == vec_bytes ? pick_src(RegV, NumVregs) : pick_src(RegR, NumSregs);
        if (reg_num < 0) return 1'b0;
        ops.push_back(guarded(access(1'b1, bytes, reg_num, pair_areg, pair_offset, slot)));
        pair_open = 1'b1;
        pair_age  = 0;
        pair_pc   = prog.pc();
        return 1'b1;
      end
      return super.mem_op(slot, ops, writes, lats);
    endfunction
  endclass

  // Every thread random on the same few banks, with DMA traffic on them
  function automatic gj_lsu_case random_case(gj_cfg_t cfg, int unsigned seed);
    gj_lsu_case lc = new($sformatf("lsu_random seed %0d", seed));
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      gj_lsu_gen    gen = new(cfg, seed, t);
      byte unsigned bytes                        [$];
      gen.body_bundles = 250;
      gen.mem_pct      = 70;
      gen.dual_mem     = 1'b1;
      lc.run.add(t, gen.build());
      gen.data_image(bytes);

      // Only the blocks around A0 and A1 are read, and the models check that
      lc.run.image.add(gen.data_base, bytes[0:4095]);
      lc.run.image.add(gen.data_base + gen.data_bytes / 2 - 2048,
                       bytes[gen.data_bytes/2-2048:gen.data_bytes/2+2047]);
      foreach (gen.store_pcs[i])
        lc.window("random load while its store waits", t, 16'(gen.store_pcs[i]),
                  16'(gen.load_pcs[i]), line_of(cfg, gen.store_at[i]),
                  line_mask(cfg, gen.store_at[i], gen.store_size[i], line_of(cfg, gen.store_at[i])),
                  0, 1000);
    end

    // Inbound into free space after thread 0's dump area, outbound over its hot lines
    lc.dma_traffic(1'b1, cfg.dmem_bytes / 8 + 4096, 4096, 1'b1, 1024 - vbytes(cfg),
                   4 * vbytes(cfg));
    lc.latency_min = 2;
    lc.latency_max = 8;
    lc.start_delay = 0;
    return lc;
  endfunction

  // Model every thread of a case alone, reading only loaded or stored bytes
  function automatic void model_case(gj_sys_env env, gj_lsu_case lc, string tag, string noun,
                                     output bit loaded[], output bit written[],
                                     output byte unsigned expected[]);
    gj_cfg_t      cfg = env.cfg;
    byte unsigned image[];
    loaded = new[cfg.dmem_bytes];
    written = new[cfg.dmem_bytes];
    image = new[cfg.dmem_bytes];
    expected = new[cfg.dmem_bytes];
    foreach (lc.run.image.addr[i])
      foreach (lc.run.image.bytes[i][k]) begin
        int unsigned at = (lc.run.image.addr[i] + k) % cfg.dmem_bytes;
        loaded[at]   = 1'b1;
        image[at]    = lc.run.image.bytes[i][k];
        expected[at] = image[at];
      end

    foreach (lc.run.progs[t]) begin
      gj_ref_thread model;
      if (lc.run.progs[t] == null) continue;
      model = new(cfg, t);
      if (lc.own_regions[t]) foreach (model.regions[r]) model.regions[r] = lc.regions[t][r];
      model.mem = image;
      model.mem_known = loaded;
      model.load_program(lc.run.progs[t].base, lc.run.progs[t].words);
      model.pc = 16'(lc.run.progs[t].base);
      void'(model.run(lc.max_bundles));
      $display("%s: model thread %0d ran %0d bundles, state %0d, fault %0d at %h", tag, t,
               model.bundles, model.state, model.fault, model.fault_pc);
      if (model.state inside {RunLimit, RunWaiting, RunActive})
        env.fail($sformatf("model thread %0d did not stop", t));
      if (model.unknown_reads != 0)
        env.fail($sformatf("model thread %0d loads %0d bytes the %s never wrote, the first at %h",
                           t, model.unknown_reads, noun, model.first_unknown));
      for (int unsigned a = 0; a < cfg.dmem_bytes; a++)
      if (model.mem_written[a]) begin
        if (written[a])
          env.fail($sformatf("two threads store to byte %h, so the %s is not comparable", a, noun));
        written[a]  = 1'b1;
        expected[a] = model.mem[a];
      end
      lc.run.models[t] = model;
    end
  endfunction

  // Abort the case's DMA channels and check that they ran until the threads ended
  task automatic stop_dma(gj_sys_env env, gj_lsu_case lc);
    for (int unsigned c = 0; c < 2; c++) begin
      logic [31:0] dma_status;
      if (c == 0 && !lc.dma_in || c == 1 && !lc.dma_out) continue;
      reg_rd(env, dreg(c, DmaStatus), dma_status);
      if (!dma_status[0])
        env.fail($sformatf("DMA channel %0d ended before the threads, status %h", c, dma_status));
      reg_wr(env, dreg(c, DmaCtrl), 32'h2);
      for (int unsigned poll = 0; poll < 200 && dma_status[0]; poll++) begin
        env.clocks(10);
        reg_rd(env, dreg(c, DmaStatus), dma_status);
      end
      if (dma_status[0]) env.fail($sformatf("DMA channel %0d did not stop after abort", c));
    end
  endtask

  // Give the case's threads back the open region that reset leaves
  task automatic open_regions(gj_sys_env env, gj_lsu_case lc);
    foreach (lc.own_regions[t])
      if (lc.own_regions[t] && t < env.cfg.threads) begin
        gj_region_t open[NumRegions];
        foreach (open[r]) open[r] = '0;
        open[0] = '{
            enable: 1'b1,
            read: 1'b1,
            write: 1'b1,
            exec: 1'b1,
            base: 32'h0,
            limit: 32'hffff_ffff
        };
        write_regions(env, t, open);
      end
  endtask

  // Run one case and compare every thread with its model
  task automatic run_lsu_case(gj_sys_env env, gj_lsu_probe probe, gj_lsu_case lc,
                              gj_window_stats stats);
    gj_cfg_t         cfg = env.cfg;
    bit              loaded      [];
    bit              written     [];
    byte unsigned    expected    [];
    logic     [31:0] replays;
    logic     [31:0] wait_max;
    logic     [31:0] status;
    bit              dma_on = lc.dma_in || lc.dma_out;
    longint unsigned started;

    $display("lsu: case %s, %0d threads", lc.name, $countones(lc.run.mask));
    model_case(env, lc, "lsu", "case", loaded, written, expected);

    // Load, set regions and counters, start the DMA
    load_run(env, lc.run);
    foreach (lc.own_regions[t])
      if (lc.own_regions[t] && t < cfg.threads) write_regions(env, t, lc.regions[t]);
    foreach (lc.issue_share[t])
      if (lc.issue_share[t] != 0 && t < cfg.threads)
        reg_wr(env, treg(t, RegIssueShare), 32'(lc.issue_share[t]));
    reg_wr(env, RegPerfCtrl, 32'h1);
    if (dma_on) probe.memory_pace(lc.latency_min, lc.latency_max);
    if (lc.dma_in) dma_go(env, 0, 1'b0, lc.dma_in_local, lc.dma_in_row);
    if (lc.dma_out) dma_go(env, 1, 1'b1, lc.dma_out_local, lc.dma_out_row);
    env.trace_clear();
    probe.clear();

    // Other threads first, so that thread 0 meets their traffic
    for (int unsigned t = 1; t < cfg.threads; t++)
      if (lc.run.progs[t] != null) start_thread(env, t, 16'(lc.run.progs[t].base));
    env.clocks(lc.start_delay);
    start_thread(env, 0, 16'(lc.run.progs[0].base));
    started = env.now();
    wait_halted(env, lc.run.mask, 400000);
    $display("lsu: threads halted after %0d cycles", env.now() - started);

    // Stop the DMA and say whether it ran throughout
    stop_dma(env, lc);

    // Halt causes and commit traces
    foreach (lc.run.models[t]) begin
      gj_ref_thread model = lc.run.models[t];
      if (model == null) continue;
      if (model.state == RunFaulted) begin
        expect_halt(env, t, ReasonFault, model.fault, "fault");
        reg_expect(env, treg(t, RegFaultPc), 32'(model.fault_pc), "FAULT_PC");
      end else begin
        // The cause field of a thread restarted after a fault keeps the old cause
        int unsigned state;
        int unsigned reason;
        int unsigned cause;
        thread_status(env, t, state, reason, cause);
        if (state != StateHalted || reason != ReasonHaltOp)
          env.fail($sformatf("thread %0d ended in state %0d, reason %0d, not halted by HALT", t,
                             state, reason));
      end
      void'(compare_thread(env, t, model));
    end

    // Data memory, every loaded or stored byte
    compare_data(env, expected, loaded, written);

    // Replays and windows
    reg_rd(env, RegReplays, replays);
    reg_rd(env, RegWaitMax, wait_max);
    $display("lsu: %0d replayed accesses, longest wait %0d cycles", replays, wait_max);
    if (lc.expect_replays && replays == 0)
      env.fail("no access replayed, so the case missed its conflicts");
    measure_windows(env, probe, lc, stats);

    // Leave the regions and issue shares as reset left them
    foreach (lc.issue_share[t])
      if (lc.issue_share[t] != 0 && t < cfg.threads) reg_wr(env, treg(t, RegIssueShare), 32'h0);
    open_regions(env, lc);
    $display("lsu: case %s done, %0d errors so far", lc.name, env.errors);
  endtask

  task automatic write_regions(gj_sys_env env, int unsigned thread,
                               gj_region_t regions[NumRegions]);
    foreach (regions[r]) begin
      reg_wr(env, treg(thread, RegRegionBase + 16'(16 * r)), regions[r].base);
      reg_wr(env, treg(thread, RegRegionBase + 16'(16 * r + 4)), regions[r].limit);
      reg_wr(env, treg(thread, RegRegionBase + 16'(16 * r + 8)),
             {28'h0, regions[r].exec, regions[r].write, regions[r].read, regions[r].enable});
    end
  endtask

  // Repeat one row at one place until aborted
  task automatic dma_go(gj_sys_env env, int unsigned channel, bit outbound, logic [31:0] local_addr,
                        int unsigned row_bytes);
    reg_wr(env, dreg(channel, DmaSysLo), 32'h0010_0000 + 32'h1_0000 * channel);
    reg_wr(env, dreg(channel, DmaSysHi), 32'h0);
    reg_wr(env, dreg(channel, DmaLocal), local_addr);
    reg_wr(env, dreg(channel, DmaSize), {16'hffff, 16'(row_bytes)});
    reg_wr(env, dreg(channel, DmaSysStride), 32'h0);
    reg_wr(env, dreg(channel, DmaLocalStride), 32'h0);
    reg_wr(env, dreg(channel, DmaCtrl), {16'h0, 8'd15, 5'h0, outbound, 2'b01});
  endtask

  task automatic compare_data(gj_sys_env env, byte unsigned expected[], bit loaded[],
                              bit written[]);
    int unsigned bad = 0;
    int unsigned compared = 0;
    for (int unsigned a = 0; a < env.cfg.dmem_bytes; a += 4096) begin
      byte unsigned back   [$];
      bit           touched = 1'b0;
      for (int unsigned k = a; k < a + 4096 && !touched; k++) touched = loaded[k] || written[k];
      if (!touched) continue;
      env.read_data(a, 4096, back);
      for (int unsigned k = 0; k < 4096; k++) begin
        if (!loaded[a+k] && !written[a+k]) continue;
        compared++;
        if (back[k] !== expected[a+k]) begin
          bad++;
          if (bad <= 10)
            env.fail($sformatf("data memory %h: %h, expected %h", a + k, back[k], expected[a+k]));
        end
      end
    end
    $display("lsu: %0d data bytes compared, %0d wrong", compared, bad);
  endtask

  // Bank write of each window's store against the commit of the younger bundle
  task automatic measure_windows(gj_sys_env env, gj_lsu_probe probe, gj_lsu_case lc,
                                 gj_window_stats stats);
    foreach (lc.windows[w]) begin
      gj_window_t             win = lc.windows[w];
      longint unsigned        commit_cycles[$];
      logic            [15:0] commit_pcs   [$];
      longint unsigned        store_cycles [$];
      int unsigned            store_lines  [$];
      logic            [63:0] store_masks  [$];
      longint unsigned        kill_cycles  [$];
      longint unsigned        start;
      longint unsigned        reference;
      int                     anchor = -1;
      int                     follow = -1;
      int                     kill = -1;
      int                     write = -1;
      int                     other = -1;
      int                     distance;
      bit                     hit;
      probe.commits(win.thread, commit_cycles, commit_pcs);
      probe.stores(win.thread, store_cycles, store_lines, store_masks);
      probe.kills(win.thread, kill_cycles);
      foreach (commit_pcs[i])
        if (anchor < 0 && commit_pcs[i] == win.anchor_pc) anchor = i;
      if (anchor >= 0)
        for (int i = anchor; i < commit_pcs.size() && follow < 0; i++)
          if (commit_pcs[i] == win.follow_pc) follow = i;
      if (anchor >= 0 && win.to_kill)
        foreach (kill_cycles[i])
          if (kill < 0 && kill_cycles[i] > commit_cycles[anchor]) kill = i;

      // Skip bank writes of older bundles in a kill window. The anchor's own store writes its
      // bank one cycle after its EX2 at the earliest, because the bank inputs are registered.
      if (anchor >= 0) start = commit_cycles[anchor] + (win.to_kill ? 1 : 0);
      if (anchor >= 0)
        foreach (store_cycles[i]) begin
          if (store_cycles[i] < start) continue;
          if (write < 0 && store_lines[i] == win.line && (store_masks[i] & win.mask) != 0)
            write = i;
          if (other < 0 && win.other_line >= 0 && store_lines[i] == win.other_line) other = i;
        end
      if (anchor < 0 || follow < 0 || write < 0 || (win.to_kill && kill < 0)) begin
        stats.lost(win.kind);
        continue;
      end
      reference = win.to_kill ? kill_cycles[kill] : commit_cycles[follow];
      distance = int'(store_cycles[write]) - int'(reference);
      hit = distance >= win.lo && distance <= win.hi;
      if (win.other_line >= 0)
        hit = hit && other >= 0 && store_cycles[other] < store_cycles[write];
      stats.add(win.kind, distance, hit);
    end
  endtask

  // Host bursts on a bank that every thread keeps busy
  //
  // The host is the last requester of a bank and is forced through after losing 15 cycles
  // running, so each beat may take at most 15 cycles longer than on an idle bank.
  localparam int unsigned HostLine = 3840;
  localparam int unsigned HostBursts = 6;
  localparam int unsigned HostRounds = 400;
  localparam int unsigned HostLostLimit = 15;

  task automatic timed_host_write(input gj_sys_env env, input logic [31:0] addr,
                                  input beat_t data[$], output longint unsigned cycles);
    logic [7:0] strb[$];
    logic [1:0] resp;
    longint unsigned start;
    foreach (data[n]) strb.push_back(8'hff);
    start = env.now();
    env.host_write(addr, AxiIncr, 3'd3, data, strb, resp);
    cycles = env.now() - start;
    if (resp != AxiOkay) env.fail($sformatf("host write at %h answered %0d", addr, resp));
  endtask

  task automatic timed_host_read(input gj_sys_env env, input logic [31:0] addr,
                                 input int unsigned beats, output beat_t data[$],
                                 output longint unsigned cycles);
    logic [1:0] resp;
    longint unsigned start;
    start = env.now();
    env.host_read(addr, AxiIncr, 3'd3, beats, data, resp);
    cycles = env.now() - start;
    if (resp != AxiOkay) env.fail($sformatf("host read at %h answered %0d", addr, resp));
  endtask

  task automatic host_starve(gj_sys_env env, int unsigned seed);
    gj_cfg_t         cfg = env.cfg;
    gj_run           run = new();
    int unsigned     beats = vbytes(cfg) / 8;
    logic     [31:0] line_start = line_addr(cfg, HostLine + HotBank);
    logic     [31:0] host_addr = DmemWindow + line_start;
    logic     [31:0] state = 32'h5bd1_e995 ^ (seed * 32'd2654435761);
    logic     [31:0] replays;
    beat_t           data [$];
    beat_t           back [$];
    bit              loaded [];
    bit              written [];
    byte unsigned    expected [];
    longint unsigned idle_write;
    longint unsigned idle_read;
    longint unsigned cycles;
    longint unsigned worst_write = 0;
    longint unsigned worst_read = 0;
    longint unsigned limit_write;
    longint unsigned limit_read;

    $display("lsu: case lsu_host_starve seed %0d, %0d threads on bank %0d, %0d-beat host bursts",
             seed, cfg.threads, HotBank, beats);

    // Hammer the bank from every thread and model each alone
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      run.add(t, hammer_program(cfg, t, HotBank, HostRounds, 0));
      hammer_image(cfg, run.image, t, HotBank, 100 * seed + t);
    end
    run.model_all(cfg);
    load_run(env, run);

    // Time one write and one read on the idle bank
    env.host_pace(0, 100);
    for (int unsigned n = 0; n < beats; n++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      data.push_back({state, ~state ^ 32'(n)});
    end
    timed_host_write(env, host_addr, data, idle_write);
    timed_host_read(env, host_addr, beats, back, idle_read);
    if (back != data) env.fail("host read on the idle bank differs from the write");
    limit_write = idle_write + HostLostLimit * beats;
    limit_read = idle_read + HostLostLimit * beats;
    $display("lsu: idle bank, write %0d cycles, read %0d cycles, limits %0d and %0d", idle_write,
             idle_read, limit_write, limit_read);

    // Start the threads and let their replay buffers fill
    reg_wr(env, RegPerfCtrl, 32'h1);
    start_run(env, run);
    env.clocks(200);

    // Write and read the line while the threads run
    for (int unsigned b = 0; b < HostBursts; b++) begin
      data.delete();
      for (int unsigned n = 0; n < beats; n++) begin
        state = state * 32'd1664525 + 32'd1013904223;
        data.push_back({~state, state + 32'(b)});
      end
      timed_host_write(env, host_addr, data, cycles);
      if (cycles > worst_write) worst_write = cycles;
      if (cycles > limit_write)
        env.fail($sformatf("host write %0d took %0d cycles, over %0d", b, cycles, limit_write));
      timed_host_read(env, host_addr, beats, back, cycles);
      if (cycles > worst_read) worst_read = cycles;
      if (cycles > limit_read)
        env.fail($sformatf("host read %0d took %0d cycles, over %0d", b, cycles, limit_read));
      if (back != data) env.fail($sformatf("host read %0d differs from the write before it", b));
    end
    $display("lsu: busy bank, longest write %0d cycles, longest read %0d cycles", worst_write,
             worst_read);

    // Check that the bank stayed busy throughout
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      int unsigned st;
      int unsigned reason;
      int unsigned cause;
      thread_status(env, t, st, reason, cause);
      if (st != StateRunning)
        env.fail($sformatf("thread %0d stopped before the host bursts ended, so the bank was idle", t));
    end
    if (worst_write <= idle_write + beats || worst_read <= idle_read + beats)
      env.fail("the host bursts were barely delayed, so the case missed its contention");

    // Compare the threads and the memory with the model
    wait_halted(env, run.mask, 400000);
    env.host_pace(30, 70);
    reg_rd(env, RegReplays, replays);
    $display("lsu: %0d replayed accesses", replays);
    if (replays == 0) env.fail("no access replayed, so the bank never saw a conflict");
    loaded = new[cfg.dmem_bytes];
    written = new[cfg.dmem_bytes];
    expected = new[cfg.dmem_bytes];
    foreach (run.image.addr[i])
      foreach (run.image.bytes[i][k]) begin
        int unsigned at = (run.image.addr[i] + k) % cfg.dmem_bytes;
        loaded[at]   = 1'b1;
        expected[at] = run.image.bytes[i][k];
      end
    foreach (run.models[t]) begin
      if (run.models[t] == null) continue;
      expect_halt(env, t, ReasonHaltOp, 0, $sformatf("thread %0d", t));
      void'(compare_thread(env, t, run.models[t]));
      for (int unsigned a = 0; a < cfg.dmem_bytes; a++)
        if (run.models[t].mem_written[a]) begin
          written[a]  = 1'b1;
          expected[a] = run.models[t].mem[a];
        end
    end
    foreach (data[n])
      for (int unsigned k = 0; k < 8; k++) begin
        loaded[line_start+8*n+k]   = 1'b1;
        expected[line_start+8*n+k] = data[n][8*k+:8];
      end
    compare_data(env, expected, loaded, written);
    $display("lsu: case lsu_host_starve seed %0d done, %0d errors so far", seed, env.errors);
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_lsu_cases;
    static function gj_lsu_case store_load_case(gj_cfg_t cfg, int unsigned seed, string name,
                                                bit hammers, bit dma, int unsigned busy,
                                                int unsigned pattern_mask,
                                                int unsigned iterations,
                                                int unsigned spacing = 0,
                                                int unsigned rest = 0,
                                                int unsigned dma_lines = 8);
      return gj_lsu_tests_pkg::store_load_case(cfg, seed, name, hammers, dma, busy, pattern_mask,
                                               iterations, spacing, rest, dma_lines);
    endfunction

    static function gj_lsu_case fault_case(gj_cfg_t cfg, int unsigned round, int unsigned seed);
      return gj_lsu_tests_pkg::fault_case(cfg, round, seed);
    endfunction

    static function gj_lsu_case split_case(gj_cfg_t cfg, int unsigned seed,
                                           int unsigned iterations, bit built = 1'b0);
      return gj_lsu_tests_pkg::split_case(cfg, seed, iterations, built);
    endfunction

    static function gj_lsu_case wrap_case(gj_cfg_t cfg, int unsigned seed,
                                          int unsigned iterations);
      return gj_lsu_tests_pkg::wrap_case(cfg, seed, iterations);
    endfunction

    static function gj_lsu_case slot_case(gj_cfg_t cfg, int unsigned seed,
                                          int unsigned iterations);
      return gj_lsu_tests_pkg::slot_case(cfg, seed, iterations);
    endfunction

    static function gj_lsu_case region_case(gj_cfg_t cfg, int unsigned round,
                                            int unsigned seed);
      return gj_lsu_tests_pkg::region_case(cfg, round, seed);
    endfunction

    static function gj_lsu_case random_case(gj_cfg_t cfg, int unsigned seed);
      return gj_lsu_tests_pkg::random_case(cfg, seed);
    endfunction

    static task run_lsu_case(gj_sys_env env, gj_lsu_probe probe, gj_lsu_case lc,
                             gj_window_stats stats);
      gj_lsu_tests_pkg::run_lsu_case(env, probe, lc, stats);
    endtask

    static task host_starve(gj_sys_env env, int unsigned seed);
      gj_lsu_tests_pkg::host_starve(env, seed);
    endtask
  endclass

  // Test by name
  task automatic run_lsu_test(input string name, input gj_sys_env env, input gj_lsu_probe probe,
                              input int seed, output bit known);
    gj_window_stats stats = new();
    gj_cfg_t        cfg = env.cfg;
    known = 1'b1;
    case (name)
      "lsu_store_load": begin
        stats.need("load 1 bundle after a waiting store");
        stats.need("load 2 bundles after a waiting store");
        gj_lsu_cases::run_lsu_case(
            env, probe, gj_lsu_cases::store_load_case(cfg, seed, name, 1'b1, 1'b0, 0, 7'h7f, 56),
            stats);
      end
      "lsu_dma_store_load": begin
        stats.need("load 1 bundle after a waiting store");
        stats.need("load 2 bundles after a waiting store");
        gj_lsu_cases::run_lsu_case(
            env, probe, gj_lsu_cases::store_load_case(cfg, seed, name, 1'b0, 1'b1, 2, 7'h7f, 42),
            stats);
      end
      "lsu_forward_grant": begin
        stats.need("forward in the store's grant cycle");
        gj_lsu_cases::run_lsu_case(
            env, probe,
            gj_lsu_cases::store_load_case(cfg, seed, name, 1'b1, 1'b1, 0, 7'h0f, 64, 6, 2),
            stats);
      end
      "lsu_wrap_regions":
        for (int unsigned round = 0; round < 7; round++)
          gj_lsu_cases::run_lsu_case(env, probe, gj_lsu_cases::region_case(cfg, round, seed),
                                     stats);
      "lsu_overload": begin
        // Three hammer threads and both DMA streams on the hot bank, no idle bundles
        stats.need("load 1 bundle after a waiting store");
        gj_lsu_cases::run_lsu_case(
            env, probe,
            gj_lsu_cases::store_load_case(cfg, seed, name, 1'b1, 1'b1, 0, 7'h0f, 64, 0, 0, 1),
            stats);
      end
      "lsu_fault_kill": begin
        int unsigned built = 0;
        stats.need(KillWaitWindow);
        stats.need(KillGrantWindow);
        for (int unsigned round = 0; round < FaultRounds; round++) begin
          gj_lsu_case  lc = gj_lsu_cases::fault_case(cfg, round, seed);
          int unsigned earlier_hits = stats.hits[KillGrantWindow];
          gj_lsu_cases::run_lsu_case(env, probe, lc, stats);
          if (round < FaultBuiltRounds && lc.windows.size() != 0) begin
            built++;
            if (stats.hits[KillGrantWindow] == earlier_hits)
              env.fail($sformatf("round %0d missed the kill cycle that it was built to hit",
                                 round));
          end
        end
        $display("lsu: grant in the kill cycle in %0d of %0d rounds, %0d built to hit",
                 stats.hits[KillGrantWindow], FaultRounds, built);
      end
      "lsu_split": begin
        gj_lsu_case  lc = gj_lsu_cases::split_case(cfg, seed, 20, 1'b1);
        int unsigned earlier[string];
        int unsigned built[string];
        stats.need(SplitStoreWindow);
        stats.need(SplitLoadWindow);

        // Require every window of the built case, then run the traffic case beside the hammers
        foreach (lc.windows[w]) begin
          if (!built.exists(lc.windows[w].kind)) built[lc.windows[w].kind] = 0;
          built[lc.windows[w].kind]++;
        end
        foreach (built[kind]) earlier[kind] = stats.hits[kind];
        gj_lsu_cases::run_lsu_case(env, probe, lc, stats);
        foreach (built[kind]) begin
          $display("lsu: built case hit '%s' %0d of %0d times", kind,
                   stats.hits[kind] - earlier[kind], built[kind]);
          if (stats.hits[kind] - earlier[kind] != built[kind])
            env.fail($sformatf("built case hit '%s' %0d of the %0d times it was built to", kind,
                               stats.hits[kind] - earlier[kind], built[kind]));
        end
        gj_lsu_cases::run_lsu_case(env, probe, gj_lsu_cases::split_case(cfg, seed, 40), stats);
      end
      "lsu_wrap_top": begin
        stats.need("wrapping access after a waiting store");
        gj_lsu_cases::run_lsu_case(env, probe, gj_lsu_cases::wrap_case(cfg, seed, 40), stats);
      end
      "lsu_slot_overlap": begin
        stats.need("same-bundle pair with its store waiting");
        gj_lsu_cases::run_lsu_case(env, probe, gj_lsu_cases::slot_case(cfg, seed, 36), stats);
      end
      "lsu_host_starve": gj_lsu_cases::host_starve(env, seed);
      "lsu_random": begin
        stats.need("random load while its store waits");
        gj_lsu_cases::run_lsu_case(env, probe, gj_lsu_cases::random_case(cfg, seed), stats);
      end
      default: known = 1'b0;
    endcase
    if (known) stats.report(env);
  endtask

endpackage
