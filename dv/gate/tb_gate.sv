// Gate-level testbench of the small build

module tb_gate;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;

  localparam gj_cfg_t Cfg = GjSmallCfg;
  localparam int unsigned Threads = Cfg.threads;
  typedef gj_dma_req_small_t dma_req_t;
  typedef gj_dma_rsp_small_t dma_rsp_t;

  localparam logic [31:0] PmemWindow = 32'h0000_0000;
  localparam logic [31:0] DmemWindow = 32'h0010_0000;
  localparam logic [15:0] RegThreadBase = 16'h1000;
  localparam logic [15:0] RegThreadStride = 16'h0400;
  localparam logic [15:0] RegStartPc = 16'h0000;
  localparam logic [15:0] RegRunCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [31:0] RunStart = 32'h1;
  localparam int unsigned StatusStateLsb = 0;
  localparam int unsigned StatusCauseLsb = 4;
  localparam int unsigned ResultAddr = 32'h100;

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
  longint unsigned               watchdog_limit = 400_000;
  int unsigned                   errors = 0;
  int unsigned                   unknown_cycles = 0;
  bit                            out_of_reset = 1'b0;

  initial clk = 1'b0;
  always #1250ps clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) begin
      $error("watchdog: no end after %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // The netlist's ports are flat vectors of the same widths
`define GJ_TB_DUT gj_dsp_small
`include "dv/tb/gj_tb_wiring.svh"

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // Collect the control outputs
  function automatic logic [12+Threads-1:0] control_outputs();
    return {
      dma_req.aw_valid,
      dma_req.w_valid,
      dma_req.b_ready,
      dma_req.ar_valid,
      dma_req.r_ready,
      host_rsp.aw_ready,
      host_rsp.w_ready,
      host_rsp.b_valid,
      host_rsp.ar_ready,
      host_rsp.r_valid,
      apb_rsp.pready,
      apb_rsp.pslverr,
      events
    };
  endfunction

  // Check the control outputs in every cycle after reset
  always @(negedge clk) begin
    if (out_of_reset && $isunknown(control_outputs())) begin
      unknown_cycles++;
      if (unknown_cycles <= 5)
        fail($sformatf("cycle %0d: control outputs %b hold X or Z", cycle, control_outputs()));
    end
  end

  // Load through the host port
  task automatic load_program(gj_program prog);
    packet_t            packets[$];
    byte unsigned       bytes  [$];
    logic         [1:0] resp;
    prog.pack(packets);
    foreach (packets[p])
      for (int unsigned k = 0; k < PacketBits / 8; k++) bytes.push_back(packets[p][8*k+:8]);
    u_host.write_bytes(PmemWindow + (prog.base / 32) * 32, bytes, resp);
    if (resp != AxiOkay) fail($sformatf("program load answered %0d", resp));
  endtask

  task automatic read_data(logic [31:0] addr, int unsigned count, output byte unsigned bytes[$]);
    logic [1:0] resp;
    u_host.read_bytes(DmemWindow + addr, count, bytes, resp);
    if (resp != AxiOkay) fail($sformatf("data read at %h answered %0d", addr, resp));
  endtask

  // Control a thread through APB
  task automatic reg_write(logic [15:0] addr, logic [31:0] value);
    logic error;
    u_apb.write(addr, value, error);
    if (error) fail($sformatf("APB write %h answered PSLVERR", addr));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] value);
    logic error;
    u_apb.read(addr, value, error);
    if (error) fail($sformatf("APB read %h answered PSLVERR", addr));
  endtask

  // Run the scalar case on thread 0 and compare its dump with the reference model
  task automatic run_scalar_case();
    gj_test_case         tc;
    gj_ref_thread        model;
    logic         [31:0] status;
    byte unsigned        back   [$];
    longint unsigned     start;

    tc = scalar_case(Cfg);
    model = new(Cfg, 0);
    model.mem = new[Cfg.dmem_bytes];
    model.load_program(tc.progs[0].base, tc.progs[0].words);
    model.pc = 16'(tc.progs[0].base);
    void'(model.run(tc.max_bundles));
    if (model.state != RunHalted) fail($sformatf("model ended in state %0d", model.state));

    $display("tb_gate: loading %s", tc.name);
    load_program(tc.progs[0]);
    reg_write(RegThreadBase + RegStartPc, 32'(tc.progs[0].base));
    reg_write(RegThreadBase + RegRunCtrl, RunStart);

    $display("tb_gate: running thread 0");
    start = cycle;
    do begin
      repeat (20) @(posedge clk);
      reg_read(RegThreadBase + RegStatus, status);
      if (cycle - start > tc.max_cycles) begin
        fail("thread 0 did not halt");
        return;
      end
    end while (status[StatusStateLsb+:2] != 2'd0);
    $display("tb_gate: thread 0 halted after %0d cycles, status %h", cycle - start, status);
    if (status[StatusCauseLsb+:3] != FaultNone)
      fail($sformatf("thread 0 halted with cause %0d", status[StatusCauseLsb+:3]));

    $display("tb_gate: comparing the register dump");
    read_data(ResultAddr, 4 * NumSregs, back);
    foreach (back[k])
      if (back[k] !== model.mem[ResultAddr+k])
        fail($sformatf("byte %h of the dump: %h, expected %h", ResultAddr + k, back[k],
                       model.mem[ResultAddr+k]));
  endtask

  initial begin
    $display("tb_gate: scalar case on the small build, %0d threads", Threads);

    // Hold reset from the start, because the netlist's registers begin unknown
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;
    repeat (16) @(posedge clk);
    $display("tb_gate: out of reset, control outputs %b", control_outputs());

    run_scalar_case();

    if (unknown_cycles != 0) fail($sformatf("control outputs unknown in %0d cycles", unknown_cycles));
    if (errors != 0) begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
