// Address generation testbench

module tb_agu;
  import gj_pkg::*;

  localparam gj_cfg_t Cfg = GjLargeCfg;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned RevBits = 18;

  logic                                    clk;
  logic                                    rst_n;

  gj_op_t      [NumSlots-1:0]              rd_op;
  logic        [ Threads-1:0]              kill;
  logic        [NumSlots-1:0]              ex1_guard;
  logic        [NumSlots-1:0][       31:0] ex1_sa;
  logic        [NumSlots-1:0][       31:0] ex1_sb;
  logic        [NumSlots-1:0][VecBits-1:0] ex1_va;
  gj_region_t  [ Threads-1:0][NumRegions-1:0] regions;
  gj_mreq_t    [         1:0]              mreq;
  gj_mfault_t  [         1:0]              mfault;
  logic        [         1:0][VecBits-1:0] mreq_data;

  int unsigned                             errors = 0;
  int unsigned                             checked_writes = 0;
  int unsigned                             checked_requests = 0;
  int unsigned                             faults_seen = 0;
  int unsigned                             clean_seen = 0;
  int                                      cycle = 0;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  gj_agu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_op_i    (rd_op),
      .kill_i     (kill),
      .ex1_guard_i(ex1_guard),
      .ex1_sa_i   (ex1_sa),
      .ex1_sb_i   (ex1_sb),
      .ex1_va_i   (ex1_va),
      .regions_i  (regions),
      .mreq_o     (mreq),
      .mfault_o   (mfault),
      .mreq_data_o(mreq_data)
  );

  // Operation encoders
  function automatic logic [31:0] op_r(int slot, int opc, int d, int a, int b, int c = 0);
    return {1'b0, 3'(slot), 1'b0, 3'd0, 6'(opc), 5'(d), 5'(a), 5'(b), 3'(c)};
  endfunction

  function automatic logic [31:0] op_i(int slot, int opc, int d, int a, int imm8);
    return {1'b0, 3'(slot), 1'b0, 3'd0, 6'(opc), 5'(d), 5'(a), 8'(imm8)};
  endfunction

  function automatic gj_op_t decode(logic [31:0] word, int thread, logic [15:0] pc);
    gj_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.thread = ThreadBits'(thread);
    op.enc_slot = gj_slot_e'(word[30:28]);
    op.opc = word[23:18];
    op.d = word[17:13];
    op.a = word[12:8];
    op.b = word[7:3];
    op.c = word[2:0];
    op.imm = {{24{word[7]}}, word[7:0]};
    op.pc = pc;
    op.next_pc = pc + 16'd4;
    return op;
  endfunction

  // Protection regions, random per thread, so that about a quarter of the accesses fault
  localparam int unsigned MemBytes = Cfg.dmem_bytes;

  task automatic init_regions();
    for (int t = 0; t < Threads; t++) begin
      int unsigned base;
      for (int r = 0; r < NumRegions; r++) regions[t][r] = '0;
      base = $urandom_range(0, MemBytes / 4);
      regions[t][0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: base,
                        limit: base + MemBytes / 2 - 1};
      regions[t][1] = '{enable: 1'b1, read: 1'b1, write: 1'b0, exec: 1'b0,
                        base: base + MemBytes / 2, limit: base + MemBytes / 2 + MemBytes / 8 - 1};
      for (int r = 2; r < NumRegions; r++) begin
        int unsigned start;
        start = $urandom_range(0, MemBytes - 1);
        regions[t][r] = '{enable: 1'($urandom_range(0, 1)), read: 1'($urandom_range(0, 1)),
                          write: 1'($urandom_range(0, 1)), exec: 1'b0, base: start,
                          limit: start + $urandom_range(0, 4096)};
      end
    end
  endtask

  function automatic bit region_hit(int thread, bit store, int unsigned address);
    for (int r = 0; r < NumRegions; r++) begin
      if (regions[thread][r].enable && (store ? regions[thread][r].write : regions[thread][r].read)
          && address >= regions[thread][r].base && address <= regions[thread][r].limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected fault of one request in EX2, from the fault rules
  function automatic gj_mfault_t reference_fault(gj_mreq_t req);
    gj_mfault_t result;
    int unsigned bytes;
    int unsigned first;
    int unsigned last;
    result = '0;
    result.thread = req.thread;
    if (!(req.valid && req.exec)) return result;
    bytes = req.vector ? VecBits / 8 : (req.size == 2'd3 ? 4 : (1 << req.size));
    first = req.addr % MemBytes;
    last = (req.addr + bytes - 1) % MemBytes;
    if ((req.vector && req.addr[0]) || (!req.vector && (req.addr % bytes) != 0)) begin
      result.valid = 1'b1;
      result.cause = FaultMisalign;
    end else if (!region_hit(req.thread, req.store, first)
                 || !region_hit(req.thread, req.store, last)) begin
      result.valid = 1'b1;
      result.cause = FaultData;
    end
    return result;
  endfunction

  // Reference state
  logic [31:0] ref_areg[MaxThreads][NumAregs];
  logic [31:0] ref_mreg[MaxThreads][NumAregs];

  typedef struct {
    int thread;
    int idx;
    logic [31:0] data;
  } write_t;

  typedef struct {
    bit guard;
    logic [31:0] sa;
    logic [31:0] sb;
    logic [VecBits-1:0] va;
  } operand_t;

  write_t exp_awb[int][$];
  gj_mreq_t exp_mreq[int][2];
  // Keep the two ports packed, because reading a wide element of an unpacked array inside an
  // associative array stops Verilator 5.052 with an internal error
  logic [1:0][VecBits-1:0] exp_data[int];
  operand_t drive_operand[int][NumSlots];
  bit [Threads-1:0] kill_plan[int];
  logic [31:0] seen_addr[$];

  // Independent reference for post-update
  function automatic logic [RevBits-1:0] reverse(logic [RevBits-1:0] value);
    logic [RevBits-1:0] result;
    foreach (result[i]) result[i] = value[RevBits-1-i];
    return result;
  endfunction

  function automatic logic [31:0] ref_update(logic [31:0] areg, logic [31:0] mreg, int mode);
    longint incr;
    longint length;
    longint window;
    longint base;
    longint offset;
    logic [RevBits-1:0] low;
    incr   = longint'($signed(mreg[15:0]));
    length = 4 * longint'(mreg[31:16]);
    case (mode)
      1: begin
        if (length == 0) begin
          low = RevBits'(longint'(areg[RevBits-1:0]) + incr);
          return {areg[31:RevBits], low};
        end
        window = 1;
        while (window < length) window = window * 2;
        base   = longint'(areg) & ~(window - 1);
        offset = longint'(areg) - base + incr;
        offset = ((offset % length) + length) % length;
        return 32'(base + offset);
      end
      2: begin
        low = reverse(reverse(areg[RevBits-1:0]) + reverse(RevBits'(incr)));
        return {areg[31:RevBits], low};
      end
      default: return 32'(longint'(areg) + incr);
    endcase
  endfunction

  function automatic bit killed_at(int thread, int from, int to);
    for (int c = from; c <= to; c++) begin
      if (kill_plan.exists(c) && kill_plan[c][thread]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void plan_kill(int thread, int at);
    if (!kill_plan.exists(at)) kill_plan[at] = '0;
    kill_plan[at][thread] = 1'b1;
  endfunction

  // One bundle of up to two M operations
  typedef struct {
    int thread;
    int count;
    logic [31:0] words[2];
    int phys[2];
    bit guard[2];
    logic [31:0] sa[2];
    logic [31:0] sb[2];
  } bundle_t;

  bundle_t cycle_bundles[$];
  logic [15:0] thread_pc[MaxThreads];

  function automatic void add_op(ref bundle_t b, input logic [31:0] word, input int phys = -1,
                                 input bit guard = 1'b1, input logic [31:0] sa = $urandom(),
                                 input logic [31:0] sb = $urandom());
    b.words[b.count] = word;
    b.phys[b.count] = phys < 0 ? int'(word[30:28]) : phys;
    b.guard[b.count] = guard;
    b.sa[b.count] = sa;
    b.sb[b.count] = sb;
    b.count++;
  endfunction

  function automatic bundle_t new_bundle(int thread);
    bundle_t b;
    b.thread = thread;
    b.count  = 0;
    return b;
  endfunction

  function automatic void ref_bundle(bundle_t b, int at);
    int t;
    write_t writes[$];
    t = b.thread;
    for (int i = 0; i < b.count; i++) begin
      gj_op_t op;
      int slot;
      int m;
      int scale;
      logic [31:0] areg;
      logic [31:0] mreg;
      logic [31:0] imm;
      gj_mreq_t req;
      bit is_mem;
      bit post;
      logic [VecBits-1:0] va;
      op = decode(b.words[i], t, thread_pc[t]);
      slot = b.phys[i];
      m = slot - SlotM0;
      va = {$urandom(), $urandom(), $urandom(), {(VecBits - 96) {1'b1}}};
      drive_operand[at+1][slot] = '{b.guard[i], b.sa[i], b.sb[i], va};
      if (killed_at(t, at, at + 1)) continue;
      areg = ref_areg[t][op.a[2:0]];
      mreg = ref_mreg[t][op.a[2:0]];
      imm = {{24{b.words[i][7]}}, b.words[i][7:0]};
      is_mem = 1'b1;
      post = 1'b0;
      scale = 0;
      req = '0;
      req.valid = 1'b1;
      req.exec = b.guard[i];
      req.thread = ThreadBits'(t);
      req.enc_m1 = op.enc_slot == SlotM1;
      req.dest = op.d;
      req.pc = thread_pc[t];
      case (op.opc)
        MemLdv, MemStv, MemLdvp, MemStvp: begin
          req.vector = 1'b1;
          req.size = 2'd1;
          scale = 2;
        end
        MemLdw, MemStw, MemLdwp, MemStwp: begin
          req.size = 2'd2;
          scale = 4;
        end
        MemLdh, MemLdhp: begin
          req.size = 2'd1;
          req.sign = 1'b1;
          scale = 2;
        end
        MemLdhu, MemLdhup, MemSth, MemSthp: begin
          req.size = 2'd1;
          scale = 2;
        end
        MemLdb, MemLdbp: begin
          req.size = 2'd0;
          req.sign = 1'b1;
          scale = 1;
        end
        MemLdbu, MemLdbup, MemStb, MemStbp: begin
          req.size = 2'd0;
          scale = 1;
        end
        default: is_mem = 1'b0;
      endcase
      req.store = op.opc inside {MemStv, MemStvp, MemStw, MemSth, MemStb, MemStwp, MemSthp,
                                 MemStbp};
      post = op.opc inside {MemLdvp, MemStvp, MemLdwp, MemLdhp, MemLdhup, MemLdbp, MemLdbup,
                            MemStwp, MemSthp, MemStbp};
      req.addr = post ? areg : areg + 32'(scale) * imm;
      if (is_mem) begin
        exp_mreq[at+2][m] = req;
        if (req.store) exp_data[at+2][m] = req.vector ? va : VecBits'(b.sb[i]);
      end
      if (killed_at(t, at + 2, at + 2) || !b.guard[i]) continue;
      if (post) writes.push_back('{t, op.a[2:0], ref_update(areg, mreg, int'(op.c[1:0]))});
      case (op.opc)
        MemAmov:  writes.push_back('{t, op.d[2:0], b.sa[i]});
        MemMmov:  writes.push_back('{t, 8 + op.d[2:0], b.sa[i]});
        MemAaddi: writes.push_back('{t, op.d[2:0], areg + imm});
        MemAadd:  writes.push_back('{t, op.d[2:0], areg + b.sb[i]});
        default:  ;
      endcase
    end
    foreach (writes[k]) begin
      if (writes[k].idx < 8) ref_areg[t][writes[k].idx] = writes[k].data;
      else ref_mreg[t][writes[k].idx-8] = writes[k].data;
      exp_awb[at+2].push_back(writes[k]);
    end
  endfunction

  task automatic run_cycle();
    gj_op_t [NumSlots-1:0] ops;
    ops = '0;
    foreach (cycle_bundles[k]) begin
      bundle_t b;
      b = cycle_bundles[k];
      for (int i = 0; i < b.count; i++)
      ops[b.phys[i]] = decode(b.words[i], b.thread, thread_pc[b.thread]);
      ref_bundle(b, cycle);
      thread_pc[b.thread] += 16'(4 * b.count);
    end
    cycle_bundles.delete();
    rd_op = ops;
    kill  = kill_plan.exists(cycle) ? kill_plan[cycle] : '0;
    for (int s = 0; s < NumSlots; s++) begin
      ex1_guard[s] = 1'b0;
      ex1_sa[s] = $urandom();
      ex1_sb[s] = $urandom();
      ex1_va[s] = {VecBits{1'bx}};
      if (drive_operand.exists(cycle) && drive_operand[cycle][s].va !== 'x) begin
        ex1_guard[s] = drive_operand[cycle][s].guard;
        ex1_sa[s] = drive_operand[cycle][s].sa;
        ex1_sb[s] = drive_operand[cycle][s].sb;
        ex1_va[s] = drive_operand[cycle][s].va;
      end
    end
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #100ps;
    cycle++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) run_cycle();
  endtask

  task automatic check_cycle();
    write_t actual  [$];
    write_t expected[$];
    foreach (u_dut.trace_awb[p]) begin
      if (u_dut.trace_awb[p].valid)
        actual.push_back('{u_dut.trace_awb[p].thread, u_dut.trace_awb[p].idx,
                         u_dut.trace_awb[p].data});
    end
    expected = {};
    if (exp_awb.exists(cycle)) expected = exp_awb[cycle];
    expected.sort() with (item.thread * 64 + item.idx);
    actual.sort() with (item.thread * 64 + item.idx);
    if (expected.size() != actual.size()) begin
      errors++;
      $error("cycle %0d: %0d address writes, expected %0d", cycle, actual.size(), expected.size());
    end else begin
      foreach (expected[k]) begin
        checked_writes++;
        if (expected[k] != actual[k]) begin
          errors++;
          $error("cycle %0d: write T%0d[%0d]=%08h, expected T%0d[%0d]=%08h", cycle,
                 actual[k].thread, actual[k].idx, actual[k].data, expected[k].thread,
                 expected[k].idx, expected[k].data);
        end
      end
    end
    for (int m = 0; m < 2; m++) begin
      gj_mreq_t e;
      logic [VecBits-1:0] want_data;
      e = exp_mreq.exists(cycle) ? exp_mreq[cycle][m] : '0;
      if (e.valid !== 1'b1) e = '0;
      if (mreq[m].valid && m == 0) seen_addr.push_back(mreq[m].addr);
      if (mreq[m].valid !== e.valid || (e.valid && mreq[m] !== e)) begin
        errors++;
        $error("cycle %0d: M%0d request %p, expected %p", cycle, m, mreq[m], e);
      end
      if (e.valid) checked_requests++;
      begin
        gj_mfault_t want_fault;
        want_fault = reference_fault(e);
        if (mfault[m].valid !== want_fault.valid
            || (want_fault.valid && (mfault[m].cause !== want_fault.cause
            || mfault[m].thread !== want_fault.thread))) begin
          errors++;
          $error("cycle %0d: M%0d fault %0d cause %0d, expected %0d cause %0d at address %08h",
                 cycle, m, mfault[m].valid, mfault[m].cause, want_fault.valid, want_fault.cause,
                 e.addr);
        end
        if (want_fault.valid) faults_seen++;
        else if (e.valid && e.exec) clean_seen++;
      end
      want_data = exp_data.exists(cycle) ? exp_data[cycle][m] : '0;
      if (e.valid && e.store && mreq_data[m] !== want_data) begin
        errors++;
        $error("cycle %0d: M%0d store data %h, expected %h", cycle, m, mreq_data[m][31:0],
               want_data[31:0]);
      end
    end
  endtask

  // Set an address or modifier register through AMOV or MMOV
  task automatic set_reg(int thread, bit modifier, int idx, logic [31:0] value);
    bundle_t b;
    b = new_bundle(thread);
    add_op(b, op_r(SlotM0, modifier ? MemMmov : MemAmov, idx, 3, 0), -1, 1'b1, value);
    cycle_bundles.push_back(b);
    run_cycle();
  endtask

  task automatic issue1(int thread, logic [31:0] word, int phys = -1, bit guard = 1'b1);
    bundle_t b;
    b = new_bundle(thread);
    add_op(b, word, phys, guard);
    cycle_bundles.push_back(b);
    run_cycle();
  endtask

  task automatic init_registers();
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < NumAregs; r++) begin
        set_reg(t, 1'b0, r, $urandom());
        set_reg(t, 1'b1, r, $urandom());
      end
    end
    idle(3);
  endtask

  // Accesses on both sides of every edge of the first two regions of each thread
  task automatic test_region_edges();
    int forms[$] = '{MemLdv, MemStv, MemLdw, MemStw, MemLdh, MemSth, MemLdb, MemStb};
    $display("test region edges: loads and stores across each region's base and limit");
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < 2; r++) begin
        logic [31:0] edges[2];
        edges[0] = regions[t][r].base;
        edges[1] = regions[t][r].limit + 1;
        foreach (edges[k]) begin
          for (int delta = -4; delta <= 2; delta++) begin
            foreach (forms[f]) begin
              set_reg(t, 1'b0, 1, edges[k] + 32'(delta) - (forms[f] inside {MemLdv, MemStv} ? 32'd62 : 32'd0));
              issue1(t, op_i(SlotM0, forms[f], $urandom_range(31), 1, 0));
            end
          end
        end
      end
    end
    idle(3);
  endtask

  // Offset forms of every load and store, and the register operations
  task automatic test_forms();
    int forms[$] = '{
        MemLdv,
        MemStv,
        MemLdw,
        MemLdh,
        MemLdhu,
        MemLdb,
        MemLdbu,
        MemStw,
        MemSth,
        MemStb
    };
    $display("test forms: offset addressing, AMOV, MMOV, AADDI, AADD");
    for (int t = 0; t < Threads; t++) begin
      foreach (forms[k]) begin
        foreach (forms[j]) begin
          bundle_t b;
          b = new_bundle(t);
          add_op(b, op_i(SlotM0, forms[k], $urandom_range(31), $urandom_range(7), $urandom()), -1,
                 $urandom_range(1));
          add_op(b, op_i(SlotM1, forms[j], $urandom_range(31), $urandom_range(7), $urandom()), -1,
                 $urandom_range(3) != 0);
          cycle_bundles.push_back(b);
          run_cycle();
        end
      end
      repeat (40) begin
        bundle_t b;
        int r;
        r = $urandom_range(7);
        b = new_bundle(t);
        add_op(b, op_i(SlotM0, MemAaddi, r, $urandom_range(7), $urandom()));
        add_op(b, op_r(SlotM1, MemAadd, (r + 1) % 8, $urandom_range(7), 0));
        cycle_bundles.push_back(b);
        run_cycle();
        b = new_bundle(t);
        add_op(b, op_r(SlotM1, MemMmov, r, 0, 0), SlotM0);
        add_op(b, op_r(SlotM0, MemAmov, r, 0, 0), SlotM1, $urandom_range(1));
        cycle_bundles.push_back(b);
        run_cycle();
      end
    end
    idle(3);
  endtask

  // Post-update in every mode, with circular wrap in both directions
  task automatic test_modes();
    $display("test modes: linear, circular both ways and bit-reversed post-update");
    for (int t = 0; t < Threads; t++) begin
      repeat (30) begin
        int length;
        int incr;
        int window;
        logic [31:0] base;
        length = 4 * $urandom_range(1, 300);
        window = 1;
        while (window < length) window *= 2;
        incr = $urandom_range(0, length - 1);
        if ($urandom_range(1)) incr = -incr;
        base = $urandom() & ~(window - 1);
        set_reg(t, 1'b0, 2, base + 4 * $urandom_range(0, length / 4 - 1));
        set_reg(t, 1'b1, 2, {16'(length / 4), 16'(incr)});
        repeat (12) begin
          issue1(t, op_r(SlotM0, MemLdwp, 5, 2, 0, 1));
          if ($urandom_range(2) == 0) idle(1);
        end
        idle(1);
      end
      // Small buffer stepped past each end
      set_reg(t, 1'b0, 4, 32'h0001_0040);
      set_reg(t, 1'b1, 4, {16'd3, 16'd8});
      repeat (8) issue1(t, op_r(SlotM1, MemStwp, 9, 4, 0, 1));
      set_reg(t, 1'b1, 4, {16'd3, -16'sd8});
      repeat (8) issue1(t, op_r(SlotM1, MemLdhp, 9, 4, 0, 1));
      // Zero length
      set_reg(t, 1'b1, 4, {16'd0, -16'sd4});
      repeat (4) issue1(t, op_r(SlotM0, MemLdbp, 9, 4, 0, 1));
      // Linear with both signs, every post form
      for (int opc = MemLdwp; opc <= MemStbp; opc++) begin
        set_reg(t, 1'b1, 6, $urandom());
        issue1(t, op_r(SlotM0, opc, 7, 6, 0, 0), -1, $urandom_range(3) != 0);
        issue1(t, op_r(SlotM1, MemLdvp, 7, 6, 0, 0));
        issue1(t, op_r(SlotM0, MemStvp, 7, 6, 0, 2));
      end
      idle(2);
    end
  endtask

  // Bit-reversed order for 16-point and 64-point FFTs of 4-byte samples
  task automatic test_fft();
    int points[2] = '{16, 64};
    $display("test fft: bit-reversed order for 16 and 64 points");
    foreach (points[k]) begin
      int bits;
      logic [31:0] base;
      bits = $clog2(points[k]);
      base = 32'h0002_0000 + 32'(points[k] * 4 * $urandom_range(1, 20));
      set_reg(0, 1'b0, 1, base);
      set_reg(0, 1'b1, 1, {16'd0, 16'(points[k] * 2)});
      idle(2);
      seen_addr.delete();
      for (int i = 0; i < points[k]; i++) issue1(0, op_r(SlotM0, MemLdwp, 3, 1, 0, 2));
      idle(3);
      if (seen_addr.size() != points[k]) begin
        errors++;
        $error("fft %0d: %0d requests seen", points[k], seen_addr.size());
      end
      foreach (seen_addr[i]) begin
        int index;
        index = 0;
        for (int bit_pos = 0; bit_pos < bits; bit_pos++)
        index |= ((i >> bit_pos) & 1) << (bits - 1 - bit_pos);
        if (seen_addr[i] != base + 32'(4 * index)) begin
          errors++;
          $error("fft %0d: access %0d at %08h, expected %08h", points[k], i, seen_addr[i],
                 base + 32'(4 * index));
        end
      end
    end
  endtask

  // Consumers of a post-update one and two bundles later, and of MMOV one bundle later
  task automatic test_bypass();
    $display("test bypass: address and modifier consumers at distance 1 and 2");
    for (int t = 0; t < Threads; t++) begin
      repeat (20) begin
        int r;
        r = $urandom_range(7);
        set_reg(t, 1'b1, r, {16'($urandom_range(64)), 16'($urandom())});
        issue1(t, op_r(SlotM0, MemLdwp, 1, r, 0, 2 * $urandom_range(1)));
        issue1(t, op_r(SlotM1, MemStwp, 1, r, 0, 2 * $urandom_range(1)));
        issue1(t, op_i(SlotM0, MemLdw, 1, r, $urandom()));
        issue1(t, op_i(SlotM1, MemAaddi, r, r, $urandom()));
        idle(1);
        issue1(t, op_i(SlotM0, MemStb, 1, r, $urandom()));
      end
    end
    idle(3);
  endtask

  // Kill in RD, EX1 and EX2 while another thread runs on
  task automatic test_kill();
    $display("test kill: kill in each stage");
    for (int t = 0; t < Threads; t++) begin
      for (int stage = 0; stage < 4; stage++) begin
        bundle_t b;
        bundle_t c;
        plan_kill(t, cycle + stage);
        b = new_bundle(t);
        add_op(b, op_r(SlotM0, MemLdwp, 1, 2, 0, 0));
        c = new_bundle((t + 1) % Threads);
        add_op(c, op_r(SlotM1, MemStwp, 1, 2, 0, 0));
        cycle_bundles.push_back(b);
        cycle_bundles.push_back(c);
        run_cycle();
        issue1(t, op_i(SlotM1, MemAaddi, 3, 2, 4));
        issue1(t, op_r(SlotM0, MemMmov, 2, 0, 0));
        idle(3);
        issue1(t, op_r(SlotM0, MemLdwp, 1, 2, 0, 0));
        idle(3);
      end
    end
  endtask

  // Random mixes from every thread
  task automatic test_random(int cycles);
    $display("test random: %0d cycles", cycles);
    repeat (cycles) begin
      bit [1:0] taken;
      int order[$];
      taken = '0;
      for (int t = 0; t < Threads; t++) order.push_back(t);
      order.shuffle();
      if ($urandom_range(30) == 0) plan_kill($urandom_range(Threads - 1), cycle + 2);
      foreach (order[k]) begin
        bundle_t b;
        int t;
        bit [15:0] written;
        t = order[k];
        if (taken == 2'b11 || $urandom_range(2) == 0) continue;
        b = new_bundle(t);
        written = '0;
        for (int m = 0; m < 2; m++) begin
          int opc;
          int a;
          int d;
          int target;
          bit post;
          logic [31:0] word;
          if (taken[m] || $urandom_range(1) == 0) continue;
          opc = $urandom_range(MemLdv, MemAadd);
          if (opc inside {[MemStvp + 1 : MemLdw - 1]}) opc = MemLdw;
          a = $urandom_range(7);
          d = $urandom_range(31);
          post = opc inside {MemLdvp, MemStvp} || (opc >= MemLdwp && opc <= MemStbp);
          target = -1;
          if (post) target = a;
          if (opc inside {MemAmov, MemAaddi, MemAadd}) target = d % 8;
          if (opc == MemMmov) target = 8 + d % 8;
          // No two operations of a bundle write one register
          if (target >= 0 && written[target]) continue;
          if (target >= 0) written[target] = 1'b1;
          // Circular mode needs an address inside its buffer, so it is left to test_modes
          if (post) word = op_r(SlotM0 + m, opc, d, a, 0, 2 * $urandom_range(1));
          else if (opc inside {MemAmov, MemMmov, MemAadd})
            word = op_r(SlotM0 + m, opc, d, a, $urandom_range(31), 0);
          else word = op_i(SlotM0 + m, opc, d, a, $urandom());
          add_op(b, word, -1, $urandom_range(4) != 0);
          taken[m] = 1'b1;
        end
        if (b.count > 0) cycle_bundles.push_back(b);
      end
      run_cycle();
    end
    idle(4);
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("tb_agu: running %s", test_name);
    rd_op = '0;
    kill = '0;
    init_regions();
    ex1_guard = '0;
    ex1_sa = '0;
    ex1_sb = '0;
    ex1_va = '0;
    foreach (thread_pc[t]) thread_pc[t] = 16'(t * 16'h0400);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #100ps;
    rst_n = 1'b1;
    init_registers();
    if (test_name == "forms" || test_name == "all") test_forms();
    if (test_name == "forms" || test_name == "all") test_region_edges();
    if (test_name == "modes" || test_name == "all") test_modes();
    if (test_name == "fft" || test_name == "all") test_fft();
    if (test_name == "bypass" || test_name == "all") test_bypass();
    if (test_name == "kill" || test_name == "all") test_kill();
    if (test_name == "random" || test_name == "all") test_random(4000);
    $display("tb_agu: %0d cycles, %0d register writes and %0d requests checked", cycle,
             checked_writes, checked_requests);
    $display("tb_agu: %0d faults and %0d accesses without a fault checked", faults_seen,
             clean_seen);
    if (checked_writes == 0 || checked_requests == 0) begin
      errors++;
      $error("nothing was checked");
    end
    if ((test_name == "random" || test_name == "all") && (faults_seen == 0 || clean_seen == 0)) begin
      errors++;
      $error("the random test saw no fault or no access without one");
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
