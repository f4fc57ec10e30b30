// Host port unit testbench

module tb_gj_host
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
);

  localparam int unsigned LineBytes = Cfg.vec_bits / 8;
  localparam int unsigned MemBytes = Cfg.dmem_bytes;
  localparam int unsigned Lines = MemBytes / LineBytes;
  localparam int unsigned PmBytes = 65536;
  localparam logic [31:0] DmBase = 32'h0010_0000;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  typedef struct {
    logic [HostIdBits-1:0] id;
    logic [31:0]           addr;
    int unsigned           len;
    int unsigned           size;
    logic [1:0]            burst;
  } burst_t;

  logic                            clk = 1'b0;
  logic                            rst_n;
  gj_host_req_t                    axi_req = '0;
  gj_host_rsp_t                    axi_rsp;
  gj_pm_req_t                      pm_req;
  logic         [  PacketBits-1:0] pm_wdata;
  logic                            pm_gnt;
  logic         [  PacketBits-1:0] pm_rdata;
  gj_bank_req_t                    bank_req;
  logic         [   LineBytes-1:0] bank_mask;
  logic         [Cfg.vec_bits-1:0] bank_wdata;
  logic                            bank_gnt;
  logic                            bank_rvalid;
  logic         [Cfg.vec_bits-1:0] bank_rdata;

  always #5 clk = ~clk;

  gj_host #(
      .Cfg      (Cfg),
      .axi_req_t(gj_host_req_t),
      .axi_rsp_t(gj_host_rsp_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .axi_req_i    (axi_req),
      .axi_rsp_o    (axi_rsp),
      .pm_req_o     (pm_req),
      .pm_wdata_o   (pm_wdata),
      .pm_gnt_i     (pm_gnt),
      .pm_rdata_i   (pm_rdata),
      .bank_req_o   (bank_req),
      .bank_mask_o  (bank_mask),
      .bank_wdata_o (bank_wdata),
      .bank_gnt_i   (bank_gnt),
      .bank_rvalid_i(bank_rvalid),
      .bank_rdata_i (bank_rdata)
  );

  // Knobs
  int unsigned                     pm_gnt_pct = 60;
  int unsigned                     bank_gnt_pct = 60;
  int unsigned                     ready_pct = 70;
  int unsigned                     valid_pct = 80;

  int unsigned                     errors = 0;
  int unsigned                     bursts = 0;
  int unsigned                     decerr_bursts = 0;
  int unsigned                     type_count        [          4]          [4];

  // Memories and the reference image
  logic         [  PacketBits-1:0] pm                [PmemPackets];
  logic         [Cfg.vec_bits-1:0] dm                [      Lines];
  byte unsigned                    ref_pm            [    PmBytes];
  byte unsigned                    ref_dm            [   MemBytes];

  // Bytes reserved by the burst in flight on each side
  bit                              write_busy        [logic         [31:0]];
  bit                              read_busy         [logic         [31:0]];
  burst_t                          recent            [          $];

  function automatic void fail(string what);
    errors++;
    $error("tb_gj_host: %s", what);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // Beat address and byte lanes after the AXI4 rules
  function automatic logic [31:0] beat_addr(burst_t b, int unsigned n);
    int unsigned bytes = 1 << b.size;
    int unsigned total;
    logic [31:0] base;
    case (b.burst)
      AxiFixed: return b.addr;
      AxiWrap: begin
        total = bytes * (b.len + 1);
        base  = (b.addr / total) * total;
        return base + (b.addr - base + n * bytes) % total;
      end
      default:  return n == 0 ? b.addr : (b.addr / bytes) * bytes + n * bytes;
    endcase
  endfunction

  function automatic logic [7:0] beat_lanes(burst_t b, int unsigned n);
    logic [31:0] a = beat_addr(b, n);
    int unsigned first = a % 8;
    int unsigned last = ((a / (1 << b.size)) * (1 << b.size)) % 8 + (1 << b.size) - 1;
    logic [7:0] lanes = '0;
    for (int i = first; i <= last; i++) lanes[i] = 1'b1;
    return lanes;
  endfunction

  function automatic int region(logic [31:0] a);
    if (a < PmBytes) return 1;
    if (a >= DmBase && a < DmBase + MemBytes) return 2;
    return 0;
  endfunction

  function automatic byte unsigned ref_byte(logic [31:0] a);
    case (region(
        a
    ))
      1: return ref_pm[a];
      2: return ref_dm[a-DmBase];
      default: return 8'h00;
    endcase
  endfunction

  function automatic void ref_write(logic [31:0] a, byte unsigned v);
    case (region(
        a
    ))
      1: ref_pm[a] = v;
      2: ref_dm[a-DmBase] = v;
      default: ;
    endcase
  endfunction

  function automatic bit overlaps(burst_t b, ref bit busy[logic [31:0]]);
    for (int n = 0; n <= b.len; n++) begin
      logic [31:0] a = (beat_addr(b, n) / 8) * 8;
      for (int i = 0; i < 8; i++) if (busy.exists(a + i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void reserve(burst_t b, ref bit busy[logic [31:0]]);
    busy.delete();
    for (int n = 0; n <= b.len; n++) begin
      logic [31:0] a = (beat_addr(b, n) / 8) * 8;
      for (int i = 0; i < 8; i++) busy[a+i] = 1'b1;
    end
  endfunction

  // Random burst in a window: 1 program memory, 2 data memory, 0 unmapped
  function automatic burst_t random_burst(int where);
    burst_t      b;
    int unsigned bytes;
    b.id    = HostIdBits'($urandom);
    b.size  = $urandom_range(3, 0);
    bytes   = 1 << b.size;
    b.burst = 2'($urandom_range(2, 0));
    case (b.burst)
      AxiWrap:  b.len = (2 << $urandom_range(3, 0)) - 1;
      AxiFixed: b.len = $urandom_range(15, 0);
      default:  b.len = chance(20) ? $urandom_range(63, 16) : $urandom_range(15, 0);
    endcase
    case (where)
      1: b.addr = $urandom_range(PmBytes - 1, 0);
      2: b.addr = DmBase + $urandom_range(MemBytes - 1, 0);
      default:
      case ($urandom_range(
          2, 0
      ))
        0: b.addr = PmBytes + $urandom_range(DmBase - PmBytes - 1, 0);
        1: b.addr = DmBase + MemBytes + $urandom_range(32'h0fff_ffff, 0);
        default: b.addr = 32'hf000_0000 + $urandom_range(32'h0fff_ffff, 0);
      endcase
    endcase
    if (b.burst == AxiWrap || chance(50)) b.addr = (b.addr / bytes) * bytes;
    // Keep an INCR burst inside its 4 KiB page
    if (b.burst == AxiIncr) begin
      while (((b.addr / bytes) * bytes + b.len * bytes + bytes - 1) / 4096 != b.addr / 4096)
      b.len--;
    end
    return b;
  endfunction

  // Write burst, address and data concurrently, then the response
  task automatic axi_write(burst_t b, output logic [1:0] resp);
    logic [7:0] lanes;
    fork
      begin
        @(negedge clk);
        axi_req.aw_valid = 1'b1;
        axi_req.aw = '{
            id: b.id,
            addr: b.addr,
            len: 8'(b.len),
            size: 3'(b.size),
            burst: b.burst
        };
        do @(posedge clk); while (!axi_rsp.aw_ready);
        @(negedge clk);
        axi_req.aw_valid = 1'b0;
      end
      begin
        for (int n = 0; n <= b.len; n++) begin
          @(negedge clk);
          axi_req.w_valid = 1'b0;
          while (!chance(valid_pct)) @(negedge clk);
          lanes = beat_lanes(b, n);
          axi_req.w_valid = 1'b1;
          axi_req.w.data = {$urandom, $urandom};
          axi_req.w.strb = chance(70) ? lanes : lanes & 8'($urandom);
          axi_req.w.last = n == b.len;
          do @(posedge clk); while (!axi_rsp.w_ready);
          for (int i = 0; i < 8; i++) begin
            if (axi_req.w.strb[i]) ref_write((beat_addr(b, n) / 8) * 8 + i, axi_req.w.data[8*i+:8]);
          end
        end
        @(negedge clk);
        axi_req.w_valid = 1'b0;
      end
    join
    forever begin
      @(negedge clk);
      axi_req.b_ready = chance(ready_pct);
      @(posedge clk);
      if (axi_rsp.b_valid && axi_req.b_ready) break;
    end
    resp = axi_rsp.b.resp;
    if (axi_rsp.b.id != b.id)
      fail($sformatf("B id %0d for a write with id %0d", axi_rsp.b.id, b.id));
    @(negedge clk);
    axi_req.b_ready = 1'b0;
  endtask

  // Read burst, each beat checked against the reference
  task automatic axi_read(burst_t b, output int unsigned bad);
    logic [31:0] a;
    logic [ 7:0] lanes;
    int          n = 0;
    bad = 0;
    @(negedge clk);
    axi_req.ar_valid = 1'b1;
    axi_req.ar = '{id: b.id, addr: b.addr, len: 8'(b.len), size: 3'(b.size), burst: b.burst};
    do @(posedge clk); while (!axi_rsp.ar_ready);
    @(negedge clk);
    axi_req.ar_valid = 1'b0;
    while (n <= b.len) begin
      axi_req.r_ready = chance(ready_pct);
      @(posedge clk);
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        a = beat_addr(b, n);
        lanes = beat_lanes(b, n);
        if (axi_rsp.r.id != b.id) begin
          fail($sformatf("R id %0d for a read with id %0d", axi_rsp.r.id, b.id));
          bad++;
        end
        if (axi_rsp.r.last != (n == b.len)) begin
          fail($sformatf("RLAST wrong on beat %0d of %0d", n, b.len + 1));
          bad++;
        end
        if (axi_rsp.r.resp != (region(a) == 0 ? AxiDecErr : AxiOkay)) begin
          fail($sformatf("read of %h answered %0d", a, axi_rsp.r.resp));
          bad++;
        end
        for (int i = 0; i < 8; i++) begin
          if (lanes[i] && region(
                  a
              ) != 0 && axi_rsp.r.data[8*i+:8] != ref_byte(
                  (a / 8) * 8 + i
              )) begin
            fail($sformatf(
                 "read of %h lane %0d is %h, expected %h",
                 a,
                 i,
                 axi_rsp.r.data[8*i+:8],
                 ref_byte(
                     (a / 8) * 8 + i
                 )
                 ));
            bad++;
          end
        end
        n++;
      end
      @(negedge clk);
    end
    axi_req.r_ready = 1'b0;
  endtask

  task automatic write_checked(burst_t b);
    logic [1:0] resp;
    axi_write(b, resp);
    bursts++;
    type_count[b.burst][b.size]++;
    if (resp != (region(b.addr) == 0 ? AxiDecErr : AxiOkay))
      fail($sformatf("write to %h answered %0d", b.addr, resp));
    if (resp == AxiDecErr) decerr_bursts++;
  endtask

  task automatic read_checked(burst_t b);
    int unsigned bad;
    axi_read(b, bad);
    bursts++;
    type_count[b.burst][b.size]++;
    if (region(b.addr) == 0) decerr_bursts++;
  endtask

  // Program memory model, access the cycle after the grant and read data the cycle after that
  logic       [           3:0] pm_lost_q;
  logic                        pm_allow_q;
  gj_pm_req_t                  pm_prev_q;
  gj_pm_req_t                  pm_taken_q;
  logic       [PacketBits-1:0] pm_wdata_q;
  logic       [PacketBits-1:0] pm_rdata_q;

  assign pm_gnt   = pm_req.valid && (pm_allow_q || pm_lost_q == 4'd3);
  assign pm_rdata = pm_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_lost_q  <= '0;
      pm_allow_q <= 1'b0;
      pm_prev_q  <= '0;
      pm_taken_q <= '0;
    end else begin
      pm_allow_q <= chance(pm_gnt_pct);
      pm_lost_q  <= pm_req.valid && !pm_gnt ? pm_lost_q + 4'd1 : 4'd0;
      pm_prev_q  <= pm_req.valid && !pm_gnt ? pm_req : '0;
      if (pm_prev_q.valid && pm_req != pm_prev_q)
        fail("program memory request changed before its grant");
      pm_taken_q <= pm_gnt ? pm_req : '0;
      pm_wdata_q <= pm_wdata;
      if (pm_taken_q.valid && pm_taken_q.write) pm[pm_taken_q.packet] <= pm_wdata_q;
      pm_rdata_q <= pm_taken_q.valid && !pm_taken_q.write ? pm[pm_taken_q.packet] :
          {PacketBits{1'bx}};
    end
  end

  // Bank model, the host wins after losing 15 cycles running
  logic         [3:0]                   bank_lost_q;
  logic                                 bank_allow_q;
  gj_bank_req_t                         bank_prev_q;
  logic         [1:0]                   rvalid_q;
  logic         [1:0][Cfg.vec_bits-1:0] rdata_q;

  assign bank_gnt    = bank_req.valid && (bank_allow_q || bank_lost_q == 4'd15);
  assign bank_rvalid = rvalid_q[1];
  assign bank_rdata  = rdata_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_lost_q  <= '0;
      bank_allow_q <= 1'b0;
      bank_prev_q  <= '0;
      rvalid_q     <= '0;
    end else begin
      bank_allow_q <= chance(bank_gnt_pct);
      bank_lost_q  <= bank_req.valid && !bank_gnt ? bank_lost_q + 4'd1 : 4'd0;
      bank_prev_q  <= bank_req.valid && !bank_gnt ? bank_req : '0;
      if (bank_prev_q.valid && bank_req != bank_prev_q)
        fail("bank request changed before its grant");
      if (bank_gnt && bank_req.write) begin
        for (int k = 0; k < LineBytes; k++)
        if (bank_mask[k]) dm[bank_req.line][8*k+:8] <= bank_wdata[8*k+:8];
      end
      rvalid_q <= {rvalid_q[0], bank_gnt && !bank_req.write};
      rdata_q <= {
        rdata_q[0], bank_gnt && !bank_req.write ? dm[bank_req.line] : {Cfg.vec_bits{1'bx}}
      };
    end
  end

  // No ready while in reset
  always @(posedge clk) begin
    if (!rst_n && (axi_rsp.aw_ready || axi_rsp.w_ready || axi_rsp.ar_ready || axi_rsp.b_valid || axi_rsp.r_valid))
      fail("ready or valid high in reset");
    if (!rst_n && (pm_req.valid || bank_req.valid)) fail("memory request in reset");
  end

  // Watchdog
  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "tb_gj_host: watchdog expired after %0d cycles", cycle);
  end

  task automatic compare_memories(string what);
    int unsigned bad = 0;
    for (int unsigned a = 0; a < PmBytes; a++) begin
      if (pm[a/32][8*(a%32)+:8] !== ref_pm[a]) begin
        if (bad < 8)
          fail($sformatf(
               "%s: program byte %h is %h, expected %h", what, a, pm[a/32][8*(a%32)+:8], ref_pm[a]
               ));
        bad++;
      end
    end
    for (int unsigned a = 0; a < MemBytes; a++) begin
      if (dm[a/LineBytes][8*(a%LineBytes)+:8] !== ref_dm[a]) begin
        if (bad < 16)
          fail($sformatf(
               "%s: data byte %h is %h, expected %h",
               what,
               a,
               dm[a/LineBytes][8*(a%LineBytes)+:8],
               ref_dm[a]
               ));
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d bytes differ", what, bad));
    else $display("  %s: both memories match the reference", what);
  endtask

  task automatic take_memories();
    for (int unsigned a = 0; a < PmBytes; a++) ref_pm[a] = pm[a/32][8*(a%32)+:8];
    for (int unsigned a = 0; a < MemBytes; a++) ref_dm[a] = dm[a/LineBytes][8*(a%LineBytes)+:8];
  endtask

  // Every burst type and size into both windows, read back, plus unmapped addresses
  task automatic test_directed();
    burst_t b;
    for (int where = 0; where < 3; where++) begin
      for (int t = 0; t < 3; t++) begin
        for (int s = 0; s < 4; s++) begin
          do begin
            b = random_burst(where);
            b.size = s;
            b.burst = 2'(t);
            b.addr = (b.addr / (1 << s)) * (1 << s);
            if (t == AxiWrap) b.len = 7;
            if (t == AxiIncr) b.len = 11;
          end while (t == AxiIncr && (b.addr % 4096) + 12 * 8 >= 4096);
          write_checked(b);
          read_checked(b);
        end
      end
    end
    $display("  36 write and read-back pairs done, %0d answered DECERR", decerr_bursts);
    compare_memories("directed");
  endtask

  // Concurrent random reads and writes on separate bytes, reads often of recent writes
  task automatic test_random(int unsigned count);
    int unsigned writes = 0;
    int unsigned reads = 0;
    fork
      while (writes < count) begin
        burst_t b;
        int     where = $urandom_range(9, 0) < 2 ? 0 : $urandom_range(2, 1);
        do b = random_burst(where); while (overlaps(b, read_busy));
        reserve(b, write_busy);
        write_checked(b);
        write_busy.delete();
        recent.push_back(b);
        if (recent.size() > 8) void'(recent.pop_front());
        writes++;
        if (writes % 100 == 0) $display("[%0t] %0d writes, %0d reads", $time, writes, reads);
      end
      while (reads < count) begin
        burst_t b;
        int     where = $urandom_range(9, 0) < 2 ? 0 : $urandom_range(2, 1);
        do begin
          if (recent.size() != 0 && chance(50)) b = recent[$urandom_range(recent.size()-1, 0)];
          else b = random_burst(where);
          if (overlaps(b, write_busy)) @(negedge clk);
        end while (overlaps(
            b, write_busy
        ));
        reserve(b, read_busy);
        read_checked(b);
        read_busy.delete();
        reads++;
      end
    join
    compare_memories("random traffic");
  endtask

  // Beat rate with the memories always granting
  task automatic test_rate();
    burst_t          b;
    longint unsigned first;
    longint unsigned last;
    int unsigned     beats;
    pm_gnt_pct   = 100;
    bank_gnt_pct = 100;
    ready_pct    = 100;
    valid_pct    = 100;
    b = '{id: 1, addr: DmBase + 32'h400, len: 15, size: 3, burst: AxiIncr};
    fork
      write_checked(b);
      begin
        beats = 0;
        while (beats < 16) begin
          @(posedge clk);
          if (axi_req.w_valid && axi_rsp.w_ready) begin
            if (beats == 0) first = cycle;
            last = cycle;
            beats++;
          end
        end
      end
    join
    $display("  data memory write: 16 beats in %0d cycles", last - first + 1);
    if (last - first + 1 != 16) fail("data memory writes below one beat a cycle");
    fork
      read_checked(b);
      begin
        beats = 0;
        while (beats < 16) begin
          @(posedge clk);
          if (axi_rsp.r_valid && axi_req.r_ready) begin
            if (beats == 0) first = cycle;
            last = cycle;
            beats++;
          end
        end
      end
    join
    $display("  data memory read: 16 beats in %0d cycles", last - first + 1);
    if (last - first + 1 != 16) fail("data memory reads below one beat a cycle");
    b.addr = 32'h0000_0400;
    fork
      read_checked(b);
      begin
        beats = 0;
        while (beats < 16) begin
          @(posedge clk);
          if (axi_rsp.r_valid && axi_req.r_ready) begin
            if (beats == 0) first = cycle;
            last = cycle;
            beats++;
          end
        end
      end
    join
    $display("  program memory read: 16 beats in %0d cycles", last - first + 1);
    if (last - first + 1 != 16) fail("program memory reads below one beat a cycle");
    fork
      write_checked(b);
      begin
        beats = 0;
        while (beats < 16) begin
          @(posedge clk);
          if (axi_req.w_valid && axi_rsp.w_ready) begin
            if (beats == 0) first = cycle;
            last = cycle;
            beats++;
          end
        end
      end
    join
    $display(
        "  program memory write: 16 beats in %0d cycles (read, merge and write of each packet)",
        last - first + 1);
    compare_memories("beat rate");
  endtask

  // Two single-beat writes in a row into one program memory packet
  task automatic test_packet();
    burst_t b;
    logic [31:0] base;
    for (int i = 0; i < 32; i++) begin
      base = 32'h0000_2000 + 32 * (i % 4);
      b = '{id: 2, addr: base + 8 * $urandom_range(3, 0), len: 0, size: 3, burst: AxiIncr};
      write_checked(b);
      b.size = $urandom_range(3, 0);
      b.addr = base + ($urandom_range(31, 0) / (1 << b.size)) * (1 << b.size);
      write_checked(b);
    end
    compare_memories("packet merges");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset();
    burst_t b;
    logic [1:0] resp;
    for (int round = 0; round < 4; round++) begin
      fork
        begin : traffic
          test_random(1000);
        end
        begin
          repeat ($urandom_range(600, 50)) @(posedge clk);
          #2;
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      $display("[%0t] reset in mid-traffic", $time);
      axi_req = '0;
      write_busy.delete();
      read_busy.delete();
      recent.delete();
      repeat (4) @(posedge clk);
      // Release just after an edge, so the accesses below are driven in the first cycle out of reset
      take_memories();
      b = random_burst(round % 2 + 1);
      b.burst = AxiIncr;
      b.len = 0;
      #2;
      rst_n = 1'b1;
      fork
        write_checked(b);
        begin
          burst_t r = random_burst(2 - round % 2);
          r.len = 0;
          read_checked(r);
        end
      join
      read_checked(b);
      compare_memories("after reset");
    end
  endtask

  // Give the asynchronous reset a falling edge at the start, so flops leave
  // their random start state before the first clock edge
  initial begin
    rst_n = 1'b1;
    #100ps rst_n = 1'b0;
  end

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("tb_gj_host: test %s, %0d KiB data memory", test, MemBytes / 1024);
    for (int p = 0; p < PmemPackets; p++) pm[p] = {8{$urandom}};
    for (int l = 0; l < Lines; l++)
    for (int k = 0; k < LineBytes / 4; k++) dm[l][32*k+:32] = $urandom;
    take_memories();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (test)
      "directed": test_directed();
      "random": test_random(1500);
      "rate": test_rate();
      "packet": test_packet();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase
    $display("  %0d bursts, %0d to unmapped addresses", bursts, decerr_bursts);
    repeat (10) @(posedge clk);
    if (errors != 0) $fatal(1, "tb_gj_host: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
