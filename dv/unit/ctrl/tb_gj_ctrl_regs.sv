// Control unit region and counter testbench

module tb_gj_ctrl_regs;
  import gj_pkg::*;

`ifdef GJ_SMALL
  localparam gj_cfg_t Cfg = GjSmallCfg;
  localparam string LineName = "GJ_REGION_LINE_SMALL";
`else
  localparam gj_cfg_t Cfg = GjLargeCfg;
  localparam string LineName = "GJ_REGION_LINE_LARGE";
`endif
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned RegionWrites = 400;
  localparam int unsigned ClearRounds = 24;

  logic                                             clk_i;
  logic                                             rst_ni;
  gj_apb_req_t                                      apb_req;
  gj_apb_rsp_t                                      apb_rsp;
  logic           [   Threads-1:0]                  event_out;
  gj_redirect_t   [   Threads-1:0]                  redirect;
  logic           [   Threads-1:0]                  kill;
  logic           [   Threads-1:0]                  run;
  logic           [   Threads-1:0]                  ctl_release;
  gj_crw_t                                          crw;
  logic           [          31:0]                  cr_rdata;
  gj_region_t     [   Threads-1:0][ NumRegions-1:0] regions;
  logic           [   Threads-1:0][            7:0] share;
  logic           [   Threads-1:0][            7:0] wait_bound;
  gj_regbus_req_t                                   dma_reg_req;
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

  int unsigned                                      errors;
  int unsigned                                      header        [string];

  gj_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req),
      .apb_rsp_o         (apb_rsp),
      .irq_i             ('0),
      .event_o           (event_out),
      .rd_info_i         ('0),
      .ctl_i             ('0),
      .mfault_i          ('0),
      .replay_empty_i    ('1),
      .kill_o            (kill),
      .redirect_o        (redirect),
      .run_o             (run),
      .ctl_release_o     (ctl_release),
      .crw_o             (crw),
      .cr_rd_thread_i    ('0),
      .cr_rd_num_i       ('0),
      .cr_rdata_o        (cr_rdata),
      .sat_i             ('0),
      .gold_i            ('0),
      .regions_o         (regions),
      .share_o           (share),
      .wait_bound_o      (wait_bound),
      .dma_reg_req_o     (dma_reg_req),
      .dma_reg_rsp_i     ('0),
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
      .dbg_scalar_rdata_i('0),
      .dbg_agu_rdata_i   ('0),
      .dbg_vector_rdata_i('0),
      .dbg_acc_rdata_i   ('0)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Number every cycle, cycle 0 being the one in which the reset ends
  int unsigned cycle;
  int unsigned beats_in     [int unsigned];
  int unsigned stalls_in    [int unsigned];
  int unsigned clear_cycle;
  int unsigned access_cycle;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      beats_in[cycle]  = 32'(dma_beat[0]) + 32'(dma_beat[1]);
      stalls_in[cycle] = 32'(|sched_perf.credit_stall);
      if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite
          && 32'(apb_req.paddr) == reg_of(
              "GJ_PERF_CTRL"
          )) begin
        clear_cycle = cycle;
      end
      if (apb_req.psel && !apb_req.penable) access_cycle = cycle + 1;
      cycle++;
    end
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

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
  endtask

  function automatic int unsigned reg_of(string name);
    if (!header.exists(name)) begin
      $error("header lacks %s", name);
      $fatal(1, "TEST FAILED");
    end
    return header[name];
  endfunction

  function automatic int unsigned thread_reg(int unsigned thread, string name);
    return reg_of("GJ_THREAD_BASE") + reg_of("GJ_THREAD_STRIDE") * thread + reg_of(name);
  endfunction

  function automatic int unsigned region_reg(int unsigned thread, int unsigned region,
                                             int unsigned word);
    return thread_reg(thread, "GJ_REGION_BASE") + reg_of("GJ_REGION_STRIDE") * region + 4 * word;
  endfunction

  // APB manager, with an optional DMA event pulse in the first access cycle
  task automatic apb_access(input bit write, input int unsigned address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error,
                            input logic [DmaChannels-1:0] event_pulse = '0);
    int unsigned waits;
    @(posedge clk_i);
    #1;
    apb_req.paddr   = ApbAddrBits'(address);
    apb_req.pwrite  = write;
    apb_req.pwdata  = wdata;
    apb_req.pstrb   = 4'hf;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    @(posedge clk_i);
    #1;
    apb_req.penable = 1'b1;

    // Hold the event for the first access cycle alone, in which the write takes effect
    dma_evt[0] = event_pulse;
    fork
      begin
        @(posedge clk_i);
        #1;
        dma_evt[0] = '0;
      end
    join_none
    waits = 0;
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

  task automatic apb_write(input int unsigned address, input logic [31:0] wdata,
                           input logic [DmaChannels-1:0] event_pulse = '0);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, address, wdata, rdata, error, event_pulse);
    check(!error, $sformatf("write to %h answered PSLVERR", address));
  endtask

  task automatic apb_read(input int unsigned address, output logic [31:0] rdata);
    logic error;
    apb_access(1'b0, address, '0, rdata, error);
    check(!error, $sformatf("read of %h answered PSLVERR", address));
  endtask

  task automatic apb_expect(input int unsigned address, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_read(address, rdata);
    check(rdata == expected, $sformatf("read %h: %h, expected %h", address, rdata, expected));
  endtask

  // Bounds of every region as the register rules give them
  logic [31:0] model_base [Threads][NumRegions];
  logic [31:0] model_limit[Threads][NumRegions];

  task automatic check_region_output(input int unsigned thread, input int unsigned region);
    check(
        regions[thread][region].base == model_base[thread][region]
          && regions[thread][region].limit == model_limit[thread][region],
        $sformatf(
        "thread %0d region %0d output %h to %h, expected %h to %h",
        thread,
        region,
        regions[thread][region].base,
        regions[thread][region].limit,
        model_base[thread][region],
        model_limit[thread][region]
        ));
  endtask

  // Sum the events of cycles first to last
  function automatic int unsigned sum_of(ref int unsigned events[int unsigned],
                                         input int unsigned first, input int unsigned last);
    int unsigned total = 0;
    for (int unsigned c = first; c <= last; c++) total += events[c];
    return total;
  endfunction

  initial begin
    logic        [31:0] rdata;
    logic        [31:0] value;
    logic        [31:0] line_mask;
    int unsigned        thread;
    int unsigned        region;
    int unsigned        expected;
    bit                 traffic_on;

    rst_ni      = 1'b0;
    apb_req     = '0;
    dma_evt     = '0;
    dma_beat    = '0;
    sched_perf  = '0;
    lsu_perf    = '0;
    cycle       = 0;
    clear_cycle = 0;
    read_header();
    line_mask = reg_of(LineName) - 1;
    $display("build: %0d threads, %0d-byte region lines", Threads, reg_of(LineName));
    check(reg_of(LineName) == Cfg.vec_bits / 8, "region line size is not the vector width");
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    // Reset values of the regions and the counters
    $display("reset values");
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        model_base[t][r]  = '0;
        model_limit[t][r] = (r == 0) ? 32'hffff_ffff : line_mask;
        apb_expect(region_reg(t, r, 0), model_base[t][r]);
        apb_expect(region_reg(t, r, 1), model_limit[t][r]);
        apb_expect(region_reg(t, r, 2), (r == 0) ? 32'hf : 32'h0);
        check_region_output(t, r);
      end
      apb_expect(thread_reg(t, "GJ_PERF_BUNDLES"), 0);
      apb_expect(thread_reg(t, "GJ_PERF_CREDIT_STALL"), 0);
    end
    apb_expect(reg_of("GJ_DMA_BEATS"), 0);
    apb_expect(reg_of("GJ_ISSUE_STALL"), 0);
    apb_expect(reg_of("GJ_CYCLE_HI"), 0);
    apb_read(reg_of("GJ_CYCLE_LO"), rdata);
    check(rdata == access_cycle, $sformatf(
          "CYCLE_LO %0d, expected %0d edges after the reset", rdata, access_cycle));

    // Region bounds keep their line bits whatever is written
    $display("region write masks, %0d writes", RegionWrites);
    for (int unsigned n = 0; n < RegionWrites; n++) begin
      thread = $urandom_range(Threads - 1);
      region = $urandom_range(NumRegions - 1);
      value  = $urandom();
      case (n % 8)
        0: value = '0;
        1: value = '1;
        2: value = value | line_mask;
        3: value = value & ~line_mask;
        default: ;
      endcase
      if ($urandom_range(1)) begin
        apb_write(region_reg(thread, region, 0), value);
        model_base[thread][region] = value & ~line_mask;
        apb_expect(region_reg(thread, region, 0), model_base[thread][region]);
      end else begin
        apb_write(region_reg(thread, region, 1), value);
        model_limit[thread][region] = value | line_mask;
        apb_expect(region_reg(thread, region, 1), model_limit[thread][region]);
      end
      check_region_output(thread, region);
    end
    for (int unsigned t = 0; t < Threads; t++) begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        apb_expect(region_reg(t, r, 0), model_base[t][r]);
        apb_expect(region_reg(t, r, 1), model_limit[t][r]);
        check_region_output(t, r);
      end
    end

    // The example of the control chapter: a one-line hole stays a hole
    apb_write(region_reg(0, 1, 0), 32'h0000_0000);
    apb_write(region_reg(0, 1, 1), 32'h0000_0fff);
    apb_write(region_reg(0, 2, 0), 32'h0000_1000 + reg_of(LineName) + 32'h10);
    apb_write(region_reg(0, 2, 1), 32'h0000_1fff);
    apb_expect(region_reg(0, 2, 0), 32'h0000_1000 + reg_of(LineName));
    apb_expect(region_reg(0, 1, 1), 32'h0000_0fff);

    // Clear the counters while beats and stalls keep coming
    $display("counter clear under traffic, %0d rounds", ClearRounds);
    traffic_on = 1'b1;
    fork
      begin
        while (traffic_on) begin
          @(posedge clk_i);
          #2;
          dma_beat = 2'($urandom());
          sched_perf.credit_stall = '0;
          sched_perf.credit_stall[0] = ($urandom_range(3) == 0);
        end
      end
      begin
        for (int unsigned round = 0; round < ClearRounds; round++) begin
          repeat ($urandom_range(6)) @(posedge clk_i);
          apb_write(reg_of("GJ_PERF_CTRL"), reg_of("GJ_PERF_CTRL_CLEAR"));
          if (round % 3 == 0) begin
            apb_read(reg_of("GJ_CYCLE_LO"), rdata);
            expected = access_cycle - clear_cycle - 1;
            check(rdata == expected, $sformatf(
                  "round %0d: CYCLE_LO %0d, expected %0d", round, rdata, expected));
          end
          repeat ($urandom_range(4)) @(posedge clk_i);
          apb_read(reg_of("GJ_DMA_BEATS"), rdata);
          expected = sum_of(beats_in, clear_cycle, access_cycle - 2);
          check(rdata == expected, $sformatf(
                "round %0d: DMA_BEATS %0d, expected %0d (clear in cycle %0d, read in %0d)",
                round,
                rdata,
                expected,
                clear_cycle,
                access_cycle
                ));
          apb_read(reg_of("GJ_ISSUE_STALL"), rdata);
          expected = sum_of(stalls_in, clear_cycle + 1, access_cycle - 1);
          check(rdata == expected, $sformatf(
                "round %0d: ISSUE_STALL %0d, expected %0d", round, rdata, expected));
        end
        traffic_on = 1'b0;
      end
    join
    dma_beat   = '0;
    sched_perf = '0;

    // A DMA event in the cycle of a SYS_CAUSE write stays set
    $display("event cause set while cleared");
    apb_write(thread_reg(0, "GJ_SYS_ENABLE"), 32'hff00);
    apb_write(thread_reg(0, "GJ_SYS_CAUSE"), 32'hffff);
    apb_expect(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0);
    apb_write(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0, 8'h02);
    apb_expect(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0200);
    apb_write(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0200, 8'h04);
    apb_expect(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0400);
    apb_write(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0400, 8'h04);
    apb_expect(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0400);
    check(event_out[0], "no event with a DMA cause enabled");
    apb_write(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0400);
    apb_expect(thread_reg(0, "GJ_SYS_CAUSE"), 32'h0);
    #1;
    check(!event_out[0], "event stays after its cause is cleared");

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
