// Gwangju-DSP top-level testbench

module tb_top;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_kernels_pkg::*;

`ifdef GJ_SMALL
  localparam gj_cfg_t Cfg = GjSmallCfg;
  typedef gj_dma_req_small_t dma_req_t;
  typedef gj_dma_rsp_small_t dma_rsp_t;
`else
  localparam gj_cfg_t Cfg = GjLargeCfg;
  typedef gj_dma_req_large_t dma_req_t;
  typedef gj_dma_rsp_large_t dma_rsp_t;
`endif

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBytes = Cfg.vec_bits / 8;

  // Host windows
  localparam logic [31:0] PmemWindow = 32'h0000_0000;
  localparam logic [31:0] DmemWindow = 32'h0010_0000;

  // APB register map
  localparam logic [15:0] RegThreadBase = 16'h1000;
  localparam logic [15:0] RegThreadStride = 16'h0400;
  localparam logic [15:0] RegStartPc = 16'h0000;
  localparam logic [15:0] RegRunCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegFaultPc = 16'h000c;
  localparam logic [15:0] RegImask = 16'h0014;
  localparam logic [15:0] RegVector = 16'h001c;
  localparam logic [15:0] RegEventCause = 16'h0020;
  localparam logic [15:0] RegRegionBase = 16'h0080;
  localparam logic [15:0] RegPerfStall = 16'h0048;
  localparam logic [31:0] RunStart = 32'h1;
  localparam logic [31:0] RunHalt = 32'h2;
  localparam logic [15:0] RegPerfCtrl = 16'h0010;
  localparam logic [15:0] RegCycleLo = 16'h0014;
  localparam logic [15:0] RegDmaBeats = 16'h001c;
  localparam logic [15:0] RegIssueStall = 16'h0020;
  localparam logic [15:0] RegReplays = 16'h0024;
  localparam logic [15:0] RegWaitShort = 16'h0028;
  localparam logic [15:0] RegWaitMid = 16'h002c;
  localparam logic [15:0] RegWaitLong = 16'h0030;
  localparam logic [15:0] RegWaitMax = 16'h0034;
  localparam logic [15:0] RegBankConflicts = 16'h0038;
  localparam logic [15:0] RegPerfOps = 16'h0044;
  localparam logic [15:0] RegDmaWindow = 16'h8000;
  localparam int unsigned StatusStateLsb = 0;
  localparam int unsigned StatusCauseLsb = 4;

  logic                          clk;
  logic                          rst_n;

  dma_req_t                      dma_req;
  dma_rsp_t                      dma_rsp;
  gj_host_req_t                  host_req;
  gj_host_rsp_t                  host_rsp;
  gj_apb_req_t                   apb_req;
  gj_apb_rsp_t                   apb_rsp;
  logic            [NumIrqs-1:0] irq;
  logic            [Threads-1:0] events;

  longint unsigned               cycle = 0;
  longint unsigned               watchdog_limit = 2_000_000;
  int unsigned                   errors = 0;

  // Clock at 400 MHz
  initial clk = 1'b0;
  always #1250ps clk = ~clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

`define GJ_TB_DUT gj_dsp #(.Cfg(Cfg), .dma_req_t(dma_req_t), .dma_rsp_t(dma_rsp_t))
`include "dv/tb/gj_tb_wiring.svh"

  gj_pmem_mon u_pmem_mon (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (u_dut.u_fetch.u_pmem.req_i),
      .we_i   (u_dut.u_fetch.u_pmem.we_i),
      .addr_i (u_dut.u_fetch.u_pmem.addr_i),
      .wdata_i(u_dut.u_fetch.u_pmem.wdata_i)
  );

  gj_trace_mon #(
      .Threads(Threads),
      .VecBits(Cfg.vec_bits)
  ) u_trace (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  gj_lsu_mon #(
      .Threads (Threads),
      .VecBytes(VecBytes)
  ) u_lsu_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  gj_fwd_mon #(
      .Threads(Threads)
  ) u_fwd_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  gj_credit_mon #(
      .Threads  (Threads),
      .VecBytes (VecBytes),
      .DmemBytes(Cfg.dmem_bytes)
  ) u_credit_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  gj_queue_mon #(
      .Threads  (Threads),
      .VecBytes (VecBytes),
      .DmemBytes(Cfg.dmem_bytes)
  ) u_queue_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  gj_wait_mon #(
      .Threads(Threads)
  ) u_wait_mon (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // Reset
  task automatic apply_reset(int unsigned cycles = 8);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Reach the port models and run_case through one object, because Verilator copies a module
  // task into every place that calls it and the copies make its build many times longer
  class tb_calls;
    task apb_write(input logic [15:0] addr, input logic [31:0] value, output logic error);
      u_apb.write(addr, value, error);
    endtask

    task apb_read(input logic [15:0] addr, output logic [31:0] value, output logic error);
      u_apb.read(addr, value, error);
    endtask

    task host_write_bytes(input logic [31:0] addr, input byte unsigned bytes[$],
                          output logic [1:0] resp);
      u_host.write_bytes(addr, bytes, resp);
    endtask

    task host_read_bytes(input logic [31:0] addr, input int unsigned count,
                         output byte unsigned bytes[$], output logic [1:0] resp);
      u_host.read_bytes(addr, count, bytes, resp);
    endtask

    task run_case(gj_test_case tc);
      tb_top.run_one_case(tc);
    endtask

    // Keep the case packages, the kernel cases and the built cases out of the main block, so
    // that their C++ lands in functions of their own
    task package_case(input string name, input int seed, output bit taken);
      tb_top.run_package_case(name, seed, taken);
    endtask

    task built_case(string name, int seed);
      tb_top.run_built_case(name, seed);
    endtask

    task kernel_case(string name, int seed);
      tb_top.kernel_test(name, seed);
    endtask

    // Build the kernel programs here, once, rather than in every task that asks for them
    function gj_kernel_case build_kernel(string name, int seed, string outdir);
      return gj_kernels_pkg::kernel_case(name, Cfg, seed, outdir);
    endfunction

    function gj_kernel_case build_replay(int seed, int unsigned rounds);
      return gj_kernels_pkg::replay_case(Cfg, seed, rounds);
    endfunction
  endclass

  tb_calls calls = new();

  // Program and data memory through the host port
  task automatic load_program(gj_program prog);
    packet_t            packets[$];
    byte unsigned       bytes  [$];
    logic         [1:0] resp;
    prog.pack(packets);
    foreach (packets[p])
      for (int unsigned k = 0; k < PacketBits / 8; k++) bytes.push_back(packets[p][8*k+:8]);
    calls.host_write_bytes(PmemWindow + (prog.base / 32) * 32, bytes, resp);
    if (resp != AxiOkay) fail($sformatf("program load at %h answered %0d", prog.base, resp));
  endtask

  task automatic load_data(logic [31:0] addr, byte unsigned bytes[$]);
    logic [1:0] resp;
    calls.host_write_bytes(DmemWindow + addr, bytes, resp);
    if (resp != AxiOkay) fail($sformatf("data load at %h answered %0d", addr, resp));
  endtask

  task automatic read_data(logic [31:0] addr, int unsigned count, output byte unsigned bytes[$]);
    logic [1:0] resp;
    calls.host_read_bytes(DmemWindow + addr, count, bytes, resp);
    if (resp != AxiOkay) fail($sformatf("data read at %h answered %0d", addr, resp));
  endtask

  // Thread control through APB
  task automatic reg_write(logic [15:0] addr, logic [31:0] value);
    logic error;
    calls.apb_write(addr, value, error);
    if (error) fail($sformatf("APB write %h answered PSLVERR", addr));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] value);
    logic error;
    calls.apb_read(addr, value, error);
    if (error) fail($sformatf("APB read %h answered PSLVERR", addr));
  endtask

  task automatic start_thread(int unsigned thread, logic [15:0] pc);
    reg_write(RegThreadBase + RegThreadStride * thread + RegStartPc, 32'(pc));
    reg_write(RegThreadBase + RegThreadStride * thread + RegRunCtrl, RunStart);
  endtask

  // Poll until every thread in the mask has halted
  task automatic wait_halted(logic [MaxThreads-1:0] mask, longint unsigned max_cycles,
                             output logic [31:0] status[MaxThreads]);
    longint unsigned start = cycle;
    logic [MaxThreads-1:0] done = '0;
    while ((done & mask) != mask) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        if (mask[t] && !done[t]) begin
          reg_read(RegThreadBase + RegThreadStride * t + RegStatus, status[t]);
          done[t] = status[t][StatusStateLsb+:2] == 2'd0;
        end
      end
      if (cycle - start > max_cycles) begin
        fail($sformatf("threads %b did not halt within %0d cycles", mask & ~done, max_cycles));
        return;
      end
      repeat (20) @(posedge clk);
    end
  endtask

  task automatic run_case(gj_test_case tc);
    calls.run_case(tc);
  endtask

  // Run a test case and compare every thread with the reference model
  task automatic run_one_case(gj_test_case tc);
    gj_ref_thread                  models    [MaxThreads];
    logic         [          31:0] status    [MaxThreads];
    logic         [MaxThreads-1:0] mask = '0;
    byte unsigned                  image     [        ];
    bit                            loaded    [        ];
    byte unsigned                  back      [         $];

    $display("tb_top: case %s, %0d threads", tc.name, tc.thread_count());

    // Build the expected run of every thread alone
    image  = new[Cfg.dmem_bytes];
    loaded = new[Cfg.dmem_bytes];
    foreach (tc.data_addr[i])
      for (int unsigned k = 0; k < tc.data[i].size(); k++) begin
        image[(tc.data_addr[i]+k)%Cfg.dmem_bytes]  = tc.data[i][k];
        loaded[(tc.data_addr[i]+k)%Cfg.dmem_bytes] = 1'b1;
      end
    for (int unsigned t = 0; t < Threads; t++) begin
      if (tc.progs[t] == null) continue;
      mask[t] = 1'b1;
      models[t] = new(Cfg, t);
      models[t].mem = image;
      if (tc.loaded_reads_only) models[t].mem_known = loaded;
      models[t].load_program(tc.progs[t].base, tc.progs[t].words);
      models[t].pc = 16'(tc.progs[t].base);
      void'(models[t].run(tc.max_bundles));
      $display("tb_top: model thread %0d ran %0d bundles, state %0d", t, models[t].bundles,
               models[t].state);
      if (models[t].state inside {RunLimit, RunWaiting})
        fail($sformatf("model thread %0d did not halt", t));
      if (models[t].unknown_reads != 0)
        fail($sformatf(
             "model thread %0d loads %0d bytes that the case never wrote, the first at %h",
             t,
             models[t].unknown_reads,
             models[t].first_unknown
             ));
      if (models[t].unmodeled)
        $display("tb_top: thread %0d reads state the model does not predict", t);
    end

    // Load, start and wait
    for (int unsigned t = 0; t < Threads; t++) if (mask[t]) load_program(tc.progs[t]);
    foreach (tc.data_addr[i]) load_data(tc.data_addr[i], tc.data[i]);
    u_trace.clear();
    if (tc.expect_replays) reg_write(RegPerfCtrl, 32'h1);
    before_start(tc);
    for (int unsigned t = 0; t < Threads; t++) if (mask[t]) start_thread(t, 16'(tc.progs[t].base));
    after_start(tc);
    wait_halted(mask, tc.max_cycles, status);
    after_halt(tc);

    // Compare halt causes and traces
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [2:0] cause;
      if (!mask[t]) continue;
      cause = status[t][StatusCauseLsb+:3];
      if (models[t].state == RunFaulted && cause != models[t].fault)
        fail($sformatf("thread %0d halted with cause %0d, model %0d", t, cause, models[t].fault));
      if (models[t].state == RunHalted && cause != FaultNone)
        fail($sformatf("thread %0d faulted with cause %0d, model halted", t, cause));
      errors += u_trace.compare(t, models[t]);
    end

    // Check that the case reached a replay
    if (tc.expect_replays) begin
      logic [31:0] replays;
      reg_read(RegReplays, replays);
      $display("tb_top: %0d replayed accesses", replays);
      if (replays == 0) fail("no access replayed, so the case missed its replay");
    end

    // Latency-honoring code alone must not stall on the scoreboard
    if (tc.zero_stall) begin
      for (int unsigned t = 0; t < Threads; t++) begin
        logic [31:0] stalls;
        if (!mask[t]) continue;
        stall_cycles(t, stalls);
        $display("tb_top: thread %0d scoreboard stall cycles %0d", t, stalls);
        if (stalls != 0)
          fail($sformatf("thread %0d stalled %0d cycles on the scoreboard", t, stalls));
      end
    end

    // Compare every loaded or written byte of the data memory
    for (int unsigned a = 0; a < Cfg.dmem_bytes; a += 4096) begin
      bit touched = 1'b0;
      for (int unsigned k = a; k < a + 4096; k++) begin
        if (loaded[k]) touched = 1'b1;
        for (int unsigned t = 0; t < Threads; t++)
        if (mask[t] && models[t].mem_written[k]) touched = 1'b1;
      end
      if (!touched) continue;
      read_data(a, 4096, back);
      for (int unsigned k = 0; k < 4096; k++) begin
        byte unsigned expected = image[a+k];
        bit           known = loaded[a+k];
        for (int unsigned t = 0; t < Threads; t++)
        if (mask[t] && models[t].mem_written[a+k]) begin
          expected = models[t].mem[a+k];
          known    = 1'b1;
        end
        if (known && back[k] !== expected) begin
          fail($sformatf("data memory %h: %h, expected %h", a + k, back[k], expected));
          if (errors > 20) return;
        end
      end
    end
    $display("tb_top: case %s compared, %0d errors", tc.name, errors);
  endtask

  // Scoreboard stall cycles of a thread from the performance counter
  task automatic stall_cycles(int unsigned thread, output logic [31:0] value);
    reg_read(RegThreadBase + RegThreadStride * thread + RegPerfStall, value);
  endtask

  // Hand the configuration to super.new through a variable, because Verilator 5.052 uses the
  // temporary of a wide constant argument there before declaring it
  gj_cfg_t sys_cfg = Cfg;

  // Port services for the system cases
  class tb_sys_env extends gj_sys_tests_pkg::gj_sys_env;
    function new();
      super.new(sys_cfg);
    endfunction

    virtual task apb(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error);
      u_apb.transfer(addr, write, wdata, strb, rdata, error);
    endtask

    virtual task host_write(input logic [31:0] addr, input logic [1:0] burst,
                            input logic [2:0] size, input gj_sys_tests_pkg::beat_t data[$],
                            input logic [7:0] strb[$], output logic [1:0] resp);
      u_host.write(addr, burst, size, data, strb, resp);
    endtask

    virtual task host_read(input logic [31:0] addr, input logic [1:0] burst, input logic [2:0] size,
                           input int unsigned beats, output gj_sys_tests_pkg::beat_t data[$],
                           output logic [1:0] resp);
      u_host.read(addr, burst, size, beats, data, resp);
    endtask

    virtual task load_program(gj_program prog);
      tb_top.load_program(prog);
    endtask

    virtual task load_data(logic [31:0] addr, byte unsigned bytes[$]);
      tb_top.load_data(addr, bytes);
    endtask

    virtual task read_data(input logic [31:0] addr, input int unsigned count,
                           output byte unsigned bytes[$]);
      tb_top.read_data(addr, count, bytes);
    endtask

    virtual task clocks(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    virtual task irq_pulse(int unsigned line, int unsigned cycles);
      u_irq.pulse(line, cycles);
    endtask

    virtual task wait_commit(input int unsigned thread, input logic [15:0] pc,
                             input int unsigned limit, output bit seen);
      seen = 1'b0;
      repeat (limit) begin
        @(posedge clk);
        if (rst_n && u_dut.u_ctrl.trace_commit[thread] && u_dut.u_ctrl.trace_pc[thread] == pc) begin
          seen = 1'b1;
          return;
        end
      end
    endtask

    // Assert at once, release at the next clock edge
    virtual task set_reset(bit active);
      if (active) rst_n = 1'b0;
      else rst_n <= 1'b1;
    endtask

    // Assert in the nth cycle that writes the program memory, offset_ps after its edge
    virtual task reset_in_pm_write(int unsigned nth, int unsigned later, int unsigned offset_ps);
      u_pmem_mon.wait_write(nth, later, offset_ps);
      rst_n = 1'b0;
    endtask

    virtual function int unsigned pm_write_count();
      return u_pmem_mon.writes;
    endfunction

    virtual function void abandon();
      u_host.abandon();
      u_apb.abandon();
    endfunction

    virtual function void host_pace(int unsigned valid_gap_pct, int unsigned ready_pct);
      u_host.valid_gap_pct = valid_gap_pct;
      u_host.ready_pct     = ready_pct;
    endfunction

    virtual function longint unsigned now();
      return cycle;
    endfunction

    virtual function void trace_clear();
      u_trace.clear();
    endfunction

    virtual function void trace_pcs(input int unsigned thread, output logic [15:0] pcs[$]);
      pcs = u_trace.pcs[thread];
    endfunction

    virtual function void trace_writes(input int unsigned thread, input gj_kind_e kind,
                                       input int unsigned idx, output vec_t values[$]);
      values = u_trace.seen[thread][kind][idx];
    endfunction

    virtual function logic [MaxThreads-1:0] events();
      return MaxThreads'(tb_top.events);
    endfunction

    virtual function logic [15:0] port_flags();
      logic [15:0] flags = '0;
      flags[gj_sys_tests_pkg::FlagHostAwReady] = host_rsp.aw_ready;
      flags[gj_sys_tests_pkg::FlagHostWReady]  = host_rsp.w_ready;
      flags[gj_sys_tests_pkg::FlagHostArReady] = host_rsp.ar_ready;
      flags[gj_sys_tests_pkg::FlagHostBValid]  = host_rsp.b_valid;
      flags[gj_sys_tests_pkg::FlagHostRValid]  = host_rsp.r_valid;
      flags[gj_sys_tests_pkg::FlagDmaAwValid]  = dma_req.aw_valid;
      flags[gj_sys_tests_pkg::FlagDmaWValid]   = dma_req.w_valid;
      flags[gj_sys_tests_pkg::FlagDmaArValid]  = dma_req.ar_valid;
      flags[gj_sys_tests_pkg::FlagDmaRReady]   = dma_req.r_ready;
      flags[gj_sys_tests_pkg::FlagDmaBReady]   = dma_req.b_ready;
      flags[gj_sys_tests_pkg::FlagApbReady]    = apb_req.psel && apb_req.penable && apb_rsp.pready;
      return flags;
    endfunction

    virtual function void sys_poke(logic [39:0] addr, byte unsigned value);
      u_mem.poke(addr, value);
    endfunction

    virtual function byte unsigned sys_peek(logic [39:0] addr);
      return u_mem.peek(addr);
    endfunction

    virtual function void sys_errors(bit enable, logic [39:0] lo, logic [39:0] hi);
      u_mem.error_en = enable;
      u_mem.error_lo = lo;
      u_mem.error_hi = hi;
    endfunction
  endclass

  // Load-store window cases, with commit, kill and bank write cycles from the window monitor
  class tb_lsu_probe extends gj_lsu_tests_pkg::gj_lsu_probe;
    virtual function void clear();
      u_lsu_mon.clear();
    endfunction

    virtual function void commits(input int unsigned thread, output longint unsigned cycles[$],
                                  output logic [15:0] pcs[$]);
      cycles = u_lsu_mon.commit_cycles[thread];
      pcs    = u_lsu_mon.commit_pcs[thread];
    endfunction

    virtual function void stores(input int unsigned thread, output longint unsigned cycles[$],
                                 output int unsigned lines[$], output logic [63:0] masks[$]);
      cycles = u_lsu_mon.store_cycles[thread];
      lines  = u_lsu_mon.store_lines[thread];
      masks  = u_lsu_mon.store_masks[thread];
    endfunction

    virtual function void kills(input int unsigned thread, output longint unsigned cycles[$]);
      cycles = u_lsu_mon.kill_cycles[thread];
    endfunction

    virtual function void memory_pace(int unsigned latency_min, int unsigned latency_max);
      u_mem.aw_ready_pct = 100;
      u_mem.w_ready_pct  = 100;
      u_mem.ar_ready_pct = 100;
      u_mem.r_valid_pct  = 100;
      u_mem.b_valid_pct  = 100;
      u_mem.latency_min  = latency_min;
      u_mem.latency_max  = latency_max;
    endfunction
  endclass

  // Error responses of the memory model for the load return and verification cases
  function automatic void set_mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                         logic [39:0] lo, logic [39:0] hi);
    u_mem.error_en     = enable;
    u_mem.error_reads  = reads;
    u_mem.error_writes = writes;
    u_mem.error_resp   = resp;
    u_mem.error_lo     = lo;
    u_mem.error_hi     = hi;
  endfunction

  // Lane counts of the lane monitor and the memory model's beats and errors
  class tb_fwd_probe extends gj_fwd_tests_pkg::gj_fwd_probe;
    virtual function void lanes_clear();
      u_fwd_mon.clear();
    endfunction

    virtual function int unsigned lane_writes(int unsigned thread, int unsigned lane);
      return u_fwd_mon.lane_writes[thread][lane];
    endfunction

    virtual function int unsigned lane_lands(int unsigned thread, int unsigned lane);
      return u_fwd_mon.lane_lands[thread][lane];
    endfunction

    virtual function int unsigned losses(int unsigned thread);
      return u_fwd_mon.losses[thread];
    endfunction

    virtual function int unsigned full_lane_cycles();
      return u_fwd_mon.full_cycles;
    endfunction

    virtual function string lane_histograms();
      return $sformatf("lanes written %p, replays landed %p", u_fwd_mon.write_hist,
                       u_fwd_mon.land_hist);
    endfunction

    virtual function longint unsigned bus_beats();
      return u_mem.read_beats + u_mem.write_beats;
    endfunction

    virtual function void mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                     logic [39:0] lo, logic [39:0] hi);
      set_mem_errors(enable, reads, writes, resp, lo, hi);
    endfunction

    virtual function int unsigned mem_outstanding(int unsigned id);
      return channel_outstanding(id);
    endfunction
  endclass

  // Kill counts and credit stall cycles of the credit monitor
  class tb_credit_probe extends gj_credit_tests_pkg::gj_credit_probe;
    virtual function void clear(int unsigned bank);
      u_credit_mon.clear(bank);
    endfunction

    virtual function int unsigned kills(int unsigned thread);
      return u_credit_mon.kills[thread];
    endfunction

    virtual function int unsigned paired(int unsigned thread);
      return u_credit_mon.paired[thread];
    endfunction

    virtual function int unsigned contended(int unsigned thread);
      return u_credit_mon.contended[thread];
    endfunction

    virtual function longint unsigned first_contended(int unsigned thread);
      return u_credit_mon.first_contended[thread];
    endfunction

    virtual function int unsigned last_kill(int unsigned thread);
      return u_credit_mon.last_class[thread];
    endfunction

    virtual function int unsigned stalls_within(int unsigned thread, longint unsigned lo,
                                                longint unsigned hi);
      int unsigned count = 0;
      foreach (u_credit_mon.stall_cycles[thread][i])
        if (u_credit_mon.stall_cycles[thread][i] >= lo && u_credit_mon.stall_cycles[thread][i] <= hi)
          count++;
      return count;
    endfunction
  endclass

  // Accesses of the queue monitor
  class tb_queue_probe extends gj_queue_tests_pkg::gj_queue_probe;
    virtual function void clear();
      u_queue_mon.clear();
    endfunction

    virtual function void accesses(output gj_queue_tests_pkg::gj_access_t list[$]);
      list = u_queue_mon.accesses;
    endfunction

    virtual function int unsigned stray_reports();
      return u_queue_mon.loss_mismatches + u_queue_mon.unmatched_lands +
          u_queue_mon.unmatched_writes;
    endfunction

    virtual function void stalls(input int unsigned thread, output longint unsigned cycles[$]);
      cycles = u_queue_mon.stalls[thread];
    endfunction
  endclass

  class tb_cover_hooks extends gj_cover_tests_pkg::gj_cover_hooks;
    virtual function void error_response(logic [1:0] resp);
      u_mem.error_resp = resp;
    endfunction
  endclass

  // Channel whose programmed descriptor covers a system address, because a write burst's AWID
  // names a write slot and not its channel
  function automatic int write_channel(logic [39:0] addr);
    for (int c = 0; c < DmaChannels; c++) begin
      logic [39:0] low;
      logic [39:0] extent;
      low    = {u_dut.u_dma.chan_regs[c][3][7:0], u_dut.u_dma.chan_regs[c][2]};
      extent = 40'(u_dut.u_dma.chan_regs[c][5][31:16] - 1) * u_dut.u_dma.chan_regs[c][6] +
          40'(u_dut.u_dma.chan_regs[c][5][15:0]);
      // Take the offset modulo 2^40, because a transfer may wrap over the top
      if (u_dut.u_dma.chan_regs[c][5][31:16] != 0 && addr - low < extent) return c;
    end
    return -1;
  endfunction

  // Bursts of one channel still open in the memory model
  function automatic int unsigned channel_outstanding(int unsigned id);
    int unsigned count = 0;
    foreach (u_mem.ar_list[i]) if (u_mem.ar_list[i].id == id) count++;
    foreach (u_mem.aw_queue[i]) if (write_channel(u_mem.aw_queue[i].addr) == int'(id)) count++;
    foreach (u_mem.b_queue[i]) if (write_channel(u_mem.b_queue[i].addr) == int'(id)) count++;
    return count;
  endfunction

  // Memory model services of the verification cases
  class tb_verif_probe extends gj_verif_tests_pkg::gj_verif_probe;
    virtual function void mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                     logic [39:0] lo, logic [39:0] hi);
      set_mem_errors(enable, reads, writes, resp, lo, hi);
    endfunction

    virtual function void mem_log(bit enable);
      u_mem.clear_log();
      u_mem.log_en = enable;
    endfunction

    virtual function void mem_bursts(input bit writes, input int unsigned id,
                                     output logic [39:0] addrs[$], output int unsigned lens[$],
                                     output longint unsigned cycles[$]);
      addrs.delete();
      lens.delete();
      cycles.delete();
      if (writes) begin
        foreach (u_mem.aw_addrs[i])
          if (write_channel(u_mem.aw_addrs[i]) == int'(id)) begin
            addrs.push_back(u_mem.aw_addrs[i]);
            lens.push_back(u_mem.aw_lens[i]);
            cycles.push_back(u_mem.aw_cycles[i]);
          end
      end else begin
        foreach (u_mem.ar_ids[i])
          if (u_mem.ar_ids[i] == id) begin
            addrs.push_back(u_mem.ar_addrs[i]);
            lens.push_back(u_mem.ar_lens[i]);
            cycles.push_back(u_mem.ar_cycles[i]);
          end
      end
    endfunction

    virtual function void mem_done(input bit writes, input int unsigned id,
                                   output longint unsigned cycles[$]);
      cycles.delete();
      foreach (u_mem.done_ids[i])
        if (u_mem.done_writes[i] == writes &&
            (writes ? write_channel(u_mem.done_addrs[i]) == int'(id) : u_mem.done_ids[i] == id))
          cycles.push_back(u_mem.done_cycles[i]);
    endfunction

    virtual function void mem_error_log(input int unsigned id, output longint unsigned cycles[$],
                                        output logic [1:0] resps[$], output bit writes[$]);
      cycles.delete();
      resps.delete();
      writes.delete();
      foreach (u_mem.error_ids[i])
        if (u_mem.error_writes_seen[i] ? write_channel(u_mem.error_addrs[i]) == int'(id) :
            u_mem.error_ids[i] == id) begin
          cycles.push_back(u_mem.error_cycles[i]);
          resps.push_back(u_mem.error_resps[i]);
          writes.push_back(u_mem.error_writes_seen[i]);
        end
    endfunction

    virtual function int unsigned mem_outstanding(int unsigned id);
      return channel_outstanding(id);
    endfunction

    // Read the model's cycle at the falling edge after the handshake, because the model counts
    // its cycle at the rising edge that takes it
    virtual task timed_write(input logic [15:0] addr, input logic [31:0] value,
                             output logic error, output longint unsigned at);
      u_apb.write(addr, value, error);
      @(negedge clk);
      at = u_mem.cycles;
    endtask
  endclass

`include "dv/tb/gj_prot_stream_hooks.svh"
`include "dv/tb/gj_dmabuf_hooks.svh"

  // Replay buffer state for the random run-control bounds
  class tb_randctl_probe extends gj_runctl_random_pkg::gj_runctl_probe;
    virtual function bit replay_empty(int unsigned thread);
      return u_dut.u_lsu.replay_empty_o[thread];
    endfunction
  endclass

  // Run-control views of the control unit
  class tb_runctl_probe extends gj_runctl_tests_pkg::gj_runctl_probe;
    virtual function logic [1:0] state(int unsigned thread);
      return u_dut.u_ctrl.state[thread];
    endfunction

    virtual function bit command(int unsigned thread);
      return u_dut.u_ctrl.write && u_dut.u_ctrl.thread_hit
          && u_dut.u_ctrl.thread_sel == ThreadBits'(thread) && u_dut.u_ctrl.offset == 10'h004;
    endfunction

    virtual function bit withdraw(int unsigned thread);
      return u_dut.u_ctrl.ctl_withdraw[thread];
    endfunction

    virtual function bit halt_event(int unsigned thread);
      return u_dut.u_ctrl.halt_event[thread];
    endfunction

    virtual function bit replay_empty(int unsigned thread);
      return u_dut.u_ctrl.replay_empty_i[thread];
    endfunction
  endclass

  // Name up to and including its first underscore
  function automatic string name_prefix(string name);
    for (int i = 0; i < name.len(); i++) if (name[i] == "_") return name.substr(0, i);
    return "";
  endfunction

  // Run a case of a case package, chosen by the prefix of its name, and count its errors and
  // the bus models' protocol errors
  task automatic run_package_case(input string name, input int seed, output bit taken);
    tb_sys_env     env = new();
    tb_lsu_probe   lsu_probe = new();
    tb_fwd_probe   fwd_probe = new();
    tb_verif_probe verif_probe = new();
    tb_cover_hooks cover_hooks = new();
    tb_prot_probe  prot_probe = new();
    tb_stream_probe stream_probe = new();
    tb_credit_probe credit_probe = new();
    tb_randctl_probe randctl_probe = new();
    tb_runctl_probe runctl_probe = new();
    tb_queue_probe queue_probe = new();
    tb_dmabuf_probe dmabuf_probe = new();
    bit            known;
    taken = 1'b1;
    case (name_prefix(name))
      "sys_": gj_sys_tests_pkg::run_sys_case(name, env, seed, known);
      "dbg_": gj_debug_tests_pkg::run_debug_case(name, env, seed, known);
      "regs_": gj_regs_tests_pkg::run_regs_test(name, env, seed, known);
      "lsu_": gj_lsu_tests_pkg::run_lsu_test(name, env, lsu_probe, seed, known);
      "cov_": gj_cover_tests_pkg::run_cover_case(name, env, cover_hooks, seed, known);
      "fwd_": gj_fwd_tests_pkg::run_fwd_case(name, env, lsu_probe, fwd_probe, seed, known);
      "verif_": gj_verif_tests_pkg::run_verif_case(name, env, verif_probe, lsu_probe, seed, known);
      "prot_":
      gj_prot_tests_pkg::run_prot_case(name, env, lsu_probe, verif_probe, prot_probe, seed, known);
      "stream_": gj_stream_tests_pkg::run_stream_case(name, env, lsu_probe, stream_probe, seed, known);
      "corner_": gj_corner_tests_pkg::run_corner_case(name, env, seed, known);
      "credit_":
      gj_credit_tests_pkg::run_credit_case(name, env, lsu_probe, credit_probe, seed, known);
      "randctl_": gj_runctl_random_pkg::run_runctl_case(name, env, randctl_probe, seed, known);
      "runctl_": gj_runctl_tests_pkg::run_runctl_case(name, env, runctl_probe, seed, known);
      "queue_":
      gj_queue_tests_pkg::run_queue_case(name, env, lsu_probe, stream_probe, queue_probe, seed,
                                         known);
      "dmabuf_": gj_dmabuf_tests_pkg::run_dmabuf_case(name, env, dmabuf_probe, seed, known);
      default: taken = 1'b0;
    endcase
    if (!taken) return;
    if (!known) begin
      $error("no case named %s", name);
      $fatal(1, "TEST FAILED");
    end
    errors += env.errors + u_host.protocol_errors + u_apb.protocol_errors + u_mem.protocol_errors;
  endtask

  // Kernel cases and the performance targets

  task automatic thread_reg_read(int unsigned thread, logic [15:0] offset,
                                 output logic [31:0] value);
    reg_read(RegThreadBase + RegThreadStride * thread + offset, value);
  endtask

  task automatic dma_reg_write(int unsigned channel, int unsigned index, logic [31:0] value);
    reg_write(RegDmaWindow + 16'(32 * channel + 4 * index), value);
  endtask

  task automatic dma_reg_read(int unsigned channel, int unsigned index, output logic [31:0] value);
    reg_read(RegDmaWindow + 16'(32 * channel + 4 * index), value);
  endtask

  // Start a 2D transfer on one channel, rows of row_bytes each
  task automatic dma_start(int unsigned channel, bit outbound, logic [39:0] sys_addr,
                           logic [31:0] local_addr, int unsigned row_bytes, int unsigned rows,
                           int unsigned sys_stride, int unsigned local_stride,
                           int unsigned max_len);
    dma_reg_write(channel, 2, sys_addr[31:0]);
    dma_reg_write(channel, 3, 32'(sys_addr[39:32]));
    dma_reg_write(channel, 4, local_addr);
    dma_reg_write(channel, 5, {16'(rows), 16'(row_bytes)});
    dma_reg_write(channel, 6, sys_stride);
    dma_reg_write(channel, 7, local_stride);
    dma_reg_write(channel, 0, {16'h0, 8'(max_len), 5'h0, outbound, 2'b01});
  endtask

  // Let the memory model answer every beat at once, after its burst latency
  task automatic memory_full_rate();
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.ar_ready_pct = 100;
    u_mem.r_valid_pct  = 100;
    u_mem.b_valid_pct  = 100;
    u_mem.latency_min  = 20;
    u_mem.latency_max  = 200;
  endtask

  task automatic before_start(gj_test_case tc);
    gj_kernel_case kc;
    if (!$cast(kc, tc) || !kc.start_dma) return;
    memory_full_rate();
    reg_write(RegPerfCtrl, 32'h1);
  endtask

  task automatic after_start(gj_test_case tc);
    gj_kernel_case kc;
    if (!$cast(kc, tc)) return;
    if (kc.start_dma)
      dma_start(0, 1'b0, 40'h10_0004, kc.dma_local, kc.dma_row_bytes, 128, 8192,
                kc.dma_local_stride, 15);
    if (kc.window != 0) measure_window(kc);
  endtask

  // Sample the DMA before the read-back traffic of the comparison
  task automatic after_halt(gj_test_case tc);
    gj_kernel_case kc;
    logic [31:0] status;
    if (!$cast(kc, tc) || !kc.start_dma) return;
    dma_reg_read(0, 1, status);
    kc.dma_status_end = status;
  endtask

  // Operations of every thread of the case over a window of cycles
  task automatic measure_window(gj_kernel_case kc);
    logic [31:0] first_cycle;
    logic [31:0] last_cycle;
    logic [31:0] first_ops[MaxThreads];
    logic [31:0] last_ops[MaxThreads];
    repeat (kc.warmup) @(posedge clk);
    reg_read(RegCycleLo, first_cycle);
    for (int unsigned t = 0; t < Threads; t++)
      if (kc.progs[t] != null) thread_reg_read(t, RegPerfOps, first_ops[t]);
    repeat (kc.window) @(posedge clk);
    reg_read(RegCycleLo, last_cycle);
    for (int unsigned t = 0; t < Threads; t++)
      if (kc.progs[t] != null) thread_reg_read(t, RegPerfOps, last_ops[t]);
    kc.window_cycles = 64'(last_cycle - first_cycle);
    kc.window_ok = kc.window_cycles >= kc.window;
    for (int unsigned t = 0; t < Threads; t++) begin
      logic [31:0] status;
      if (kc.progs[t] == null) continue;
      kc.window_ops[t] = 64'(last_ops[t] - first_ops[t]);
      thread_reg_read(t, RegStatus, status);
      if (status[StatusStateLsb+:2] != 2'd1) begin
        kc.window_ok = 1'b0;
        fail($sformatf("%s: thread %0d was no longer running at the end of the window", kc.name, t
             ));
      end
      $display("tb_top: %s thread %0d issued %0d operations in %0d cycles", kc.name, t,
               kc.window_ops[t], kc.window_cycles);
    end
  endtask

  // Read back the output regions and compare them with NumPy
  task automatic check_kernel_output(gj_kernel_case kc);
    byte unsigned image[];
    image = new[Cfg.dmem_bytes];
    foreach (kc.expect_addr[r]) begin
      byte unsigned back[$];
      read_data(kc.expect_addr[r], kc.expect_data[r].size(), back);
      foreach (back[k]) image[kc.expect_addr[r]+k] = back[k];
    end
    errors += check_expected(kc, image, "design");
    $display("tb_top: %s output compared with NumPy, %0d errors", kc.name, errors);
  endtask

  task automatic kernel_test(string name, int seed);
    string outdir;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/kernels";
    void'($system({"mkdir -p ", outdir}));
    if (name == "kern_smt") smt_target(seed, outdir);
    else if (name == "kern_replay") replay_target(seed);
    else if (name == "kern_dma") dma_target();
    else begin
      gj_kernel_case kc = calls.build_kernel(name, seed, outdir);
      if (kc == null) begin
        fail($sformatf("no kernel case named %s", name));
        return;
      end
      run_case(kc);
      check_kernel_output(kc);
    end
  endtask

  // Each kernel alone, then all four, over windows of the cycle counter
  task automatic smt_target(int seed, string outdir);
    real           alone      [4];
    real           best = 0.0;
    real           together;
    gj_kernel_case kc;
    for (int k = 0; k < 4; k++) begin
      kc = calls.build_kernel({"kern_", KernelNames[k], "_window"}, seed, outdir);
      if (kc == null) begin
        fail("kernel case could not be built");
        return;
      end
      run_case(kc);
      check_kernel_output(kc);
      if (!kc.window_ok) fail($sformatf("%s alone did not cover its window", KernelNames[k]));
      alone[k] = kc.ops_per_cycle();
      if (alone[k] > best) best = alone[k];
      $display("tb_top: %s alone, %.3f operations per cycle", KernelNames[k], alone[k]);
    end
    kc = calls.build_kernel("kern_smt", seed, outdir);
    if (kc == null) begin
      fail("kernel case could not be built");
      return;
    end
    run_case(kc);
    check_kernel_output(kc);
    together = kc.ops_per_cycle();
    $display("tb_top: four kernels together, %.3f operations per cycle over %0d cycles", together,
             kc.window_cycles);
    $display("tb_top: best kernel alone %.3f, ratio %.3f, target 1.6", best,
             best > 0.0 ? together / best : 0.0);
    if (!kc.window_ok) fail("the four-kernel run did not cover its window");
    if (best <= 0.0 || together < 1.6 * best)
      fail($sformatf(
           "SMT ratio %.3f is under the specification's 1.6", best > 0.0 ? together / best : 0.0));
  endtask

  // Random vector loads and stores on every thread while one DMA channel runs
  task automatic replay_target(int seed);
    gj_kernel_case kc;
    int unsigned rounds;
    logic [31:0] stall;
    logic [31:0] replays;
    logic [31:0] wait_short;
    logic [31:0] wait_mid;
    logic [31:0] wait_long;
    logic [31:0] wait_max;
    logic [31:0] conflicts;
    logic [31:0] beats;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    kc = calls.build_replay(seed, rounds);
    run_case(kc);
    reg_read(RegIssueStall, stall);
    reg_read(RegReplays, replays);
    reg_read(RegWaitShort, wait_short);
    reg_read(RegWaitMid, wait_mid);
    reg_read(RegWaitLong, wait_long);
    reg_read(RegWaitMax, wait_max);
    reg_read(RegBankConflicts, conflicts);
    reg_read(RegDmaBeats, beats);
    $display("tb_top: issue stalls %0d, bank conflicts %0d, replays %0d", stall, conflicts,
             replays);
    $display("tb_top: replay waits short %0d, middle %0d, long %0d, longest %0d cycles",
             wait_short, wait_mid, wait_long, wait_max);
    $display("tb_top: DMA moved %0d beats, still busy when the threads halted: %0d (status %h)",
             beats, kc.dma_status_end[0], kc.dma_status_end);
    if (!kc.dma_status_end[0])
      fail($sformatf("the DMA ended before the threads with status %h, so it did not cover the run",
                     kc.dma_status_end));
    if (replays == 0) fail("no access replayed, so the replay figures were not exercised");
    if (wait_short + wait_mid + wait_long != replays)
      fail("the replay wait bins do not add up to the replay count");
    if (stall != 0) fail($sformatf("%0d issue-stall cycles, the specification allows none", stall));
    if (wait_max > 12)
      fail($sformatf("a replay waited %0d cycles, the specification allows 12", wait_max));
    if (u_wait_mon.report("kern_replay", wait_short, wait_mid, wait_long) != 0)
      fail("the wait monitor's table does not match the waits it saw or the replay counters");
    if (real'(wait_short) < 0.99 * real'(replays))
      fail($sformatf(
           "%.2f%% of replays in the short bin, the 99th percentile must be within 3 cycles",
           100.0 * real'(wait_short) / real'(replays)
           ));
    dma_reg_write(0, 0, 32'h2);
  endtask

  // AXI beats busy share of long 2D transfers in both directions
  task automatic dma_target();
    localparam logic [39:0] Source = 40'h100_0004;
    localparam logic [39:0] Target = 40'h200_0004;
    localparam int unsigned Rows = 64;
    localparam int unsigned RowBytes = Cfg.dmem_bytes / Rows;
    localparam int unsigned Beats = Rows * RowBytes / VecBytes;
    // Both system bases sit 4 bytes past a bus word
    localparam int unsigned RowBeats = (int'(Source % VecBytes) + RowBytes + VecBytes - 1) /
        VecBytes;
    localparam longint unsigned WaitCycles = 8 * Beats;
    logic [31:0] marks [3];
    logic [31:0] ends  [2];
    memory_full_rate();
    for (int dir = 0; dir < 2; dir++) begin
      logic [31:0] base_beats;
      logic [31:0] first_cycle;
      logic [31:0] first_beats;
      logic [31:0] last_cycle;
      logic [31:0] last_beats;
      logic [31:0] beats;
      logic [31:0] status;
      longint unsigned started;
      real         share;
      reg_read(RegDmaBeats, base_beats);
      marks[dir] = base_beats;
      dma_start(0, dir[0], dir ? Target : Source, 0, RowBytes, Rows, 2 * RowBytes, RowBytes, 63);

      // Bound the waits by the cycle count and not by STATUS reads, because an extra APB read
      // in these loops would move the measured window
      started = cycle;
      do reg_read(RegDmaBeats, beats);
      while (beats - base_beats < Beats / 16 && cycle - started < WaitCycles);
      reg_read(RegCycleLo, first_cycle);
      reg_read(RegDmaBeats, first_beats);
      do reg_read(RegDmaBeats, beats);
      while (beats - base_beats < Beats - Beats / 16 && cycle - started < WaitCycles);
      reg_read(RegCycleLo, last_cycle);
      reg_read(RegDmaBeats, last_beats);
      do dma_reg_read(0, 1, status); while (status[0] && cycle - started < WaitCycles);
      ends[dir] = status;

      // Stop at a transfer that never reached its window or never ended
      if (beats - base_beats < Beats - Beats / 16 || status[0]) begin
        $display("tb_top: DMA %s, %0d beats after %0d cycles, status %h",
                 dir ? "outbound" : "inbound", beats - base_beats, cycle - started, status);
        fail($sformatf("DMA transfer stopped short with status %h", status));
        if (status[0]) dma_reg_write(0, 0, 32'h2);
        return;
      end

      share = real'(last_beats - first_beats) / real'(last_cycle - first_cycle);
      $display("tb_top: DMA %s, %0d beats in %0d cycles, %.1f%% busy, status %h",
               dir ? "outbound" : "inbound", last_beats - first_beats, last_cycle - first_cycle,
               100.0 * share, status);
      if (status[4:1] != 4'b0001) fail($sformatf("DMA transfer ended with status %h", status));
      if (share < 0.90)
        fail($sformatf("DMA busy share %.1f%% is under the specification's 90%%", 100.0 * share));
    end
    reg_read(RegDmaBeats, marks[2]);

    // Count the beats of each whole transfer, one per bus word a row touches
    for (int dir = 0; dir < 2; dir++) begin
      $display("tb_top: DMA %s moved %0d beats, expected %0d, status %h",
               dir ? "outbound" : "inbound", marks[dir+1] - marks[dir], Rows * RowBeats, ends[dir]);
      if (marks[dir+1] - marks[dir] != Rows * RowBeats)
        fail($sformatf("DMA %s moved %0d beats, %0d expected", dir ? "outbound" : "inbound",
                       marks[dir+1] - marks[dir], Rows * RowBeats));
    end

    // Sample the moved data: one row in, the same row out again
    begin
      byte unsigned back[$];
      read_data(32'(16 * RowBytes), RowBytes, back);
      foreach (back[k]) begin
        if (back[k] !== u_mem.peek(Source + 40'(2 * RowBytes * 16 + k)))
          fail($sformatf("inbound byte %0d of row 16 is %h", k, back[k]));
        if (u_mem.peek(Target + 40'(2 * RowBytes * 16 + k)) !== back[k])
          fail($sformatf(
               "outbound byte %0d of row 16 is %h",
               k,
               u_mem.peek(
                   Target + 40'(2 * RowBytes * 16 + k)
               )
               ));
        if (errors > 20) return;
      end
    end
  endtask

  // Run a case of the case builder
  task automatic run_built_case(string name, int seed);
    gj_test_case tc = build_case(name, Cfg, seed);
    if (tc == null) begin
      $error("no test named %s", name);
      $fatal(1, "TEST FAILED");
    end
    if (tc.dma_errors) begin
      u_mem.error_en = 1'b1;
      u_mem.error_lo = 40'h0000_8000;
      u_mem.error_hi = 40'h0000_8fff;
    end
    run_case(tc);
  endtask

  initial begin
    string       name;
    int          seed;
    bit          taken;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 2_000_000;
    $display("tb_top: test %s, seed %0d, %0d threads, %0d-bit vectors", name, seed, Threads,
             Cfg.vec_bits);
    // Give the asynchronous reset a falling edge after the start values settle
    rst_n = 1'b1;
    #100ps;
    rst_n = 1'b0;
    apply_reset();
    calls.package_case(name, seed, taken);
    if (!taken && name_prefix(name) == "kern_") calls.kernel_case(name, seed);
    else if (!taken) calls.built_case(name, seed);
    errors += u_pmem_mon.moves;
    if (errors != 0) begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
