// Bus model self-test

module tb_bfm;
  import gj_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst_n;

  gj_host_req_t host_req;
  gj_host_rsp_t host_rsp;
  gj_apb_req_t apb_req;
  gj_apb_rsp_t apb_rsp;
  logic [NumIrqs-1:0] irq;

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  byte unsigned shadow[logic [31:0]];

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // Host manager into the memory model at host width
  gj_axi_host_bfm u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (host_req),
      .rsp_i (host_rsp)
  );

  gj_axi_mem_bfm #(
      .DataBits(HostDataBits),
      .IdBits  (HostIdBits),
      .AddrBits(HostAddrBits),
      .req_t   (gj_host_req_t),
      .rsp_t   (gj_host_rsp_t)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (host_req),
      .rsp_o (host_rsp)
  );

  // APB manager into a small register completer
  gj_apb_bfm u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  logic [31:0] apb_regs[16];
  int unsigned apb_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rsp <= '0;
      apb_wait = 0;
    end else begin
      apb_rsp.pready <= 1'b0;
      if (apb_req.psel && apb_req.penable && !apb_rsp.pready) begin
        if (apb_wait == 0) apb_wait = $urandom_range(3) + 1;
        if (--apb_wait == 0) begin
          apb_rsp.pready  <= 1'b1;
          apb_rsp.pslverr <= apb_req.paddr >= 16'h0040;
          apb_rsp.prdata  <= apb_req.paddr >= 16'h0040 ? 32'h0 : apb_regs[apb_req.paddr[5:2]];
          if (apb_req.pwrite && apb_req.paddr < 16'h0040)
            apb_regs[apb_req.paddr[5:2]] <= apb_req.pwdata;
        end
      end
    end
  end

  gj_irq_bfm u_irq (
      .clk_i (clk),
      .rst_ni(rst_n),
      .irq_o (irq)
  );

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // Expected address of beat n, written from the AXI4 burst rules
  function automatic logic [31:0] expected_addr(
      logic [31:0] addr, logic [1:0] burst, int unsigned size, int unsigned beats, int unsigned n);
    int unsigned bytes = 1 << size;
    logic [31:0] span = bytes * beats;
    logic [31:0] low;
    if (burst == AxiFixed) return addr;
    if (burst == AxiWrap) begin
      low = addr & ~(span - 1);
      return low | ((addr + n * bytes) & (span - 1));
    end
    return n == 0 ? addr : (addr & ~(bytes - 1)) + n * bytes;
  endfunction

  // Random burst of any type and size, strobes inside each beat
  task automatic random_burst(input logic [31:0] region);
    logic [1:0] burst;
    int unsigned size;
    int unsigned beats;
    logic [31:0] addr;
    logic [63:0] data[$];
    logic [7:0] strb[$];
    logic [63:0] rdata[$];
    logic [1:0] resp;
    size  = $urandom_range(3);
    burst = 2'($urandom_range(2));
    case (burst)
      AxiWrap:  beats = 2 << $urandom_range(3);
      AxiFixed: beats = $urandom_range(4, 1);
      default:  beats = $urandom_range(16, 1);
    endcase
    addr = region + $urandom_range(1023);
    if (burst == AxiWrap) addr = addr & ~((1 << size) - 1);

    for (int unsigned n = 0; n < beats; n++) begin
      logic [31:0] beat = expected_addr(addr, burst, size, beats, n);
      logic [31:0] lane_low = beat & ~((1 << size) - 1);
      logic [63:0] word = {$urandom, $urandom};
      logic [ 7:0] mask = '0;
      for (int unsigned i = 0; i < 8; i++) begin
        logic [31:0] byte_addr = (beat & ~32'h7) + i;
        if (byte_addr >= beat && byte_addr < lane_low + (1 << size) && $urandom_range(3) != 0) begin
          mask[i] = 1'b1;
          shadow[byte_addr] = word[8*i+:8];
        end
      end
      data.push_back(word);
      strb.push_back(mask);
    end
    u_host.write(addr, burst, 3'(size), data, strb, resp);
    if (resp != AxiOkay) fail($sformatf("write at %h answered %0d", addr, resp));

    u_host.read(addr, burst, 3'(size), beats, rdata, resp);
    if (resp != AxiOkay) fail($sformatf("read at %h answered %0d", addr, resp));
    foreach (rdata[n]) begin
      logic [31:0] beat = expected_addr(addr, burst, size, beats, n);
      logic [31:0] lane_low = beat & ~((1 << size) - 1);
      for (int unsigned i = 0; i < 8; i++) begin
        logic [31:0] byte_addr = (beat & ~32'h7) + i;
        if (byte_addr >= beat && byte_addr < lane_low + (1 << size) && shadow.exists(
                byte_addr
            ) && rdata[n][8*i+:8] !== shadow[byte_addr])
          fail($sformatf(
               "burst %0d size %0d at %h beat %0d byte %h: read %h, expected %h",
               burst,
               size,
               addr,
               n,
               byte_addr,
               rdata[n][8*i+:8],
               shadow[byte_addr]
               ));
      end
    end
  endtask

  initial begin
    logic         [ 1:0] resp;
    byte unsigned        bytes [$];
    byte unsigned        back  [$];
    logic         [31:0] rdata;
    logic                error;
    int unsigned         seen;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("tb_bfm: byte loads through INCR bursts");
    for (int unsigned i = 0; i < 300; i++) bytes.push_back(8'($urandom));
    u_host.write_bytes(32'h0000_0ff3, bytes, resp);
    u_host.read_bytes(32'h0000_0ff3, bytes.size(), back, resp);
    if (back != bytes) fail("byte string read back differs");
    for (int unsigned i = 0; i < bytes.size(); i++) shadow[32'h0ff3+i] = bytes[i];

    $display("tb_bfm: 300 random bursts, INCR, WRAP, FIXED and narrow");
    u_dut.latency_min = 1;
    u_dut.latency_max = 30;
    for (int unsigned i = 0; i < 300; i++) random_burst(32'h0001_0000 * (i % 4));

    $display("tb_bfm: SLVERR on a chosen range");
    u_dut.error_en = 1'b1;
    u_dut.error_lo = 32'h0002_0100;
    u_dut.error_hi = 32'h0002_01ff;
    u_host.read_bytes(32'h0002_00f0, 32, back, resp);
    if (resp != AxiSlvErr) fail("read over the error range was not refused");
    u_host.read_bytes(32'h0002_0000, 32, back, resp);
    if (resp != AxiOkay) fail("read outside the error range was refused");
    u_host.write_bytes(32'h0002_01f8, bytes[0:15], resp);
    if (resp != AxiSlvErr) fail("write over the error range was not refused");
    u_dut.error_en = 1'b0;

    $display("tb_bfm: APB writes, reads and PSLVERR");
    for (int unsigned i = 0; i < 16; i++) u_apb.write(16'(4 * i), 32'hc0de_0000 + i, error);
    for (int unsigned i = 0; i < 16; i++) begin
      u_apb.read(16'(4 * i), rdata, error);
      if (error || rdata != 32'hc0de_0000 + i)
        fail($sformatf("APB register %0d read %h", i, rdata));
    end
    u_apb.read(16'h0100, rdata, error);
    if (!error) fail("APB read of an undefined address gave no PSLVERR");

    $display("tb_bfm: interrupt pulses");
    seen = 0;
    fork
      u_irq.pulse(5, 1);
      begin
        repeat (4) begin
          @(posedge clk);
          if (irq[5]) seen++;
        end
      end
    join
    if (seen != 1) fail($sformatf("irq pulse lasted %0d cycles", seen));

    $display("tb_bfm: reset in mid-traffic, then an access in the first cycle after reset");
    u_dut.latency_min = 20;
    u_dut.latency_max = 200;
    u_host.valid_gap_pct = 0;
    fork
      begin
        u_host.write_bytes(32'h0003_0000, bytes, resp);
      end
      begin
        repeat (40) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    u_host.abandon();
    u_apb.abandon();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    u_host.write_bytes(32'h0003_1000, bytes[0:63], resp);
    u_host.read_bytes(32'h0003_1000, 64, back, resp);
    if (back != bytes[0:63]) fail("access after reset read back wrong data");

    $display("tb_bfm: %0d write bursts, %0d read bursts, %0d protocol errors", u_dut.write_bursts,
             u_dut.read_bursts,
             u_dut.protocol_errors + u_host.protocol_errors + u_apb.protocol_errors);
    errors += u_dut.protocol_errors + u_host.protocol_errors + u_apb.protocol_errors;
    if (errors != 0) begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
