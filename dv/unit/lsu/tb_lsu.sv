// LSU unit testbench

module tb_lsu;
  import gj_pkg::*;

  localparam gj_cfg_t Cfg = GjLargeCfg;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned VecBytes = VecBits / 8;
  localparam int unsigned MemBytes = Cfg.dmem_bytes;
  localparam int unsigned Lines = MemBytes / VecBytes;
  localparam int unsigned OffBits = $clog2(VecBytes);
  localparam int unsigned ThreadSpan = 48 * 1024;
  localparam int unsigned AgentBase = Threads * ThreadSpan;
  localparam int unsigned IssueDelay = 3;
  localparam int unsigned LaneDelay = 3;
  localparam int unsigned WatchdogCycles = 200000;

  logic                                           clk;
  logic                                           rst_n;

  gj_mreq_t     [            1:0]                 mreq;
  logic         [            1:0][   VecBits-1:0] mreq_data;
  logic         [    Threads-1:0]                 kill;
  gj_region_t   [    Threads-1:0][NumRegions-1:0] regions;
  gj_mdest_t    [            1:0]                 mloss;
  gj_mdest_t    [ReturnLanes-1:0]                 mland;
  gj_lane_t     [ReturnLanes-1:0]                 lane;
  logic         [ReturnLanes-1:0][   VecBits-1:0] lane_data;
  logic         [    Threads-1:0][           3:0] credit_ret;
  logic         [    Threads-1:0]                 replay_empty;
  gj_bank_req_t                                   dma_wr_req;
  logic         [   VecBytes-1:0]                 dma_wr_mask;
  logic         [    VecBits-1:0]                 dma_wr_data;
  logic                                           dma_wr_gnt;
  gj_bank_req_t                                   dma_rd_req;
  logic                                           dma_rd_gnt;
  gj_bank_req_t [   NumBanks-1:0]                 dma_wr_place;
  logic         [   NumBanks-1:0][  VecBytes-1:0] dma_wr_place_mask;
  logic         [   NumBanks-1:0][   VecBits-1:0] dma_wr_place_data;
  logic         [   NumBanks-1:0]                 dma_wr_place_gnt;
  gj_bank_req_t [   NumBanks-1:0]                 dma_rd_place;
  logic         [   NumBanks-1:0]                 dma_rd_place_gnt;
  logic                                           dma_rd_valid;
  logic         [    VecBits-1:0]                 dma_rd_data;
  gj_bank_req_t                                   host_req;
  logic         [   VecBytes-1:0]                 host_mask;
  logic         [    VecBits-1:0]                 host_wdata;
  logic                                           host_gnt;
  logic                                           host_rvalid;
  logic         [    VecBits-1:0]                 host_rdata;
  logic                                           perf_clear;
  gj_lsu_perf_t                                   perf;

  gj_lsu #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .mreq_i        (mreq),
      .mreq_data_i   (mreq_data),
      .kill_i        (kill),
      .mloss_o       (mloss),
      .mland_o       (mland),
      .lane_o        (lane),
      .lane_data_o   (lane_data),
      .credit_ret_o  (credit_ret),
      .replay_empty_o(replay_empty),
      .dma_wr_req_i  (dma_wr_place),
      .dma_wr_mask_i (dma_wr_place_mask),
      .dma_wr_data_i (dma_wr_place_data),
      .dma_wr_oldest_i(bank_of_line(dma_wr_req.line)),
      .dma_wr_gnt_o  (dma_wr_place_gnt),
      .dma_rd_req_i  (dma_rd_place),
      .dma_rd_oldest_i(bank_of_line(dma_rd_req.line)),
      .dma_rd_gnt_o  (dma_rd_place_gnt),
      .dma_rd_valid_o(dma_rd_valid),
      .dma_rd_data_o (dma_rd_data),
      .host_req_i    (host_req),
      .host_mask_i   (host_mask),
      .host_wdata_i  (host_wdata),
      .host_gnt_o    (host_gnt),
      .host_rvalid_o (host_rvalid),
      .host_rdata_o  (host_rdata),
      .perf_clear_i  (perf_clear),
      .perf_o        (perf)
  );

  // Each DMA stream of this testbench holds one line, in the place of its bank
  always_comb begin
    dma_wr_place = '0;
    dma_wr_place_mask = '0;
    dma_wr_place_data = '0;
    dma_rd_place = '0;
    dma_wr_place[bank_of_line(dma_wr_req.line)] = dma_wr_req;
    dma_wr_place_mask[bank_of_line(dma_wr_req.line)] = dma_wr_mask;
    dma_wr_place_data[bank_of_line(dma_wr_req.line)] = dma_wr_data;
    dma_rd_place[bank_of_line(dma_rd_req.line)] = dma_rd_req;
  end

  assign dma_wr_gnt = |dma_wr_place_gnt;
  assign dma_rd_gnt = |dma_rd_place_gnt;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference memory: each thread's program-order image, plus the agents' region
  byte unsigned image[MemBytes];

  // Outstanding loads by thread and destination
  typedef struct {
    logic [VecBits-1:0] expect_data;
    int                 ex2_cycle;
    int                 due;
    bit                 replayed;
  } pending_t;

  pending_t                 pending        [   Threads] [32];
  bit                       pending_valid  [   Threads] [32];

  // Issue pipeline from IS to EX2
  gj_mreq_t                 pipe_req       [IssueDelay] [ 2];
  logic       [VecBits-1:0] pipe_data      [IssueDelay] [ 2];

  int                       cycle;
  int                       credits        [   Threads];
  int                       returned       [   Threads];
  int                       next_dest      [   Threads];
  int                       errors;
  int                       loads_checked;
  int                       stall_cycles;
  int                       replay_waits   [         $];
  int                       dma_rd_expect_q[         $];
  logic       [VecBits-1:0] dma_rd_data_q  [         $];
  logic       [VecBits-1:0] host_rd_data_q [         $];
  int                       store_percent;
  int                       kill_percent;
  int                       fault_percent;
  int                       reset_count;
  int                       run_cycles;
  string                    mode;
  bit                       agents_on;
  int                       agent_bank;
  int                       fill_thread;
  int                       fill_bank;
  int                       min_credits;
  int                       losses;
  int                       faults_seen;
  gj_mfault_t               expect_fault   [         2];
  logic       [Threads-1:0] force_kill;
  int                       land_cycle     [   Threads] [32];
  bit                       lost           [   Threads] [32];
  int                       write_cycle    [int];
  int                       write_thread   [int];
  int                       landings       [   Threads];
  int                       lane_returns   [   Threads];

  // Random traffic knobs
  function automatic logic [31:0] random_addr(int thread, bit vector, int size);
    logic [31:0] addr;
    addr = ThreadSpan * thread + $urandom_range(0, ThreadSpan - VecBytes - 1);
    if (vector) addr[0] = 1'b0;
    else addr = addr & ~((32'd1 << size) - 1);
    return addr;
  endfunction

  function automatic int access_bytes(gj_mreq_t req);
    return req.vector ? VecBytes : (1 << req.size);
  endfunction

  // Apply an access in program order at EX2 and return the expected load value
  function automatic logic [VecBits-1:0] reference_access(gj_mreq_t req, logic [VecBits-1:0] data);
    logic [VecBits-1:0] result;
    int                 bytes;
    result = '0;
    bytes  = access_bytes(req);
    for (int k = 0; k < bytes; k++) begin
      int address;
      address = (req.addr + k) % MemBytes;
      if (req.store) image[address] = data[8*k+:8];
      else result[8*k+:8] = image[address];
    end
    if (!req.store && !req.vector) begin
      if (req.size == 0) result[31:8] = {24{req.sign && result[7]}};
      if (req.size == 1) result[31:16] = {16{req.sign && result[15]}};
    end
    return result;
  endfunction

  function automatic bit region_hit(int thread, bit store, logic [31:0] address);
    for (int r = 0; r < NumRegions; r++) begin
      if (regions[thread][r].enable && (store ? regions[thread][r].write : regions[thread][r].read)
          && address >= regions[thread][r].base && address <= regions[thread][r].limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected fault of one request, written from the fault rules
  function automatic gj_mfault_t reference_fault(gj_mreq_t req);
    gj_mfault_t result;
    int         bytes;
    int         first;
    int         last;
    result = '0;
    if (!(req.valid && req.exec)) return result;
    bytes = req.vector ? VecBytes : (req.size == 2'd3 ? 4 : (1 << req.size));
    first = req.addr % MemBytes;
    last = (req.addr + bytes - 1) % MemBytes;
    result.thread = req.thread;
    if ((req.vector && req.addr[0]) || (!req.vector && (req.addr % bytes) != 0)) begin
      result.valid = 1'b1;
      result.cause = FaultMisalign;
    end else if (!region_hit(
            req.thread, req.store, first
        ) || !region_hit(
            req.thread, req.store, last
        )) begin
      result.valid = 1'b1;
      result.cause = FaultData;
    end
    return result;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Reset the design and the reference
  task automatic reset_all();
    rst_n = 1'b0;
    mreq = '0;
    mreq_data = '0;
    kill = '0;
    dma_wr_req = '0;
    dma_rd_req = '0;
    host_req = '0;
    perf_clear = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      credits[t]   = MemCredits;
      next_dest[t] = 0;
      for (int d = 0; d < 32; d++) pending_valid[t][d] = 0;
    end
    for (int i = 0; i < IssueDelay; i++) begin
      pipe_req[i][0] = '0;
      pipe_req[i][1] = '0;
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Build one memory operation for a thread
  function automatic gj_mreq_t make_req(int thread, bit enc_m1, bit vector_only);
    gj_mreq_t req;
    req = '0;
    req.valid = 1'b1;
    req.exec = ($urandom_range(0, 99) < 97);
    req.thread = ThreadBits'(thread);
    req.enc_m1 = enc_m1;
    req.store = ($urandom_range(0, 99) < store_percent);
    req.vector = vector_only || ($urandom_range(0, 3) != 0);
    req.size = 2'($urandom_range(0, 2));
    req.sign = 1'($urandom_range(0, 1));
    req.addr = random_addr(thread, req.vector, req.size);
    if ($urandom_range(0, 99) < fault_percent) req.addr[0] = 1'b1;
    req.dest = 5'(next_dest[thread]);
    return req;
  endfunction

  // Issue stage: two memory slots every cycle
  task automatic issue_cycle(bit vector_only, bit same_line_pairs);
    gj_mreq_t req[2];
    logic [VecBits-1:0] data[2];
    int first;
    int second;
    bit pair;
    req[0] = '0;
    req[1] = '0;
    first  = $urandom_range(0, Threads - 1);
    pair   = $urandom_range(0, 1);
    if (fill_thread >= 0) begin
      first = fill_thread;
      pair  = 1'b1;
    end
    second = pair ? first : (first + 1 + $urandom_range(0, Threads - 2)) % Threads;
    if (pair) begin
      if (credits[first] >= 2) begin
        req[0] = make_req(first, 1'b0, vector_only);
        if (!req[0].store) next_dest[first] = (next_dest[first] + 1) % 32;
        req[1] = make_req(first, 1'b1, vector_only);
        if (same_line_pairs && $urandom_range(0, 1))
          req[1].addr = req[0].addr + 32'($urandom_range(0, 8) * 2);
        if (!req[1].vector) req[1].addr = req[1].addr & ~((32'd1 << req[1].size) - 1);
        else req[1].addr[0] = 1'b0;
        if (!req[1].store) next_dest[first] = (next_dest[first] + 1) % 32;
        if (fill_thread >= 0) begin
          req[0].addr[OffBits+:3] = 3'(fill_bank);
          req[1].addr[OffBits+:3] = 3'(fill_bank);
        end
        credits[first] -= 2;
        if (credits[first] < min_credits) min_credits = credits[first];
      end else begin
        stall_cycles++;
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        int t;
        t = s ? second : first;
        if (credits[t] >= 1) begin
          req[s] = make_req(t, 1'($urandom_range(0, 1)), vector_only);
          if (!req[s].store) next_dest[t] = (next_dest[t] + 1) % 32;
          credits[t] -= 1;
        end else begin
          stall_cycles++;
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int w = 0; w < VecBits / 32; w++) data[s][32*w+:32] = $urandom();
    end
    for (int i = IssueDelay - 1; i > 0; i--) begin
      pipe_req[i]  = pipe_req[i-1];
      pipe_data[i] = pipe_data[i-1];
    end
    pipe_req[0]  = req;
    pipe_data[0] = data;
  endtask

  // EX2: drive the oldest bundle, resolve expected values in encoded order
  task automatic ex2_cycle();
    gj_mreq_t req[2];
    int order[2];
    req = pipe_req[IssueDelay-1];
    mreq[0] = req[0];
    mreq[1] = req[1];
    mreq_data[0] = pipe_data[IssueDelay-1][0];
    mreq_data[1] = pipe_data[IssueDelay-1][1];
    kill = force_kill;

    // Kill a faulting thread's bundle as the commit logic does, and some others at random
    for (int s = 0; s < 2; s++) begin
      expect_fault[s] = reference_fault(req[s]);
      if (expect_fault[s].valid) begin
        kill[req[s].thread] = 1'b1;
        faults_seen++;
      end
      if (req[s].valid && $urandom_range(0, 99) < kill_percent) kill[req[s].thread] = 1'b1;
    end
    order[0] = (req[0].valid && req[1].valid && req[0].thread == req[1].thread && req[0].enc_m1) ? 1 : 0;
    order[1] = 1 - order[0];
    for (int i = 0; i < 2; i++) begin
      int s;
      s = order[i];
      if (req[s].valid && req[s].exec && !kill[req[s].thread]) begin
        logic [VecBits-1:0] value;
        value = reference_access(req[s], mreq_data[s]);
        if (!req[s].store) begin
          if (pending_valid[req[s].thread][req[s].dest])
            fail("destination reused while its load is pending");
          pending[req[s].thread][req[s].dest].expect_data = value;
          pending[req[s].thread][req[s].dest].ex2_cycle = cycle;
          pending[req[s].thread][req[s].dest].due = cycle + LaneDelay;
          pending[req[s].thread][req[s].dest].replayed = 0;
          pending_valid[req[s].thread][req[s].dest] = 1;
          land_cycle[req[s].thread][req[s].dest] = cycle;
          lost[req[s].thread][req[s].dest] = 0;
        end
      end
    end
  endtask

  // Check what the design reported for the EX2 cycle
  task automatic check_ex2();
    for (int s = 0; s < 2; s++) begin
      if (mloss[s].valid) begin
        losses++;
        if (!pending_valid[mloss[s].thread][mloss[s].dest]) fail("loss report for no pending load");
        pending[mloss[s].thread][mloss[s].dest].due = -1;
        pending[mloss[s].thread][mloss[s].dest].replayed = 1;
        lost[mloss[s].thread][mloss[s].dest] = 1;
      end
    end
    for (int l = 0; l < ReturnLanes; l++) begin
      if (mland[l].valid) begin
        landings[mland[l].thread]++;
        if (!pending_valid[mland[l].thread][mland[l].dest])
          fail("landing report for no pending load");
        else if (!pending[mland[l].thread][mland[l].dest].replayed)
          fail("landing report for a load that was not lost");
        else begin
          pending[mland[l].thread][mland[l].dest].due = cycle + LaneDelay;
          land_cycle[mland[l].thread][mland[l].dest] = cycle;
          replay_waits.push_back(cycle - pending[mland[l].thread][mland[l].dest].ex2_cycle);
        end
      end
    end
  endtask

  // Bank writes seen at the commit trace, by line
  task automatic check_writes();
    for (int b = 0; b < NumBanks; b++) begin
      if (dut.trace_memw[b].valid) begin
        write_cycle[int'(dut.trace_memw[b].line)]  = cycle;
        write_thread[int'(dut.trace_memw[b].line)] = int'(dut.trace_memw[b].thread);
      end
    end
  endtask

  // Check the lanes against the reference
  task automatic check_lanes();
    for (int l = 0; l < ReturnLanes; l++) begin
      if (lane[l].valid) begin
        lane_returns[lane[l].thread]++;
        if (!pending_valid[lane[l].thread][lane[l].idx]) begin
          fail($sformatf("lane %0d returned an unknown load", l));
        end else begin
          pending_t p;
          p = pending[lane[l].thread][lane[l].idx];
          if (p.due != cycle) fail($sformatf("lane %0d load due at %0d", l, p.due));
          if (lane_data[l] !== p.expect_data) begin
            fail($sformatf(
                 "lane %0d thread %0d dest %0d data mismatch", l, lane[l].thread, lane[l].idx));
          end
          pending_valid[lane[l].thread][lane[l].idx] = 0;
          loads_checked++;
        end
      end
    end
    for (int t = 0; t < Threads; t++) begin
      for (int d = 0; d < 32; d++) begin
        if (pending_valid[t][d] && pending[t][d].due >= 0 && pending[t][d].due < cycle) begin
          fail($sformatf("thread %0d dest %0d never returned", t, d));
          pending_valid[t][d] = 0;
        end
      end
    end
  endtask

  // DMA streams at full rate and an occasional host access, in their own region
  bit wr_granted;
  bit rd_granted;
  bit host_granted;

  task automatic agents_cycle();
    if (dma_wr_gnt && !dma_wr_req.valid) fail("DMA write grant with no request");
    if (dma_rd_gnt && !dma_rd_req.valid) fail("DMA read grant with no request");
    if (host_gnt && !host_req.valid) fail("host grant with no request");
    wr_granted   = dma_wr_req.valid && dma_wr_gnt;
    rd_granted   = dma_rd_req.valid && dma_rd_gnt;
    host_granted = host_req.valid && host_gnt;
    if (dma_wr_req.valid && dma_wr_gnt) begin
      for (int k = 0; k < VecBytes; k++) begin
        if (dma_wr_mask[k]) image[dma_wr_req.line*VecBytes+k] = dma_wr_data[8*k+:8];
      end
    end
    if (dma_rd_req.valid && dma_rd_gnt) begin
      logic [VecBits-1:0] expect_line;
      for (int k = 0; k < VecBytes; k++) expect_line[8*k+:8] = image[dma_rd_req.line*VecBytes+k];
      dma_rd_data_q.push_back(expect_line);
    end
    if (host_req.valid && host_gnt) begin
      if (host_req.write) begin
        for (int k = 0; k < VecBytes; k++) begin
          if (host_mask[k]) image[host_req.line*VecBytes+k] = host_wdata[8*k+:8];
        end
      end else begin
        logic [VecBits-1:0] expect_line;
        for (int k = 0; k < VecBytes; k++) expect_line[8*k+:8] = image[host_req.line*VecBytes+k];
        host_rd_data_q.push_back(expect_line);
      end
    end
  endtask

  // Requests end at the edge that takes them
  task automatic agents_release();
    if (wr_granted) dma_wr_req.valid = 1'b0;
    if (rd_granted) dma_rd_req.valid = 1'b0;
    if (host_granted) host_req.valid = 1'b0;
  endtask

  function automatic logic [LineBits-1:0] agent_line();
    logic [LineBits-1:0] line;
    line = LineBits'($urandom_range(AgentBase / VecBytes, Lines - 1));
    if (agent_bank >= 0) line[2:0] = 3'(agent_bank);
    return line;
  endfunction

  task automatic agents_request();
    if (!agents_on) return;
    if (!dma_wr_req.valid) begin
      dma_wr_req.valid = 1'b1;
      dma_wr_req.write = 1'b1;
      dma_wr_req.line  = agent_line();
      for (int w = 0; w < VecBits / 32; w++) dma_wr_data[32*w+:32] = $urandom();
      dma_wr_mask = {VecBytes{1'b1}};
      if ($urandom_range(0, 3) == 0) dma_wr_mask = dma_wr_mask >> $urandom_range(1, VecBytes - 1);
    end
    if (!dma_rd_req.valid) begin
      dma_rd_req.valid = 1'b1;
      dma_rd_req.line  = agent_line();
    end
    if (!host_req.valid && $urandom_range(0, 15) == 0) begin
      host_req.valid = 1'b1;
      host_req.write = 1'($urandom_range(0, 1));
      host_req.line  = agent_line();
      for (int w = 0; w < VecBits / 32; w++) host_wdata[32*w+:32] = $urandom();
      host_mask = {VecBytes{1'b1}} << $urandom_range(0, VecBytes - 1);
    end
  endtask

  // Returns two cycles after the grant
  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_rd_valid) begin
        if (dma_rd_data_q.size() == 0) fail("DMA read data with no grant");
        else if (dma_rd_data !== dma_rd_data_q.pop_front()) fail("DMA read data mismatch");
      end
      if (host_rvalid) begin
        if (host_rd_data_q.size() == 0) fail("host read data with no grant");
        else if (host_rdata !== host_rd_data_q.pop_front()) fail("host read data mismatch");
      end
    end
  end

  // One clock of the whole environment
  task automatic step(bit vector_only, bit same_line_pairs, bit idle);
    @(negedge clk);
    cycle++;
    ex2_cycle();
    if (idle) begin
      for (int i = IssueDelay - 1; i > 0; i--) begin
        pipe_req[i]  = pipe_req[i-1];
        pipe_data[i] = pipe_data[i-1];
      end
      pipe_req[0][0] = '0;
      pipe_req[0][1] = '0;
    end else begin
      issue_cycle(vector_only, same_line_pairs);
    end
    agents_request();
    #2;
    check_writes();
    check_lanes();
    agents_cycle();
    for (int t = 0; t < Threads; t++) returned[t] = credit_ret[t];
    @(posedge clk);
    #1;

    // Losses and landings of this cycle leave registers after the edge
    check_ex2();
    agents_release();

    // Credits come back at the edge
    for (int t = 0; t < Threads; t++) begin
      credits[t] += returned[t];
      if (credits[t] > MemCredits) fail($sformatf("thread %0d credits above %0d", t, MemCredits));
    end
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: cycle limit reached");
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (guard < 200) begin
      step(1'b0, 1'b0, 1'b1);
      guard++;
    end
    for (int t = 0; t < Threads; t++) begin
      if (credits[t] != MemCredits)
        fail($sformatf("thread %0d ends with %0d credits", t, credits[t]));
      if (!replay_empty[t]) fail($sformatf("thread %0d replay buffer not empty", t));
      for (int d = 0; d < 32; d++) begin
        if (pending_valid[t][d]) fail($sformatf("thread %0d dest %0d still pending", t, d));
      end
    end
  endtask

  // Report the targets of a run
  task automatic report(string name);
    int sorted  [$];
    int longest;
    int p99;
    sorted = replay_waits;
    sorted.sort();
    longest = sorted.size() ? sorted[sorted.size()-1] : 0;
    p99 = sorted.size() ? sorted[(sorted.size()*99)/100] : 0;
    $display(
        "%s: %0d loads checked, %0d replayed loads, longest wait %0d, p99 %0d, issue-stall cycles %0d",
        name, loads_checked, sorted.size(), longest, p99, stall_cycles);
    if (sorted.size() > 0) begin
      int quick;
      quick = 0;
      foreach (sorted[i]) if (sorted[i] <= 3) quick++;
      $display("%s: %0d of %0d replayed loads (%0.2f%%) landed within 3 cycles", name, quick,
               sorted.size(), 100.0 * quick / sorted.size());
    end
    $display("%s: %0d faulting bundles killed", name, faults_seen);
    $display(
        "%s: design counters replays %0d, waits 1-3 %0d, 4-12 %0d, over 12 %0d, max %0d, bank conflicts %0d",
        name, perf.replays, perf.wait_short, perf.wait_mid, perf.wait_long, perf.wait_max,
        perf.bank_conflicts);

    // Check the counters against the replayed loads seen here
    // Replayed stores are counted by the design only, so the loads give lower bounds. A reset
    // clears the counters, so runs with resets skip the check.
    if (reset_count == 0) begin
      int short_loads;
      int mid_loads;
      int long_loads;
      short_loads = 0;
      mid_loads = 0;
      long_loads = 0;
      foreach (sorted[i]) begin
        if (sorted[i] <= 3) short_loads++;
        else if (sorted[i] <= 12) mid_loads++;
        else long_loads++;
      end
      if (perf.replays < sorted.size())
        fail($sformatf("design counted %0d replays, below the %0d replayed loads", perf.replays,
                       sorted.size()));
      if (perf.wait_short + perf.wait_mid + perf.wait_long != perf.replays)
        fail($sformatf("design wait bins hold %0d replays of %0d",
                       perf.wait_short + perf.wait_mid + perf.wait_long, perf.replays));
      if (perf.wait_short < short_loads || perf.wait_mid < mid_loads
          || perf.wait_long < long_loads)
        fail($sformatf("design wait bins %0d, %0d, %0d below the loads' %0d, %0d, %0d",
                       perf.wait_short, perf.wait_mid, perf.wait_long, short_loads, mid_loads,
                       long_loads));
      if (perf.wait_max < longest)
        fail($sformatf("design longest wait %0d below the loads' %0d", perf.wait_max, longest));
      $display("%s: design counters checked against %0d replayed loads", name, sorted.size());
    end
  endtask


  // Clear the memory through the host so that the reference starts known
  task automatic clear_memory();
    $display("tb_lsu: clearing memory");
    for (int a = 0; a < MemBytes; a++) image[a] = 8'h00;
    for (int line = 0; line < Lines; line++) begin
      host_req   = '{valid: 1'b1, write: 1'b1, line: LineBits'(line)};
      host_mask  = '1;
      host_wdata = '0;
      @(negedge clk);
      while (!host_gnt) @(negedge clk);
      @(posedge clk);
      #1;
    end
    host_req   = '0;
    perf_clear = 1'b1;
    @(posedge clk);
    #1 perf_clear = 1'b0;
  endtask

  // Reset in the middle of traffic and start again from a cleared memory
  task automatic reset_midstream();
    $display("tb_lsu: reset under traffic at cycle %0d", cycle);
    @(negedge clk);

    // Clear EX2 with the reset because the stages that drive it are reset too
    rst_n = 1'b0;
    mreq  = '0;
    kill  = '0;
    #1;
    if (replay_empty !== '1) fail("replay buffers not empty in reset");
    for (int l = 0; l < ReturnLanes; l++) begin
      if (lane[l].valid !== 1'b0) fail($sformatf("lane %0d valid in reset", l));
    end
    if (dma_rd_valid !== 1'b0 || host_rvalid !== 1'b0) fail("read return valid in reset");
    for (int t = 0; t < Threads; t++) begin
      if (credit_ret[t] !== '0) fail($sformatf("thread %0d credits returned in reset", t));
    end
    reset_all();
    dma_rd_data_q.delete();
    host_rd_data_q.delete();
    clear_memory();
  endtask

  // Directed accesses, placed straight into EX2
  function automatic gj_mreq_t access (int thread, logic [31:0] addr, bit store, bit vector,
                                       int size = 2, bit enc_m1 = 1'b0);
    gj_mreq_t req;
    req = '0;
    req.valid = 1'b1;
    req.exec = 1'b1;
    req.thread = ThreadBits'(thread);
    req.enc_m1 = enc_m1;
    req.store = store;
    req.vector = vector;
    req.size = 2'(size);
    req.sign = 1'b1;
    req.addr = addr;
    if (!store) begin
      req.dest = 5'(next_dest[thread]);
      next_dest[thread] = (next_dest[thread] + 1) % 32;
    end
    return req;
  endfunction

  task automatic drive(gj_mreq_t first, gj_mreq_t second = '0, logic [Threads-1:0] kill_mask = '0);
    gj_mreq_t req[2];
    req[0] = first;
    req[1] = second;
    for (int s = 0; s < 2; s++) begin
      if (req[s].valid) begin
        if (credits[req[s].thread] < 1) fail("directed access issued without a credit");
        credits[req[s].thread] -= 1;
      end
      for (int w = 0; w < VecBits / 32; w++) pipe_data[IssueDelay-1][s][32*w+:32] = $urandom();
    end
    pipe_req[IssueDelay-1] = req;
    force_kill = kill_mask;
    step(1'b0, 1'b0, 1'b1);
    force_kill = '0;
  endtask

  task automatic idle(int count);
    repeat (count) step(1'b0, 1'b0, 1'b1);
  endtask

  // Address of a line in the given bank inside a thread's span
  function automatic logic [31:0] line_addr(int thread, int row, int bank, int offset = 0);
    return ThreadSpan * thread + (row * NumBanks + bank) * VecBytes + offset;
  endfunction

  // Leave an entry of thread 2 replaying on the bank in the next cycle, so that a new access loses it
  task automatic occupy_bank_next(int bank);
    drive(access (1, line_addr(1, $urandom_range(0, 40), bank), 1'b0, 1'b1), access (
          2, line_addr(2, $urandom_range(0, 40), bank), 1'b0, 1'b1));
    if (replay_empty[2]) fail("blocking load of thread 2 did not replay");
  endtask

  task automatic expect_replay(int thread, string what);
    if (replay_empty[thread]) fail($sformatf("%s: no replay entry was taken", what));
  endtask

  // A store that replays, then a load of the same line from its thread
  task automatic test_replay_store_load();
    $display("tb_lsu: directed replayed store then load");
    for (int i = 0; i < 12; i++) begin
      int          bank;
      int          offset;
      logic [31:0] addr;
      bank   = $urandom_range(0, NumBanks - 1);
      offset = (i % 3 == 0) ? 0 : 2 * $urandom_range(1, VecBytes / 2 - 1);
      addr   = line_addr(0, $urandom_range(0, 40), bank, offset);
      drive(access (1, line_addr(1, $urandom_range(0, 40), bank), 1'b0, 1'b1), access (
            0, addr, 1'b1, 1'b1));
      expect_replay(0, "replayed store");
      unique case (i % 4)
        0: drive(access (0, addr, 1'b0, 1'b1));
        1: drive(access (0, addr + 2, 1'b0, 1'b1));
        2: drive(access (0, {addr[31:2], 2'b00} + 4, 1'b0, 1'b0, 2));
        default: begin
          idle(1);
          drive(access (0, addr, 1'b0, 1'b1));
        end
      endcase
      idle(8);
    end
  endtask

  // Unaligned accesses across the top of memory, free and with the wrapped line lost
  task automatic test_wrap_top();
    logic [31:0] top;
    $display("tb_lsu: directed wrap across the top of memory");
    top = MemBytes - 6;
    drive(access (0, top, 1'b1, 1'b1));
    idle(4);
    drive(access (0, top, 1'b0, 1'b1));
    drive(access (0, 32'hffff_fffa, 1'b0, 1'b1));
    drive(access (0, MemBytes - 4, 1'b0, 1'b0, 2));
    idle(6);
    occupy_bank_next(0);
    drive(access (0, top - 2, 1'b0, 1'b1));
    expect_replay(0, "wrapping load");
    idle(8);
    occupy_bank_next(0);
    drive(access (0, top + 2, 1'b1, 1'b1));
    expect_replay(0, "wrapping store");
    drive(access (0, top, 1'b0, 1'b1));
    idle(8);
    drive(access (0, 2 * MemBytes - 6, 1'b0, 1'b1));
    idle(8);
  endtask

  // Same-bundle order with M0's first line lost, in both slot orders
  task automatic test_dr1();
    $display("tb_lsu: directed same-bundle order with a conflict on M0");
    for (int order = 0; order < 2; order++) begin
      for (int kind = 0; kind < 4; kind++) begin
        for (int shape = 0; shape < 3; shape++) begin
          int              bank;
          logic     [31:0] addr0;
          logic     [31:0] addr1;
          bit              store0;
          bit              store1;
          gj_mreq_t        m0;
          gj_mreq_t        m1;
          bank = $urandom_range(0, NumBanks - 1);
          addr0 = line_addr(
              0,
              $urandom_range(
                  0, 40
              ),
              bank,
              shape == 0 ? 0 : 2 * $urandom_range(
                  1, VecBytes / 2 - 1)
          );
          unique case (shape)
            0: addr1 = addr0;
            1: addr1 = addr0 + 2;
            default: addr1 = addr0 + VecBytes - 2;
          endcase

          // Encoded M0 is the elder, and order 1 swaps the physical slots
          store0 = (kind == 0 || kind == 2) ? (order == 0) : (kind == 3) ? 1'b1 : (order != 0);
          store1 = (kind == 0 || kind == 2) ? (order != 0) : (kind == 3) ? 1'b1 : (order == 0);
          if (kind == 2) begin
            store0 = 1'b0;
            store1 = 1'b0;
          end
          occupy_bank_next(bank);
          m0 = access (0, addr0, store0, 1'b1, 2, 1'(order));
          m1 = access (0, addr1, store1, 1'b1, 2, 1'(!order));
          drive(m0, m1);
          expect_replay(0, $sformatf("DR-1 order %0d kind %0d shape %0d", order, kind, shape));
          idle(8);
          drive(access (0, addr0, 1'b0, 1'b1), access (0, addr1 + VecBytes, 1'b0, 1'b1, 2, 1'b1));
          idle(6);
        end
      end
    end
  endtask

  // One thread issues two accesses a bundle into one bank until its entries fill
  task automatic test_fill();
    $display("tb_lsu: directed entry fill with two accesses a bundle");
    fill_thread = 0;
    fill_bank = 3;
    agents_on = 1'b1;
    agent_bank = 3;
    min_credits = MemCredits;
    stall_cycles = 0;
    for (int i = 0; i < 400; i++) step(1'b1, 1'b0, 1'b0);
    fill_thread = -1;
    agents_on   = 1'b0;
    drain();
    if (min_credits > 1) fail($sformatf("entries never filled: fewest credits %0d", min_credits));
    if (stall_cycles == 0) fail("the filling thread never stalled for credits");
    $display("tb_lsu: fill reached %0d credits with %0d issue-stall cycles", min_credits,
             stall_cycles);
  endtask

  // Line number of a byte address in memory
  function automatic int line_of(logic [31:0] addr);
    return int'((addr % MemBytes) / VecBytes);
  endfunction

  task automatic expect_write(logic [31:0] addr, int when, string what);
    if (!write_cycle.exists(line_of(addr)) || write_cycle[line_of(addr)] != when)
      fail($sformatf("%s: bank write of line %0d not seen in cycle %0d", what, line_of(addr), when));
  endtask

  // Dest number of the last load a thread issued
  function automatic int last_dest(int thread);
    return (next_dest[thread] + 31) % 32;
  endfunction

  // A load to a store's bytes one and two cycles after the store's grant
  task automatic test_store_load_gap();
    $display("tb_lsu: directed load one and two cycles after a store's grant");
    for (int i = 0; i < 24; i++) begin
      int          bank;
      int          gap;
      bit          replayed;
      int          granted;
      logic [31:0] addr;
      logic [31:0] load_addr;
      bank = $urandom_range(0, NumBanks - 1);
      gap = 1 + i % 2;
      replayed = (i / 2) % 2;
      addr = line_addr(0, $urandom_range(0, 40), bank, 2 * $urandom_range(0, VecBytes / 2 - 1));
      unique case ((i / 4) % 3)
        0: load_addr = addr;
        1: load_addr = addr + 2;
        default: load_addr = {addr[31:2], 2'b00} + 4;
      endcase
      if (replayed) begin
        occupy_bank_next(bank);
        drive(access (0, addr, 1'b1, 1'b1));
        expect_replay(0, "store before the gap");
        granted = cycle + 1;
      end else begin
        drive(access (0, addr, 1'b1, 1'b1));
        granted = cycle;
      end
      while (cycle < granted + gap - 1) idle(1);
      if ((i / 4) % 3 == 2) drive(access (0, load_addr, 1'b0, 1'b0, 2));
      else drive(access (0, load_addr, 1'b0, 1'b1));
      expect_write(addr, granted + 1, $sformatf("store %0d before a gap of %0d", i, gap));
      idle(8);
    end
  endtask

  // A new load forwards from a store entry that is granted in the same cycle
  task automatic test_forward_granted();
    $display("tb_lsu: directed forwarding from an entry granted in the same cycle");
    for (int i = 0; i < 12; i++) begin
      int          bank;
      int          dest;
      int          granted;
      logic [31:0] addr;
      bank = $urandom_range(0, NumBanks - 1);
      addr = line_addr(0, $urandom_range(0, 40), bank, 2 * $urandom_range(0, VecBytes / 2 - 1));
      occupy_bank_next(bank);
      drive(access (0, addr, 1'b1, 1'b1));
      expect_replay(0, "store to forward from");
      unique case (i % 3)
        0: drive(access (0, addr, 1'b0, 1'b1));
        1: drive(access (0, {addr[31:2], 2'b00} + 8, 1'b0, 1'b0, 2));
        default: drive(access (0, addr + 2, 1'b0, 1'b1));
      endcase
      dest = last_dest(0);
      granted = cycle;
      if (i % 3 != 2 && lost[0][dest]) fail($sformatf("load %0d did not forward from the granted store", i));
      if (i % 3 == 2 && !lost[0][dest]) fail($sformatf("load %0d past the store's bytes did not wait", i));
      idle(8);
      expect_write(addr, granted + 1, $sformatf("forwarding store %0d", i));
    end
  endtask

  // A replay granted while its thread's new bundle is killed, and a killed access that lost its bank
  task automatic test_kill_window();
    $display("tb_lsu: directed kill in the cycle of a replay grant");
    for (int i = 0; i < 12; i++) begin
      int          bank;
      int          dest;
      int          granted;
      bit          store;
      logic [31:0] addr;
      logic [31:0] other;
      bank = $urandom_range(0, NumBanks - 1);
      store = i % 2;
      addr = line_addr(0, $urandom_range(0, 40), bank);
      other = line_addr(0, $urandom_range(0, 40), (bank + 3) % NumBanks);
      occupy_bank_next(bank);
      drive(access (0, addr, store, 1'b1));
      dest = last_dest(0);
      expect_replay(0, "entry granted under a kill");
      drive(access (0, other, 1'b1, 1'b1), '0, Threads'(1));
      granted = cycle;
      if (!store && land_cycle[0][dest] != granted) fail("load entry not granted in the killed cycle");
      idle(8);
      if (store) expect_write(addr, granted + 1, "store entry granted under a kill");
      if (write_cycle.exists(line_of(other)) && write_cycle[line_of(other)] == granted + 1)
        fail("killed store wrote its bank");
      drive(access (0, addr, 1'b0, 1'b1));
      idle(6);

      // The killed access loses its bank, so its entry must not replay
      occupy_bank_next(bank);
      drive(access (0, addr + VecBytes * NumBanks, 1'b1, 1'b1), '0, Threads'(1));
      if (!replay_empty[0]) fail("killed access took a replay entry");
      idle(2);
      if (write_cycle.exists(line_of(addr + VecBytes * NumBanks))
          && write_cycle[line_of(addr + VecBytes * NumBanks)] >= cycle - 2)
        fail("killed store reached its bank");
      drive(access (0, addr + VecBytes * NumBanks, 1'b0, 1'b1));
      idle(8);
    end
  endtask

  // An unaligned access split over two cycles while a younger access of its thread waits
  task automatic test_split_line();
    $display("tb_lsu: directed unaligned access granted over two cycles");
    for (int i = 0; i < 16; i++) begin
      int          bank;
      int          dest;
      int          split;
      bit          pair;
      bit          first_store;
      logic [31:0] addr;
      logic [31:0] young_addr;
      gj_mreq_t    first;
      gj_mreq_t    second;
      bank = $urandom_range(0, NumBanks - 1);
      pair = (i / 2) % 2;
      first_store = (i / 8) % 2;
      addr = line_addr(0, $urandom_range(0, 40), bank, 2 * $urandom_range(1, VecBytes / 2 - 1));
      unique case (i % 2)
        0: young_addr = addr;
        default: young_addr = addr + 2;
      endcase
      occupy_bank_next((bank + 1) % NumBanks);
      first = access (0, addr, first_store, 1'b1, 2, 1'b0);
      if (pair) begin
        second = access (0, young_addr, !first_store, 1'b1, 2, 1'b1);
        drive(first, second);
        expect_replay(0, "split access");
        split = cycle + 1;
      end else begin
        drive(first);
        expect_replay(0, "split access");
        split = cycle + 1;
        second = access (0, young_addr, !first_store, 1'b1, 2, 1'b0);
        drive(second);
      end
      idle(10);
      if (first_store) begin
        expect_write(addr + VecBytes, split + 1, $sformatf("second line of split store %0d", i));
      end else begin
        dest = pair ? (next_dest[0] + 31) % 32 : last_dest(0);
        if (land_cycle[0][dest] != split)
          fail($sformatf("split load %0d: second line granted in cycle %0d, not %0d", i,
                         land_cycle[0][dest], split));
        if (!write_cycle.exists(line_of(young_addr)) || write_cycle[line_of(young_addr)] <= split + 1)
          fail($sformatf("younger store %0d did not wait for the split load", i));
      end
      drive(access (0, addr, 1'b0, 1'b1), access (0, young_addr, 1'b0, 1'b1, 2, 1'b1));
      idle(8);
    end
  endtask

  int landings_before[Threads];
  int returns_before [Threads];

  // Remember the report counts before a cycle
  task automatic mark_counts();
    landings_before = landings;
    returns_before  = lane_returns;
  endtask

  // Compare one thread's credits, landing reports and lane returns of the last cycle
  task automatic expect_counts(string what, int thread, int credit, int land, int returns);
    if (returned[thread] != credit)
      fail($sformatf("%s: thread %0d returned %0d credits, expected %0d", what, thread,
                     returned[thread], credit));
    if (landings[thread] - landings_before[thread] != land)
      fail($sformatf("%s: thread %0d landed %0d loads, expected %0d", what, thread,
                     landings[thread] - landings_before[thread], land));
    if (lane_returns[thread] - returns_before[thread] != returns)
      fail($sformatf("%s: thread %0d returned %0d loads on the lanes, expected %0d", what, thread,
                     lane_returns[thread] - returns_before[thread], returns));
  endtask

  // A forwarded load on M1 finds every lane taken while the other slot's thread differs in its kill
  task automatic test_lane_only_kill();
    $display("tb_lsu: directed lane-only load beside another thread's access under a kill");
    for (int i = 0; i < 8; i++) begin
      int          row;
      int          queue_row;
      int          m0_dest;
      int          m1_dest;
      int          ex2;
      bit          kill_m1;
      bit          m0_store;
      bit          m0_lives;
      logic [31:0] word;
      logic [31:0] m0_addr;
      gj_mreq_t    m0;
      gj_mreq_t    m1;
      kill_m1   = i % 2 == 0;
      m0_store  = (i / 2) % 2;
      m0_lives  = !m0_store && kill_m1;
      row       = $urandom_range(0, 40);
      queue_row = $urandom_range(0, 38);
      word      = line_addr(1, row, 3, 4 * $urandom_range(0, VecBytes / 8 - 1));
      m0_addr   = line_addr(0, row, 6);

      // Queue stores of threads 2 and 3 on banks 2 and 3, one more each cycle
      drive(access (2, line_addr(2, queue_row, 2, VecBytes / 2), 1'b1, 1'b1),
            access (3, line_addr(3, queue_row, 2, VecBytes / 2), 1'b1, 1'b1));
      expect_replay(3, "first queued store");
      drive(access (2, line_addr(2, queue_row + 1, 2, VecBytes / 2), 1'b1, 1'b1),
            access (3, line_addr(3, queue_row + 1, 2, VecBytes / 2), 1'b1, 1'b1));
      drive(access (2, line_addr(2, queue_row + 2, 2, VecBytes / 2), 1'b1, 1'b1),
            access (3, line_addr(3, queue_row + 2, 2, VecBytes / 2), 1'b1, 1'b1));

      // Hold stores of thread 0 (banks 1 and 2) and thread 1 (banks 3 and 4) behind the queue
      drive(access (0, line_addr(0, row, 1, VecBytes / 2), 1'b1, 1'b1),
            access (1, line_addr(1, row, 3, VecBytes / 2), 1'b1, 1'b1));
      expect_replay(0, "store of thread 0 behind the queue");
      expect_replay(1, "store of thread 1 behind the queue");

      // Place loads on banks 1 and 3 behind the two stores
      drive(access (0, line_addr(0, row, 1), 1'b0, 1'b1),
            access (1, line_addr(1, row, 3), 1'b0, 1'b1));

      // Place a load on bank 2, and a word store of thread 1 behind its bank 3 load
      drive(access (0, line_addr(0, row, 2), 1'b0, 1'b1), access (1, word, 1'b1, 1'b0, 2));

      // Place a load on bank 4 in the cycle both stores are granted
      drive(access (1, line_addr(1, row, 4), 1'b0, 1'b1));

      // Issue a thread 0 access on M0 and a thread 1 load of the held word on M1
      m0 = access (0, m0_addr, m0_store, 1'b1);
      m0_dest = last_dest(0);
      m1 = access (1, word, 1'b0, 1'b0, 2);
      m1_dest = last_dest(1);
      mark_counts();
      drive(m0, m1, kill_m1 ? Threads'(2) : Threads'(1));
      ex2 = cycle;

      // Credits come back the cycle after the access or the entry that held them, here the two
      // stores freed in the cycle before
      expect_counts($sformatf("case %0d EX2", i), 0, 1, 2, 0);
      expect_counts($sformatf("case %0d EX2", i), 1, 1, 2, 0);
      if (m0_lives && !lost[0][m0_dest]) fail($sformatf("case %0d: live M0 load found a lane", i));
      if (!kill_m1 && !lost[1][m1_dest]) fail($sformatf("case %0d: live M1 load found a lane", i));

      // Check the cycle after EX2, when the held load claims its lane
      mark_counts();
      idle(1);
      expect_counts($sformatf("case %0d EX2+1", i), 0, (!kill_m1 || m0_store) ? 1 : 0,
                    m0_lives ? 1 : 0, 0);
      expect_counts($sformatf("case %0d EX2+1", i), 1, kill_m1 ? 1 : 0, kill_m1 ? 0 : 1, 0);
      if (!kill_m1 && land_cycle[1][m1_dest] != ex2 + 1)
        fail($sformatf("case %0d: held M1 load did not land in cycle %0d", i, ex2 + 1));

      // Check the drain of the load entries
      mark_counts();
      idle(1);
      expect_counts($sformatf("case %0d EX2+2", i), 0, 2, 0, 0);
      expect_counts($sformatf("case %0d EX2+2", i), 1, 3, 0, 0);

      // Check the lane returns three cycles after each grant
      mark_counts();
      idle(1);
      expect_counts($sformatf("case %0d EX2+3", i), 0, m0_lives ? 1 : 0, 0, 2);
      expect_counts($sformatf("case %0d EX2+3", i), 1, kill_m1 ? 0 : 1, 0, 2);
      mark_counts();
      idle(1);
      expect_counts($sformatf("case %0d EX2+4", i), 0, 0, 0, m0_lives ? 1 : 0);
      expect_counts($sformatf("case %0d EX2+4", i), 1, 0, 0, kill_m1 ? 0 : 1);

      // Check the word store's write and the M0 store's write or its absence
      expect_write(word, ex2 + 2, $sformatf("case %0d word store", i));
      if (m0_store && kill_m1) expect_write(m0_addr, ex2 + 1, $sformatf("case %0d M0 store", i));
      if (m0_store && !kill_m1 && write_cycle.exists(line_of(m0_addr))
          && write_cycle[line_of(m0_addr)] == ex2 + 1)
        fail($sformatf("case %0d: killed M0 store wrote its bank", i));
      idle(8);
    end
  endtask

  task automatic directed();
    test_replay_store_load();
    drain();
    test_store_load_gap();
    drain();
    test_forward_granted();
    drain();
    test_kill_window();
    drain();
    test_split_line();
    drain();
    test_lane_only_kill();
    drain();
    test_wrap_top();
    drain();
    test_dr1();
    drain();
    test_fill();
    if (dma_rd_data_q.size() != 0 || host_rd_data_q.size() != 0)
      fail("a granted read never returned");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    loads_checked = 0;
    stall_cycles = 0;
    store_percent = 50;
    kill_percent = 0;
    fault_percent = 0;
    reset_count = 0;
    agents_on = 1'b1;
    agent_bank = -1;
    fill_thread = -1;
    fill_bank = 0;
    min_credits = MemCredits;
    force_kill = '0;
    losses = 0;
    faults_seen = 0;
    run_cycles = 4000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("stores=%d", store_percent));
    void'($value$plusargs("kills=%d", kill_percent));
    void'($value$plusargs("faults=%d", fault_percent));
    void'($value$plusargs("resets=%d", reset_count));
    if (mode == "directed") agents_on = 1'b0;
    if ($test$plusargs("no_agents")) agents_on = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < NumRegions; r++) regions[t][r] = '0;
      regions[t][0] = '{
          enable: 1'b1,
          read: 1'b1,
          write: 1'b1,
          exec: 1'b1,
          base: 32'h0,
          limit: 32'hffff_ffff
      };
      if (fault_percent > 0) begin
        regions[t][0].base = ThreadSpan * t;
        regions[t][0].limit = ThreadSpan * (t + 1) - 4096 - 1;
        regions[t][1] = '{
            enable: 1'b1,
            read: 1'b1,
            write: 1'b0,
            exec: 1'b0,
            base: ThreadSpan * (t + 1) - 4096,
            limit: ThreadSpan * (t + 1) - 1
        };
      end
    end
    reset_all();
    clear_memory();

    if (mode == "directed") begin
      directed();
    end else begin
      $display("tb_lsu: mode %s, %0d cycles, %0d%% stores, %0d%% kills, %0d%% faults, %0d resets",
               mode, run_cycles, store_percent, kill_percent, fault_percent, reset_count);
      for (int i = 0; i < run_cycles; i++) begin
        step(mode == "vector", mode == "pairs", 1'b0);
        if (i % 1000 == 999)
          $display("tb_lsu: %0d cycles, %0d loads checked", i + 1, loads_checked);
        if (reset_count > 0 && (i + 1) % (run_cycles / (reset_count + 1)) == 0
            && i + 1 < run_cycles)
          reset_midstream();
      end
      drain();
    end
    report(mode);

    if (errors != 0) $fatal(1, "tb_lsu: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
