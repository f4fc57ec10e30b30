// Control unit testbench

module tb_gj_ctrl;
  import gj_pkg::*;

  localparam gj_cfg_t Cfg = GjLargeCfg;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned VectorWords = Cfg.vec_bits / 32;
  localparam int unsigned Lanes = Cfg.vec_bits / 16;

  logic                                             clk_i;
  logic                                             rst_ni;
  gj_apb_req_t                                      apb_req;
  gj_apb_rsp_t                                      apb_rsp;
  logic           [   NumIrqs-1:0]                  irq;
  logic           [   Threads-1:0]                  event_out;
  gj_binfo_t      [   Threads-1:0]                  rd_info;
  gj_ctl_t                                          ctl;
  gj_mfault_t     [           1:0]                  mfault;
  logic           [   Threads-1:0]                  replay_empty;
  logic           [   Threads-1:0]                  kill;
  gj_redirect_t   [   Threads-1:0]                  redirect;
  logic           [   Threads-1:0]                  run;
  logic           [   Threads-1:0]                  ctl_release;
  gj_crw_t                                          crw;
  logic           [ThreadBits-1:0]                  cr_rd_thread;
  logic           [           7:0]                  cr_rd_num;
  logic           [          31:0]                  cr_rdata;
  logic           [   Threads-1:0]                  sat;
  logic           [   Threads-1:0][           61:0] gold;
  gj_region_t     [   Threads-1:0][ NumRegions-1:0] regions;
  logic           [   Threads-1:0][            7:0] share;
  logic           [   Threads-1:0][            7:0] wait_bound;
  gj_regbus_req_t                                   dma_reg_req;
  gj_regbus_rsp_t                                   dma_reg_rsp;
  logic           [   Threads-1:0][DmaChannels-1:0] dma_evt;
  logic           [           1:0]                  dma_beat;
  gj_sched_perf_t                                   sched_perf;
  gj_lsu_perf_t                                     lsu_perf;
  logic                                             perf_clear;

  logic           [ThreadBits-1:0]                  dbg_thread;
  logic           [           4:0]                  dbg_index;
  logic           [           5:0]                  dbg_word;
  logic                                             dbg_pred;
  logic                                             dbg_scalar_we;
  logic                                             dbg_agu_we;
  logic                                             dbg_vector_we;
  logic                                             dbg_acc_we;
  logic           [          31:0]                  dbg_wdata;
  logic           [          31:0]                  dbg_scalar_rdata;
  logic           [          31:0]                  dbg_agu_rdata;
  logic           [          31:0]                  dbg_vector_rdata;
  logic           [          31:0]                  dbg_acc_rdata;

  int unsigned                                      cycles;
  int unsigned                                      errors;
  int unsigned                                      header           [string];

  gj_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req),
      .apb_rsp_o         (apb_rsp),
      .irq_i             (irq),
      .event_o           (event_out),
      .rd_info_i         (rd_info),
      .ctl_i             (ctl),
      .mfault_i          (mfault),
      .replay_empty_i    (replay_empty),
      .kill_o            (kill),
      .redirect_o        (redirect),
      .run_o             (run),
      .ctl_release_o     (ctl_release),
      .crw_o             (crw),
      .cr_rd_thread_i    (cr_rd_thread),
      .cr_rd_num_i       (cr_rd_num),
      .cr_rdata_o        (cr_rdata),
      .sat_i             (sat),
      .gold_i            (gold),
      .regions_o         (regions),
      .share_o           (share),
      .wait_bound_o      (wait_bound),
      .dma_reg_req_o     (dma_reg_req),
      .dma_reg_rsp_i     (dma_reg_rsp),
      .dma_evt_i         (dma_evt),
      .dma_beat_i        (dma_beat),
      .sched_perf_i      (sched_perf),
      .lsu_perf_i        (lsu_perf),
      .perf_clear_o      (perf_clear),
      .dbg_thread_o      (dbg_thread),
      .dbg_index_o       (dbg_index),
      .dbg_word_o        (dbg_word),
      .dbg_pred_o        (dbg_pred),
      .dbg_scalar_we_o   (dbg_scalar_we),
      .dbg_agu_we_o      (dbg_agu_we),
      .dbg_vector_we_o   (dbg_vector_we),
      .dbg_acc_we_o      (dbg_acc_we),
      .dbg_wdata_o       (dbg_wdata),
      .dbg_scalar_rdata_i(dbg_scalar_rdata),
      .dbg_agu_rdata_i   (dbg_agu_rdata),
      .dbg_vector_rdata_i(dbg_vector_rdata),
      .dbg_acc_rdata_i   (dbg_acc_rdata)
  );

  // Register files behind the debug port
  logic        [31:0] model_sreg          [Threads][  NumSregs];
  logic               model_preg          [Threads][  NumPregs];
  logic        [31:0] model_areg          [Threads][2*NumAregs];
  logic        [31:0] model_vreg          [Threads][  NumVregs] [VectorWords];
  logic        [31:0] model_acc_low       [Threads][   NumAccs] [      Lanes];
  logic        [ 7:0] model_acc_high      [Threads][   NumAccs] [      Lanes];
  int unsigned        debug_writes;
  int unsigned        cr_writes;
  int unsigned        min_halted_for = '1;

  initial begin
    debug_writes = 0;
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < NumSregs; r++) model_sreg[t][r] = 32'h5000_0000 + 32'(256 * t + r);
      for (int r = 0; r < NumPregs; r++) model_preg[t][r] = (r == 0) || r[0];
      for (int r = 0; r < 2 * NumAregs; r++) model_areg[t][r] = 32'h0a00_0000 + 32'(256 * t + r);
      for (int r = 0; r < NumVregs; r++) begin
        for (int w = 0; w < VectorWords; w++) begin
          model_vreg[t][r][w] = 32'h7000_0000 + 32'(4096 * t + 256 * r + w);
        end
      end
      for (int a = 0; a < NumAccs; a++) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          model_acc_low[t][a][lane]  = 32'hacc0_0000 + 32'(4096 * t + 256 * a + lane);
          model_acc_high[t][a][lane] = 8'(16 * t + a);
        end
      end
    end
  end

  // Write enables are unknown until the first clock edge of reset
  always @(posedge clk_i) begin
    dbg_scalar_rdata <= dbg_pred ? 32'(model_preg[dbg_thread][dbg_index[2:0]])
                                 : model_sreg[dbg_thread][dbg_index];
    dbg_agu_rdata <= model_areg[dbg_thread][dbg_index[3:0]];
    if (rst_ni && dbg_scalar_we) begin
      debug_writes++;
      if (!dbg_pred) model_sreg[dbg_thread][dbg_index] <= dbg_wdata;
      else if (dbg_index[2:0] != 0) model_preg[dbg_thread][dbg_index[2:0]] <= dbg_wdata[0];
    end
    if (rst_ni && dbg_agu_we) begin
      debug_writes++;
      model_areg[dbg_thread][dbg_index[3:0]] <= dbg_wdata;
    end
    dbg_vector_rdata <= model_vreg[dbg_thread][dbg_index[3:0]][dbg_word[3:0]];
    dbg_acc_rdata <= dbg_word[0] ? 32'(model_acc_high[dbg_thread][dbg_index[2:0]][dbg_word[5:1]])
                                 : model_acc_low[dbg_thread][dbg_index[2:0]][dbg_word[5:1]];
    if (rst_ni && dbg_vector_we) begin
      debug_writes++;
      model_vreg[dbg_thread][dbg_index[3:0]][dbg_word[3:0]] <= dbg_wdata;
    end
    if (rst_ni && dbg_acc_we) begin
      debug_writes++;
      if (dbg_word[0]) model_acc_high[dbg_thread][dbg_index[2:0]][dbg_word[5:1]] <= dbg_wdata[7:0];
      else model_acc_low[dbg_thread][dbg_index[2:0]][dbg_word[5:1]] <= dbg_wdata;
    end
  end

  // Every debug write lands at least GJ_DBG_HALT_CYCLES cycles after its thread halted, plus the
  // cycle of the registered write enable
  int unsigned halted_for[Threads];

  always @(posedge clk_i) begin
    if (rst_ni && (dbg_scalar_we || dbg_agu_we || dbg_vector_we || dbg_acc_we)) begin
      check(halted_for[dbg_thread] >= header["GJ_DBG_HALT_CYCLES"] + 1, $sformatf(
            "debug write to thread %0d only %0d cycles after it halted",
            dbg_thread,
            halted_for[dbg_thread]
            ));
      min_halted_for = (halted_for[dbg_thread] < min_halted_for) ? halted_for[dbg_thread]
                                                                   : min_halted_for;
    end
    for (int t = 0; t < Threads; t++) begin
      halted_for[t] <= (u_dut.state[t] == 2'd0) ? halted_for[t] + 1 : 0;
    end
  end

  // Saturation and Gold state take control register writes from the broadcast, as their units do
  always @(posedge clk_i) begin
    if (rst_ni && crw.valid) begin
      cr_writes++;
      if (crw.crn == CrStatus) sat[crw.thread] <= crw.data[0];
      if (crw.crn == CrGoldX1) gold[crw.thread][30:0] <= crw.data[30:0];
      if (crw.crn == CrGoldX2) gold[crw.thread][61:31] <= crw.data[30:0];
    end
  end

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Stop a hung run
  always @(posedge clk_i) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $fatal(1, "TEST FAILED");
    end
  end

  // DMA register stub: window offset 0x000-0x0ff exists
  assign dma_reg_rsp = '{
          rdata: {20'h0d0a, dma_reg_req.addr},
          error: dma_reg_req.addr[11:8] != 4'h0
      };

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
      if (errors > 20) $fatal(1, "TEST FAILED");
    end
  endtask

  // Read the register header that software uses
  task automatic read_header();
    int    file;
    string line;
    string name;
    string value;
    int    number;
    file = $fopen("sw/gj_dsp_regs.h", "r");
    if (file == 0) $fatal(1, "cannot open the register header");
    while (!$feof(
        file
    )) begin
      void'($fgets(line, file));
      if ($sscanf(line, "#define %s %s", name, value) == 2 && value.len() > 1) begin
        if (value.substr(0, 1) == "0x") begin
          if ($sscanf(value.substr(2, value.len() - 1), "%h", number) == 1) header[name] = number;
        end else if (value[0] >= "0" && value[0] <= "9") begin
          if ($sscanf(value, "%d", number) == 1) header[name] = number;
        end
      end
    end
    $fclose(file);
    $display("header: %0d register values", header.size());
    check(header.size() > 80, "too few values read from the header");
  endtask

  function automatic int unsigned reg_of(string name);
    if (!header.exists(name)) begin
      $error("header lacks %s", name);
      $fatal(1, "TEST FAILED");
    end
    return header[name];
  endfunction

  // Check the header's debug map against the design's sizes and the specified layout
  task automatic check_header();
    $display("header check");
    check(reg_of("GJ_DBG_ADDR") == 32'h060 && reg_of("GJ_DBG_DATA") == 32'h064 && reg_of(
          "GJ_DBG_CTRL") == 32'h068 && reg_of("GJ_PC") == 32'h010, "debug register offsets");
    check(reg_of("GJ_DBG_INDEX_MASK") == 32'h1f, "GJ_DBG_INDEX_MASK");
    check(reg_of("GJ_DBG_CLASS_MASK") == 32'h7 << reg_of("GJ_DBG_CLASS_SHIFT") && reg_of(
          "GJ_DBG_CLASS_SHIFT") == 8, "GJ_DBG_CLASS field");
    check(reg_of("GJ_DBG_WORD_MASK") == 32'h3f << reg_of("GJ_DBG_WORD_SHIFT") && reg_of(
          "GJ_DBG_WORD_SHIFT") == 16, "GJ_DBG_WORD field");
    check(reg_of("GJ_DBG_CLASS_SCALAR") == 0 && reg_of("GJ_DBG_CLASS_PRED") == 1 && reg_of(
          "GJ_DBG_CLASS_ADDR") == 2 && reg_of("GJ_DBG_CLASS_MOD") == 3 && reg_of(
          "GJ_DBG_CLASS_VECTOR") == 4 && reg_of("GJ_DBG_CLASS_ACC") == 5 && reg_of(
          "GJ_DBG_CLASS_CTRL") == 6, "class values");
    check(reg_of("GJ_DBG_READ") == 1 && reg_of("GJ_DBG_WRITE") == 2 && reg_of("GJ_DBG_DONE"
          ) == 4 && reg_of("GJ_DBG_BUSY") == 8, "DBG_CTRL bits");
    check(reg_of("GJ_DBG_SCALAR_COUNT") == NumSregs && reg_of("GJ_DBG_PRED_COUNT"
          ) == NumPregs && reg_of("GJ_DBG_ADDR_COUNT") == NumAregs && reg_of("GJ_DBG_VECTOR_COUNT"
          ) == NumVregs && reg_of("GJ_DBG_ACC_COUNT") == NumAccs && reg_of("GJ_DBG_ACC_LANE_BITS"
          ) == AccBits, "register counts");
    check(reg_of("GJ_CR_STATUS") == CrStatus && reg_of("GJ_CR_EPC") == CrEpc && reg_of("GJ_CR_CAUSE"
          ) == CrCause && reg_of("GJ_CR_IMASK") == CrImask && reg_of("GJ_CR_THREADID"
          ) == CrThreadId && reg_of("GJ_CR_CYCLE") == CrCycle && reg_of("GJ_CR_LOOP_BASE"
          ) == CrLoopBase && reg_of("GJ_CR_LOOP_LEVELS") == LoopLevels && reg_of("GJ_CR_GOLDX1"
          ) == CrGoldX1 && reg_of("GJ_CR_GOLDX2") == CrGoldX2, "control register numbers");
    check(reg_of("GJ_CR_STATUS_SAT") == 1 && reg_of("GJ_CR_STATUS_IE") == 2, "STATUS bits");
    check(reg_of("GJ_DBG_HALT_CYCLES") == 4, "GJ_DBG_HALT_CYCLES");
  endtask

  function automatic int unsigned thread_reg(int unsigned thread, string name);
    return reg_of("GJ_THREAD_BASE") + reg_of("GJ_THREAD_STRIDE") * thread + reg_of(name);
  endfunction

  // APB manager
  task automatic apb_access(input bit write, input int unsigned address, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata,
                            output logic error);
    int unsigned waits;
    @(posedge clk_i);
    #1;
    apb_req.paddr   = ApbAddrBits'(address);
    apb_req.pwrite  = write;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = strobe;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    @(posedge clk_i);
    #1;
    apb_req.penable = 1'b1;
    waits = 0;

    // The transfer ends at the first rising edge with PREADY high
    forever begin
      @(negedge clk_i);
      if (apb_rsp.pready) break;
      waits++;
      check(waits < 10, "PREADY never came");
    end
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(posedge clk_i);
    #1;
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input int unsigned address, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, address, wdata, 4'hf, rdata, error);
    check(!error, $sformatf("write to %h answered PSLVERR", address));
  endtask

  task automatic apb_expect(input int unsigned address, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b0, address, '0, '0, rdata, error);
    check(!error, $sformatf("read of %h answered PSLVERR", address));
    check((rdata & mask) == (expected & mask), $sformatf(
          "read %h: %h, expected %h (mask %h)", address, rdata, expected, mask));
  endtask

  task automatic apb_expect_error(input bit write, input int unsigned address,
                                  input logic [3:0] strobe = 4'hf,
                                  input logic [31:0] wdata = 32'h1234_5678);
    logic [31:0] rdata;
    logic        error;
    apb_access(write, address, wdata, strobe, rdata, error);
    check(error, $sformatf("%s of %h gave no PSLVERR", write ? "write" : "read", address));
  endtask

  // Debug access to a halted thread through DBG_ADDR, DBG_DATA and DBG_CTRL
  function automatic logic [31:0] debug_address(string class_name, int unsigned index,
                                                int unsigned word = 0);
    return (reg_of(class_name) << reg_of("GJ_DBG_CLASS_SHIFT")) | index |
        (word << reg_of("GJ_DBG_WORD_SHIFT"));
  endfunction

  // Start an access that must be refused, and check that nothing was written
  task automatic debug_refused(input int unsigned thread, input string class_name,
                               input int unsigned index, input int unsigned word,
                               input string what);
    int unsigned writes_before;
    int unsigned cr_before;
    writes_before = debug_writes;
    cr_before     = cr_writes;
    apb_write(thread_reg(thread, "GJ_DBG_ADDR"), debug_address(class_name, index, word));
    apb_expect_error(1'b1, thread_reg(thread, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_WRITE"));
    apb_expect_error(1'b1, thread_reg(thread, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_READ"));
    repeat (6) @(posedge clk_i);
    check(debug_writes == writes_before && cr_writes == cr_before, {
          "refused debug start wrote a register: ", what});
  endtask

  task automatic debug_done(input int unsigned thread);
    logic [31:0] rdata;
    logic        error;
    for (int unsigned poll = 0; poll < 20; poll++) begin
      apb_access(1'b0, thread_reg(thread, "GJ_DBG_CTRL"), '0, '0, rdata, error);
      check(!error, "DBG_CTRL read answered PSLVERR");
      if (rdata & reg_of("GJ_DBG_DONE")) return;
    end
    check(1'b0, $sformatf("thread %0d debug access never done", thread));
  endtask

  task automatic debug_write(input int unsigned thread, input string class_name,
                             input int unsigned index, input logic [31:0] value,
                             input int unsigned word = 0);
    apb_write(thread_reg(thread, "GJ_DBG_ADDR"), debug_address(class_name, index, word));
    apb_write(thread_reg(thread, "GJ_DBG_DATA"), value);
    apb_write(thread_reg(thread, "GJ_DBG_CTRL"), reg_of("GJ_DBG_WRITE"));
    debug_done(thread);
  endtask

  task automatic debug_expect(input int unsigned thread, input string class_name,
                              input int unsigned index, input logic [31:0] expected,
                              input int unsigned word = 0);
    apb_write(thread_reg(thread, "GJ_DBG_ADDR"), debug_address(class_name, index, word));
    apb_write(thread_reg(thread, "GJ_DBG_CTRL"), reg_of("GJ_DBG_READ"));
    debug_done(thread);
    apb_expect(thread_reg(thread, "GJ_DBG_DATA"), expected);
  endtask

  function automatic logic [31:0] status_word(int unsigned state, int unsigned reason,
                                              int unsigned fault);
    return (state << reg_of("GJ_STATUS_STATE_SHIFT")) |
        (reason << reg_of("GJ_STATUS_REASON_SHIFT")) | (fault << reg_of("GJ_STATUS_FAULT_SHIFT"));
  endfunction

  localparam logic [31:0] StatusFields = 32'h0000_0773;

  // Present one bundle record in RD for a cycle
  task automatic issue_bundle(input int unsigned thread, input logic [15:0] pc,
                              input logic [15:0] next_pc, input gj_fault_e fault = FaultNone,
                              input bit control = 1'b0);
    @(posedge clk_i);
    #1;
    rd_info[thread] = '{
        valid: 1'b1,
        pc: pc,
        next_pc: next_pc,
        fault: fault,
        ctl: control,
        num_mem: '0,
        num_ops: 4'd1
    };
    @(posedge clk_i);
    #1;
    rd_info[thread] = '0;
  endtask

  // Wait for the thread's EX2 cycle, two cycles after RD, and sample kill there
  task automatic to_ex2(output logic killed, input int unsigned thread);
    @(posedge clk_i);
    #1;
    killed = kill[thread];
  endtask

  // Present a SEMTAKE of the thread in RD, then its outcome in EX2, with the host holding the
  // semaphore so that it is withdrawn
  task automatic withdrawn_semtake(input int unsigned thread, input logic [15:0] pc,
                                   input int unsigned delay);
    repeat (delay) @(posedge clk_i);
    issue_bundle(thread, pc, pc + 16'h4, FaultNone, 1'b1);
    @(posedge clk_i);
    #1;
    ctl = '{
        valid: 1'b1,
        thread: ThreadBits'(thread),
        kind: CtlSemTake,
        taken: 1'b1,
        target: '0,
        loop_level: '0,
        loop_end: '0,
        loop_count: '0,
        num: 8'd9,
        data: '0
    };
    @(posedge clk_i);
    #1;
    ctl = '0;
  endtask

  // Write a command after one cycle, so that the SEMTAKE issued with delay k reaches EX2 in
  // cycle W + k, W being the write's access cycle. Return the state from W on, one a cycle.
  task automatic command_against_semtake(input int unsigned thread, input logic [31:0] command,
                                         input int unsigned k, output logic [1:0] states[$]);
    fork
      begin
        @(posedge clk_i);
        apb_write(thread_reg(thread, "GJ_RUN_CTRL"), command);
      end
      withdrawn_semtake(thread, 16'h0300, k);
      begin
        // The access cycle is the third from here
        repeat (2) @(posedge clk_i);
        states.delete();
        repeat (12) begin
          @(posedge clk_i);
          #1;
          states.push_back(u_dut.state[thread]);
        end
      end
    join
  endtask

  // Record every redirect, because one can come while an APB write finishes
  logic     [Threads-1:0]                 redirect_seen;
  logic     [Threads-1:0][          15:0] redirect_pc;
  gj_loop_t [Threads-1:0][LoopLevels-1:0] redirect_loops;

  always @(posedge clk_i) begin
    for (int t = 0; t < Threads; t++) begin
      if (redirect[t].valid) begin
        redirect_seen[t] <= 1'b1;
        redirect_pc[t] <= redirect[t].pc;
        redirect_loops[t] <= redirect[t].loops;
      end
    end
  end

  task automatic wait_redirect(input int unsigned thread, input logic [15:0] pc);
    int unsigned waits = 0;
    while (!redirect_seen[thread] && waits < 20) begin
      @(posedge clk_i);
      #1;
      waits++;
    end
    check(redirect_seen[thread], $sformatf("thread %0d: no redirect", thread));
    check(redirect_pc[thread] == pc, $sformatf(
          "thread %0d: redirect to %h, expected %h", thread, redirect_pc[thread], pc));
    redirect_seen[thread] = 1'b0;
  endtask

  // Drive the decoded register write for one cycle, as the APB block does in an access's last
  // cycle. Two writes at the APB port are at least three cycles apart, so this reaches the cycles
  // between them. The forced values are module variables, because a force may not read an
  // automatic one.
  logic [ThreadBits-1:0] forced_thread;
  logic [           9:0] forced_offset;
  logic [          31:0] forced_value;

  task automatic decoded_write(input int unsigned thread, input logic [9:0] offset,
                               input logic [31:0] value);
    forced_thread = ThreadBits'(thread);
    forced_offset = offset;
    forced_value  = value;
    force u_dut.write = 1'b1;
    force u_dut.thread_hit = 1'b1;
    force u_dut.thread_sel = forced_thread;
    force u_dut.offset = forced_offset;
    force u_dut.wdata = forced_value;
    @(posedge clk_i);
    #1;
    release u_dut.write;
    release u_dut.thread_hit;
    release u_dut.thread_sel;
    release u_dut.offset;
    release u_dut.wdata;
  endtask

  // Issue a plain bundle of the thread in every cycle after one in which it could issue, for a
  // number of cycles
  task automatic feed_bundles(input int unsigned thread, input logic [15:0] pc,
                              input int unsigned count);
    logic        ran;
    logic [15:0] at;
    at = pc;
    repeat (count) begin
      ran = run[thread];
      @(posedge clk_i);
      #1;
      rd_info[thread] = '0;
      if (ran) begin
        rd_info[thread] = '{
            valid: 1'b1,
            pc: at,
            next_pc: at + 16'h4,
            fault: FaultNone,
            ctl: 1'b0,
            num_mem: '0,
            num_ops: 4'd1
        };
        at = at + 16'h4;
      end
    end
    rd_info[thread] = '0;
  endtask

  initial begin
    logic        [31:0] rdata;
    logic               error;
    logic               killed;
    int unsigned        writes_before;

    rst_ni        = 1'b0;
    redirect_seen = '0;
    apb_req       = '0;
    irq           = '0;
    rd_info       = '0;
    ctl           = '0;
    mfault        = '0;
    replay_empty  = '1;
    cr_rd_thread  = '0;
    cr_rd_num     = '0;
    sat           = '0;
    gold          = '0;
    dma_evt       = '0;
    dma_beat      = '0;
    sched_perf    = '0;
    lsu_perf      = '0;
    cr_writes     = 0;
    read_header();
    check_header();
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    // Reset values
    $display("reset values");
    apb_expect(reg_of("GJ_ID"), Threads, 32'hff);
    for (int unsigned t = 0; t < Threads; t++) begin
      apb_expect(thread_reg(t, "GJ_STATUS"), status_word(0, 0, 0), StatusFields);
      apb_expect(thread_reg(t, "GJ_REGION_BASE"), 32'h0);
      apb_expect(thread_reg(t, "GJ_REGION_BASE") + 4, 32'hffff_ffff);
      apb_expect(thread_reg(t, "GJ_REGION_BASE") + 8, 32'hf);
      apb_expect(thread_reg(t, "GJ_REGION_BASE") + reg_of("GJ_REGION_STRIDE") + 8, 32'h0);
      check(regions[t][0].enable && regions[t][0].exec && regions[t][0].limit == '1,
            "region 0 is not open out of reset");
      check(run[t] == 1'b0, "thread runs out of reset");
    end

    // Undefined addresses and partial writes
    $display("PSLVERR");
    apb_expect_error(1'b0, 16'h0040);
    apb_expect_error(1'b1, 16'h0800);
    apb_expect_error(1'b0, thread_reg(0, "GJ_BREAK_BASE") + 16'h0f0);
    apb_expect_error(1'b0, reg_of("GJ_THREAD_BASE") + reg_of("GJ_THREAD_STRIDE") * Threads);
    apb_expect_error(1'b1, thread_reg(1, "GJ_START_PC"), 4'h3);
    apb_expect_error(1'b0, reg_of("GJ_DMA_BASE") + 16'h0400);

    // DMA window forwards the low address bits
    $display("DMA window");
    apb_expect(reg_of("GJ_DMA_BASE") + 16'h0024, {20'h0d0a, 12'h024});

    // Writable registers read back and drive their outputs
    $display("register read-back");
    for (int unsigned t = 0; t < Threads; t++) begin
      apb_write(thread_reg(t, "GJ_START_PC"), 32'h0100 + 32'h40 * t);
      apb_expect(thread_reg(t, "GJ_START_PC"), 32'h0100 + 32'h40 * t);
      apb_write(thread_reg(t, "GJ_ISSUE_SHARE"), 32'd10 + t);
      apb_write(thread_reg(t, "GJ_WAIT_BOUND"), 32'd20 + t);
      apb_write(thread_reg(t, "GJ_REGION_BASE") + reg_of("GJ_REGION_STRIDE") * 3, 32'h2000);
      apb_write(thread_reg(t, "GJ_REGION_BASE") + reg_of("GJ_REGION_STRIDE") * 3 + 4, 32'h2fff);
      apb_write(thread_reg(t, "GJ_REGION_BASE") + reg_of("GJ_REGION_STRIDE") * 3 + 8, 32'h3);
      apb_write(thread_reg(t, "GJ_BREAK_BASE") + reg_of("GJ_BREAK_STRIDE") * 2, 32'h0abc);
      apb_expect(thread_reg(t, "GJ_BREAK_BASE") + reg_of("GJ_BREAK_STRIDE") * 2, 32'h0abc);
      check(share[t] == 8'(10 + t) && wait_bound[t] == 8'(20 + t), "share or wait bound output");
      check(regions[t][3] ==
            '{
                enable: 1'b1,
                read: 1'b1,
                write: 1'b0,
                exec: 1'b0,
                base: 32'h2000,
                limit: 32'h2fff
            },
            $sformatf("thread %0d region 3 output", t));
    end

    // Host semaphores are test-and-set
    $display("semaphores");
    apb_expect(reg_of("GJ_SEM_BASE") + 4 * 5, 32'h0);
    apb_expect(reg_of("GJ_SEM_BASE") + 4 * 5, 32'h1);
    apb_expect(reg_of("GJ_SEM_FLAGS"), 32'h20);
    apb_write(reg_of("GJ_SEM_BASE") + 4 * 5, 32'h0);
    apb_expect(reg_of("GJ_SEM_FLAGS"), 32'h0);

    // Start thread 1 at its start PC
    $display("start and commit");
    apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START"));
    wait_redirect(1, 16'h0140);
    check(run[1], "thread 1 not running after start");
    check(!run[0], "thread 0 running without start");
    apb_expect(thread_reg(1, "GJ_STATUS"), status_word(1, 0, 0), StatusFields);

    // Plain bundles commit and move the PC
    issue_bundle(1, 16'h0140, 16'h0148);
    to_ex2(killed, 1);
    check(!killed, "plain bundle killed");
    check(u_dut.trace_commit[1] && u_dut.trace_pc[1] == 16'h0140, "plain bundle not traced");
    @(posedge clk_i);
    apb_expect(thread_reg(1, "GJ_PC"), 32'h0148);

    // A faulting bundle is killed and halts its thread with cause and PC
    $display("fault");
    apb_write(thread_reg(1, "GJ_SYS_ENABLE"), reg_of("GJ_SYS_HALTED"));
    issue_bundle(1, 16'h0148, 16'h014c, FaultIllegal);
    to_ex2(killed, 1);
    check(killed, "faulting bundle not killed");
    repeat (2) @(posedge clk_i);
    #1;
    check(!run[1], "thread still runs after a fault");
    check(event_out[1], "no event after a fault");
    apb_expect(thread_reg(1, "GJ_STATUS"), status_word(0, 2, 1), StatusFields);
    apb_expect(thread_reg(1, "GJ_FAULT_PC"), 32'h0148);
    apb_expect(thread_reg(1, "GJ_PC"), 32'h0148);
    apb_write(thread_reg(1, "GJ_SYS_CAUSE"), reg_of("GJ_SYS_HALTED"));
    #1;
    check(!event_out[1], "event stays after its cause is cleared");

    // Memory faults come from the LSU in EX2
    $display("memory fault");
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START"));
    wait_redirect(2, 16'h0180);
    issue_bundle(2, 16'h0180, 16'h0184);
    @(posedge clk_i);
    #1;
    mfault[1] = '{valid: 1'b1, thread: 2'd2, cause: FaultData};
    #1;
    check(kill[2], "memory fault did not kill");
    @(posedge clk_i);
    #1;
    mfault = '0;
    apb_expect(thread_reg(2, "GJ_STATUS"), status_word(0, 2, 4), StatusFields);
    apb_expect(thread_reg(2, "GJ_FAULT_PC"), 32'h0180);

    // Resume restarts at the faulting bundle
    $display("resume and host halt");
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_RESUME"));
    wait_redirect(2, 16'h0180);
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_HALT"));
    repeat (3) @(posedge clk_i);
    apb_expect(thread_reg(2, "GJ_STATUS"), status_word(0, 1, 0), 32'h0000_0703);

    // Debug register access: thread 2 is halted and thread 1 runs
    $display("debug register access");
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_MOD", 6));
    apb_expect(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_MOD", 6));
    for (int unsigned r = 0; r < NumSregs; r += 5)
    debug_expect(2, "GJ_DBG_CLASS_SCALAR", r, model_sreg[2][r]);
    for (int unsigned r = 0; r < NumPregs; r++)
    debug_expect(2, "GJ_DBG_CLASS_PRED", r, (r == 0) || r[0]);
    for (int unsigned r = 0; r < NumAregs; r++) begin
      debug_expect(2, "GJ_DBG_CLASS_ADDR", r, 32'h0a00_0200 + r);
      debug_expect(2, "GJ_DBG_CLASS_MOD", r, 32'h0a00_0208 + r);
    end
    debug_write(2, "GJ_DBG_CLASS_SCALAR", 31, 32'hdead_beef);
    debug_write(2, "GJ_DBG_CLASS_PRED", 4, 32'h1);
    debug_write(2, "GJ_DBG_CLASS_PRED", 0, 32'h0);
    debug_write(2, "GJ_DBG_CLASS_ADDR", 7, 32'h0000_1230);
    debug_write(2, "GJ_DBG_CLASS_MOD", 2, 32'hffff_fffc);
    check(
        model_sreg[2][31] == 32'hdead_beef && model_preg[2][4] && model_preg[2][0] &&
          model_areg[2][7] == 32'h1230 && model_areg[2][10] == 32'hffff_fffc &&
          model_sreg[1][31] == 32'h5000_011f,
        "debug writes did not reach the right registers");
    debug_expect(2, "GJ_DBG_CLASS_SCALAR", 31, 32'hdead_beef);
    debug_expect(2, "GJ_DBG_CLASS_PRED", 4, 32'h1);
    debug_expect(2, "GJ_DBG_CLASS_PRED", 0, 32'h1);
    debug_expect(2, "GJ_DBG_CLASS_ADDR", 7, 32'h0000_1230);
    debug_expect(2, "GJ_DBG_CLASS_MOD", 2, 32'hffff_fffc);

    // Refused starts leave the register files alone
    $display("debug PSLVERR");
    apb_write(thread_reg(3, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START"));
    wait_redirect(3, 16'h01c0);
    writes_before = debug_writes;
    apb_write(thread_reg(3, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_SCALAR", 3));
    apb_write(thread_reg(3, "GJ_DBG_DATA"), 32'h1111_2222);
    apb_expect_error(1'b1, thread_reg(3, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_WRITE"));
    apb_expect_error(1'b1, thread_reg(3, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_READ"));
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_ADDR", 9));
    apb_expect_error(1'b1, thread_reg(2, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_WRITE"));
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_SCALAR", 9));
    apb_expect_error(1'b1, thread_reg(2, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_WRITE") | reg_of(
                     "GJ_DBG_READ"));
    repeat (4) @(posedge clk_i);
    check(debug_writes == writes_before, "a refused debug start wrote a register");
    check(model_sreg[3][3] == 32'h5000_0303, "running thread 3 register changed");
    apb_expect(thread_reg(3, "GJ_DBG_CTRL"), 32'h0, reg_of("GJ_DBG_BUSY") | reg_of("GJ_DBG_DONE"));

    // An access started right after the halt waits until the thread has been halted long enough
    $display("debug access right after a halt");
    apb_write(thread_reg(3, "GJ_RUN_CTRL"), reg_of("GJ_RUN_HALT"));
    apb_write(thread_reg(3, "GJ_DBG_CTRL"), reg_of("GJ_DBG_WRITE"));
    debug_done(3);
    check(model_sreg[3][3] == 32'h1111_2222, "debug write right after a halt did not land");
    apb_expect(thread_reg(3, "GJ_STATUS"), status_word(0, 1, 0), 32'h0000_0703);

    // An access waits for the thread's replay buffer to empty
    $display("debug access behind the replay buffer");
    replay_empty[2] = 1'b0;
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_SCALAR", 9));
    apb_write(thread_reg(2, "GJ_DBG_DATA"), 32'h0000_0999);
    apb_write(thread_reg(2, "GJ_DBG_CTRL"), reg_of("GJ_DBG_WRITE"));
    repeat (6) @(posedge clk_i);
    apb_expect(thread_reg(2, "GJ_DBG_CTRL"), reg_of("GJ_DBG_BUSY"), reg_of("GJ_DBG_BUSY") | reg_of(
               "GJ_DBG_DONE"));
    check(model_sreg[2][9] == 32'h5000_0209, "debug write went ahead of the replay buffer");
    #1;
    replay_empty[2] = 1'b1;
    debug_done(2);
    check(model_sreg[2][9] == 32'h0000_0999, "held debug write did not land");

    // A held access is dropped when its thread leaves Halted
    $display("debug access dropped on resume");
    replay_empty[2] = 1'b0;
    writes_before   = debug_writes;
    apb_write(thread_reg(2, "GJ_DBG_DATA"), 32'h0000_0777);
    apb_write(thread_reg(2, "GJ_DBG_CTRL"), reg_of("GJ_DBG_WRITE"));
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_RESUME"));
    wait_redirect(2, 16'h0180);
    #1;
    replay_empty[2] = 1'b1;
    repeat (4) @(posedge clk_i);
    apb_expect(thread_reg(2, "GJ_DBG_CTRL"), 32'h0, reg_of("GJ_DBG_BUSY") | reg_of("GJ_DBG_DONE"));
    check(debug_writes == writes_before, "a dropped debug write reached a register");
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_HALT"));
    repeat (3) @(posedge clk_i);
    apb_expect(thread_reg(2, "GJ_STATUS"), status_word(0, 1, 0), 32'h0000_0703);

    // Vector words and accumulator half lanes of halted thread 2
    $display("debug vector and accumulator access");
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_VECTOR", 9, 13));
    apb_expect(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_VECTOR", 9, 13));
    for (int unsigned r = 0; r < NumVregs; r += 3) begin
      for (int unsigned w = 0; w < VectorWords; w += 5) begin
        debug_expect(2, "GJ_DBG_CLASS_VECTOR", r, model_vreg[2][r][w], w);
      end
    end
    debug_write(2, "GJ_DBG_CLASS_VECTOR", 15, 32'hfeed_0015, VectorWords - 1);
    debug_write(2, "GJ_DBG_CLASS_VECTOR", 0, 32'hfeed_0000, 0);
    check(
        model_vreg[2][15][VectorWords-1] == 32'hfeed_0015 && model_vreg[2][0][0] == 32'hfeed_0000
          && model_vreg[2][15][VectorWords-2] == 32'h7000_2f00 + 32'(VectorWords - 2)
          && model_vreg[1][15][VectorWords-1] == 32'h7000_1f00 + 32'(VectorWords - 1),
        "vector debug writes did not reach the right words");
    debug_expect(2, "GJ_DBG_CLASS_VECTOR", 15, 32'hfeed_0015, VectorWords - 1);
    for (int unsigned a = 0; a < NumAccs; a += 3) begin
      debug_expect(2, "GJ_DBG_CLASS_ACC", a, model_acc_low[2][a][a+1], 2 * (a + 1));
      debug_expect(2, "GJ_DBG_CLASS_ACC", a, 32'(model_acc_high[2][a][a+1]), 2 * (a + 1) + 1);
    end
    debug_write(2, "GJ_DBG_CLASS_ACC", 7, 32'h1234_5678, 2 * (Lanes - 1));
    debug_write(2, "GJ_DBG_CLASS_ACC", 7, 32'hffff_ff9c, 2 * (Lanes - 1) + 1);
    check(
        model_acc_low[2][7][Lanes-1] == 32'h1234_5678 && model_acc_high[2][7][Lanes-1] == 8'h9c
          && model_acc_low[2][7][Lanes-2] == 32'hacc0_0000 + 32'(4096 * 2 + 256 * 7 + Lanes - 2),
        "accumulator debug writes did not reach the right lane");
    debug_expect(2, "GJ_DBG_CLASS_ACC", 7, 32'h0000_009c, 2 * (Lanes - 1) + 1);

    // Undefined classes, indexes and words are refused
    $display("debug PSLVERR on undefined indexes");
    debug_refused(2, "GJ_DBG_CLASS_VECTOR", 16, 0, "vector 16");
    debug_refused(2, "GJ_DBG_CLASS_VECTOR", 3, VectorWords, "vector word past the end");
    debug_refused(2, "GJ_DBG_CLASS_ACC", 8, 0, "accumulator 8");
    // The large build uses every WORD value for accumulators, so only the small one has words past the end
    if (2 * Lanes < 64) begin
      debug_refused(2, "GJ_DBG_CLASS_ACC", 1, 2 * Lanes, "accumulator word past the end");
    end
    debug_refused(2, "GJ_DBG_CLASS_PRED", 8, 0, "predicate 8");
    debug_refused(2, "GJ_DBG_CLASS_MOD", 8, 0, "modifier 8");
    for (int unsigned n = 0; n < 32; n++) begin
      if (!(n <= CrCycle || (n >= CrLoopBase && n < CrLoopBase + 3 * LoopLevels) ||
            n == CrGoldX1 || n == CrGoldX2)) begin
        debug_refused(2, "GJ_DBG_CLASS_CTRL", n, 0, $sformatf("control register %h", n));
      end
    end
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), 32'h0000_0700);
    apb_expect_error(1'b1, thread_reg(2, "GJ_DBG_CTRL"), 4'hf, reg_of("GJ_DBG_READ"));

    // Control registers of halted thread 2 through the broadcast
    $display("debug control register access");
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrThreadId, 32'd2);
    cr_rd_thread = 2'd2;
    for (int unsigned l = 0; l < LoopLevels; l++) begin
      debug_write(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 3 * l, 32'hffff_0200 + 32'(16 * l));
      debug_write(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 3 * l + 1, 32'h0000_0240 + 32'(16 * l));
    end
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 2, 32'h0001_0007);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 5, 32'h0000_0000);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrEpc, 32'h0000_0abc);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrCause, 32'h0000_0013);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrImask, 32'h8000_0101);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrStatus, 32'h0000_0003);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrGoldX1, 32'hc000_0001);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrGoldX2, 32'h5555_5555);
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrThreadId, 32'h0000_0001);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrLoopBase, 32'h0000_0200);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 1, 32'h0000_0240);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 2, 32'h0000_0007);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrLoopBase + 7, 32'h0000_0260);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrEpc, 32'h0000_0abc);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrCause, 32'h0000_0013);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrImask, 32'h8000_0101);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrStatus, 32'h0000_0003);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrGoldX1, 32'h4000_0001);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrGoldX2, 32'h5555_5555);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrThreadId, 32'd2);
    apb_expect(thread_reg(2, "GJ_IRQ_ENABLE"), 32'h8000_0101);
    apb_expect(thread_reg(2, "GJ_STATUS"), reg_of("GJ_STATUS_IE"), reg_of("GJ_STATUS_IE"));
    check(sat[2] && gold[2] == {31'h5555_5555, 31'h4000_0001},
          "saturation or Gold state missed the broadcast");
    cr_rd_num = CrEpc;
    #1;
    check(cr_rdata == 32'h0abc, $sformatf("MFCR of the written EPC %h", cr_rdata));
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_CTRL", CrCycle));
    apb_write(thread_reg(2, "GJ_DBG_CTRL"), reg_of("GJ_DBG_READ"));
    debug_done(2);
    apb_access(1'b0, thread_reg(2, "GJ_DBG_DATA"), '0, '0, rdata, error);
    check(!error && rdata > 32'd100 && rdata < cycles + 10, $sformatf("CYCLE read %0d", rdata));
    debug_write(2, "GJ_DBG_CLASS_CTRL", CrStatus, 32'h0000_0000);
    check(!sat[2], "saturation not cleared by a debug write");
    apb_write(thread_reg(2, "GJ_IRQ_ENABLE"), 32'h0);

    // A control register write waits while an MTCR is in EX2
    $display("debug control register write behind an MTCR");
    @(posedge clk_i);
    #1;
    ctl = '{
        valid: 1'b0,
        thread: 2'd1,
        kind: CtlMtcr,
        taken: 1'b1,
        target: '0,
        loop_level: '0,
        loop_end: '0,
        loop_count: '0,
        num: CrEpc,
        data: 32'h0
    };
    apb_write(thread_reg(2, "GJ_DBG_ADDR"), debug_address("GJ_DBG_CLASS_CTRL", CrCause));
    apb_write(thread_reg(2, "GJ_DBG_DATA"), 32'h0000_0005);
    apb_write(thread_reg(2, "GJ_DBG_CTRL"), reg_of("GJ_DBG_WRITE"));
    repeat (4) @(posedge clk_i);
    apb_expect(thread_reg(2, "GJ_DBG_CTRL"), reg_of("GJ_DBG_BUSY"), reg_of("GJ_DBG_BUSY") | reg_of(
               "GJ_DBG_DONE"));
    #1;
    ctl = '0;
    debug_done(2);
    debug_expect(2, "GJ_DBG_CLASS_CTRL", CrCause, 32'h0000_0005);

    // The PC is written directly while halted, and resume goes there with the written loops
    $display("PC write");
    apb_write(thread_reg(2, "GJ_PC"), 32'hfff1_0220);
    apb_expect(thread_reg(2, "GJ_PC"), 32'h0000_0220);
    redirect_seen[2] = 1'b0;
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_RESUME"));
    wait_redirect(2, 16'h0220);
    check(redirect_loops[2][0] ==
          '{active: 1'b1, start: 16'h0200, end_pc: 16'h0240, count: 16'd7},
          "resume did not carry the written loop level 0");
    check(redirect_loops[2][1] ==
          '{active: 1'b0, start: 16'h0210, end_pc: 16'h0250, count: 16'd0},
          "resume did not carry the written loop level 1");
    apb_expect_error(1'b1, thread_reg(2, "GJ_PC"), 4'hf, 32'h0000_0300);
    apb_expect(thread_reg(2, "GJ_PC"), 32'h0000_0220);
    debug_refused(2, "GJ_DBG_CLASS_VECTOR", 1, 1, "vector of a running thread");
    apb_write(thread_reg(2, "GJ_RUN_CTRL"), reg_of("GJ_RUN_HALT"));
    repeat (3) @(posedge clk_i);
    apb_expect(thread_reg(2, "GJ_STATUS"), status_word(0, 1, 0), 32'h0000_0703);

    // Branch taken at commit redirects the thread
    $display("branch");
    apb_write(thread_reg(0, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START"));
    wait_redirect(0, 16'h0100);
    issue_bundle(0, 16'h0100, 16'h0104, FaultNone, 1'b1);
    @(posedge clk_i);
    #1;
    ctl = '{
        valid: 1'b1,
        thread: 2'd0,
        kind: CtlBranch,
        taken: 1'b1,
        target: 16'h0400,
        loop_level: '0,
        loop_end: '0,
        loop_count: '0,
        num: '0,
        data: '0
    };
    #1;
    check(!kill[0] && !ctl_release[0], "taken branch killed or released");
    @(posedge clk_i);
    #1;
    ctl = '0;
    wait_redirect(0, 16'h0400);

    // MTCR to STATUS enables interrupts and is broadcast
    $display("MTCR and interrupt");
    issue_bundle(0, 16'h0400, 16'h0404, FaultNone, 1'b1);
    @(posedge clk_i);
    #1;
    ctl = '{
        valid: 1'b1,
        thread: 2'd0,
        kind: CtlMtcr,
        taken: 1'b1,
        target: '0,
        loop_level: '0,
        loop_end: '0,
        loop_count: '0,
        num: CrStatus,
        data: 32'h2
    };
    #1;
    check(ctl_release[0], "MTCR STATUS did not release");
    @(posedge clk_i);
    #1;
    ctl = '0;
    check(crw.valid && crw.crn == CrStatus && crw.data == 32'h2, "MTCR not broadcast");
    cr_rd_thread = 2'd0;
    cr_rd_num    = CrStatus;
    #1;
    check(cr_rdata == 32'h2, $sformatf("MFCR STATUS %h", cr_rdata));

    // An interrupt edge is taken once the thread drains
    apb_write(thread_reg(0, "GJ_VECTOR_BASE"), 32'h0800);
    apb_write(thread_reg(0, "GJ_IRQ_ENABLE"), 32'h0000_0030);
    @(posedge clk_i);
    #1;
    irq[5] = 1'b1;
    irq[4] = 1'b1;
    wait_redirect(0, 16'h0800 + 16'(4 * reg_of("GJ_VECTOR_STRIDE")));
    cr_rd_num = CrEpc;
    #1;
    check(cr_rdata == 32'h0404, $sformatf("EPC %h, expected 0404", cr_rdata));
    cr_rd_num = CrCause;
    #1;
    check(cr_rdata == 32'd4, $sformatf("CAUSE %0d, expected 4", cr_rdata));
    apb_expect(thread_reg(0, "GJ_IRQ_PENDING"), 32'h0000_0020);
    apb_expect(thread_reg(0, "GJ_STATUS"), status_word(1, 0, 0), 32'h0000_000b);

    // Read another thread's control registers
    $display("MFCR of thread 3");
    cr_rd_thread = 2'd3;
    cr_rd_num    = CrEpc;
    #1;
    check(cr_rdata == 32'h0, $sformatf("thread 3 EPC %h, expected 0000", cr_rdata));
    cr_rd_num = CrStatus;
    #1;
    check(cr_rdata == 32'h0, $sformatf("thread 3 STATUS %h, expected 0", cr_rdata));
    cr_rd_num = CrThreadId;
    #1;
    check(cr_rdata == 32'd3, $sformatf("thread 3 THREAD_ID %0d", cr_rdata));
    cr_rd_thread = 2'd0;

    // Reset ends every thread's run
    $display("reset in mid-run");
    rst_ni = 1'b0;
    #1;
    check(run == '0, "threads run in reset");
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    apb_expect(thread_reg(0, "GJ_STATUS"), status_word(0, 0, 0), StatusFields);

    // A halt or soft reset that meets a withdrawn SEMTAKE in any cycle of its drain is kept
    $display("run control: halt and soft reset against a withdrawn SEMTAKE");
    apb_expect(reg_of("GJ_SEM_BASE") + 4 * 9, 32'h0);
    for (int unsigned r = 0; r < 2; r++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        logic [1:0] states[$];
        bit         slept;
        apb_write(thread_reg(1, "GJ_START_PC"), 32'h0100);
        apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START"));
        wait_redirect(1, 16'h0100);
        command_against_semtake(1, reg_of(r == 0 ? "GJ_RUN_HALT" : "GJ_RUN_SOFT_RESET"), k,
                                states);
        slept = 1'b0;
        foreach (states[i]) if (states[i] == 2'd3) slept = 1'b1;
        check(slept, $sformatf("%s, SEMTAKE in EX2 at W + %0d: no sleep", r == 0 ? "halt" :
                               "soft reset", k));
        check(states[(r == 0) ? 5 : 6] == 2'd0 && states[11] == 2'd0, $sformatf(
              "%s, SEMTAKE in EX2 at W + %0d: state %0d at the bound", r == 0 ? "halt" :
              "soft reset", k, states[(r == 0) ? 5 : 6]));
        apb_expect(thread_reg(1, "GJ_STATUS"), status_word(0, (r == 0) ? 1 : 6, 0),
                   32'h0000_0703);
        apb_expect(thread_reg(1, "GJ_PC"), (r == 0) ? 32'h0300 : 32'h0100);
      end
    end
    apb_write(reg_of("GJ_SEM_BASE") + 4 * 9, 32'h0);

    // A soft reset of a halted thread waits for its replay buffer
    $display("run control: soft reset of a halted thread behind the replay buffer");
    @(posedge clk_i);
    #1;
    replay_empty[1] = 1'b0;
    fork
      apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_SOFT_RESET"));
      begin
        repeat (3) @(posedge clk_i);
        for (int unsigned c = 0; c < 8; c++) begin
          #1;
          check(u_dut.state[1] == 2'd2, $sformatf("state %0d while the replay buffer drains",
                                                  u_dut.state[1]));
          @(posedge clk_i);
        end
        #1;
        replay_empty[1] = 1'b1;
        repeat (2) @(posedge clk_i);
        #1;
        check(u_dut.state[1] == 2'd0, "no halt two cycles after the replay buffer emptied");
      end
    join
    apb_expect(thread_reg(1, "GJ_STATUS"), status_word(0, 6, 0), 32'h0000_0773);

    // One command a write, the highest bit first
    $display("run control: several bits in one write");
    apb_write(thread_reg(1, "GJ_START_PC"), 32'h0140);
    apb_write(thread_reg(1, "GJ_PC"), 32'h0180);
    apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START") | reg_of("GJ_RUN_RESUME"));
    wait_redirect(1, 16'h0180);
    apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_HALT") | reg_of("GJ_RUN_SOFT_RESET"));
    repeat (4) @(posedge clk_i);
    apb_expect(thread_reg(1, "GJ_STATUS"), status_word(0, 6, 0), 32'h0000_0773);
    apb_expect(thread_reg(1, "GJ_PC"), 32'h0140);
    apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_STEP") | reg_of("GJ_RUN_RESUME") |
              reg_of("GJ_RUN_START"));
    wait_redirect(1, 16'h0140);
    check(u_dut.g_thread[1].u_thread.stepping_q, "resume and step together did not step");
    apb_write(thread_reg(1, "GJ_RUN_CTRL"), 32'h0);
    check(u_dut.state[1] == 2'd1, "a write of zero changed the state");
    apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_HALT") | reg_of("GJ_RUN_STEP"));
    repeat (4) @(posedge clk_i);
    apb_expect(thread_reg(1, "GJ_STATUS"), status_word(0, 1, 0), 32'h0000_0703);

    // A soft reset in each of the first cycles of a host halt's drain. The halt is written while
    // bundles are in RD, EX1 and EX2, so the drain takes four cycles (positions 0 to 3).
    $display("run control: soft reset in the first cycles of a host halt's drain");
    for (int unsigned busy = 0; busy < 2; busy++) begin
      for (int unsigned gap = 1; gap <= 4; gap++) begin
        string       what;
        logic [1:0]  states[$];
        int unsigned halted_at;
        int unsigned bound;
        int unsigned events;
        what = $sformatf("soft reset at W + %0d after a host halt", gap);
        if (busy) what = {what, ", replay buffer busy"};
        states.delete();
        apb_write(thread_reg(1, "GJ_START_PC"), 32'h0200);
        apb_write(thread_reg(1, "GJ_SYS_CAUSE"), 32'h1);
        apb_write(thread_reg(1, "GJ_RUN_CTRL"), reg_of("GJ_RUN_START"));
        wait_redirect(1, 16'h0200);
        events = 0;
        fork
          feed_bundles(1, 16'h0200, 24);
          begin
            // The halt lands in cycle W and the soft reset in cycle W + gap
            repeat (8) @(posedge clk_i);
            #1;
            if (busy) replay_empty[1] = 1'b0;
            fork
              begin
                decoded_write(1, 10'(reg_of("GJ_RUN_CTRL")), reg_of("GJ_RUN_HALT"));
                repeat (gap - 1) @(posedge clk_i);
                #1;
                decoded_write(1, 10'(reg_of("GJ_RUN_CTRL")), reg_of("GJ_RUN_SOFT_RESET"));
              end
              begin
                states.push_back(u_dut.state[1]);
                for (int unsigned c = 1; c < 20; c++) begin
                  @(posedge clk_i);
                  #1;
                  states.push_back(u_dut.state[1]);
                  if (u_dut.halt_event[1]) events++;
                  if (busy && c == 9) replay_empty[1] = 1'b1;
                end
              end
            join
          end
        join

        // Stopping from W + 1 through the reset's write, then Halted by the bound and not before
        halted_at = 0;
        for (int unsigned c = 1; c < states.size(); c++) begin
          if (states[c] == 2'd0 && halted_at == 0) halted_at = c;
          if (halted_at == 0) check(states[c] == 2'd2, $sformatf("%s: state %0d at W + %0d", what,
                                                                  states[c], c));
        end
        bound = gap + 6;
        if (busy && 9 + 2 > bound) bound = 9 + 2;
        check(states[0] == 2'd1, $sformatf("%s: state %0d at the halt's write", what, states[0]));
        check(halted_at > gap, $sformatf("%s: halted at W + %0d, before the soft reset's write",
                                         what, halted_at));
        check(halted_at != 0 && halted_at <= bound, $sformatf(
              "%s: halted at W + %0d, bound W + %0d", what, halted_at, bound));
        for (int unsigned c = halted_at; c < states.size(); c++)
          check(states[c] == 2'd0, $sformatf("%s: state %0d at W + %0d after the halt", what,
                                             states[c], c));
        check(events == 0, $sformatf("%s: %0d halt events", what, events));
        $display("  %s: drain position %0d, halted at W + %0d", what, gap - 1, halted_at);
        apb_expect(thread_reg(1, "GJ_STATUS"), status_word(0, 6, 0), StatusFields);
        apb_expect(thread_reg(1, "GJ_PC"), 32'h0200);
        apb_expect(thread_reg(1, "GJ_SYS_CAUSE"), 32'h0, 32'h1);
      end
    end

    $display("shortest wait from halt to a debug write: %0d cycles", min_halted_for);
    check(min_halted_for == header["GJ_DBG_HALT_CYCLES"] + 1,
          "no debug write waited for the halt to settle");
    $display("%0d errors", errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
