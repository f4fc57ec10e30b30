// Decode, scoreboard and scheduler testbench

module tb_issue_dut
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  gj_fe_bundle_t  [Cfg.threads-1:0]               bundle_i,
    output logic           [Cfg.threads-1:0]               bundle_ready_o,
    input  gj_redirect_t   [Cfg.threads-1:0]               redirect_i,
    input  logic           [Cfg.threads-1:0]               kill_i,
    input  gj_mdest_t      [            1:0]               mloss_i,
    input  gj_mdest_t      [ReturnLanes-1:0]               mland_i,
    input  logic           [Cfg.threads-1:0]               run_i,
    input  logic           [Cfg.threads-1:0]               ctl_release_i,
    input  logic           [Cfg.threads-1:0][         3:0] credit_ret_i,
    input  logic           [Cfg.threads-1:0][         7:0] share_i,
    input  logic           [Cfg.threads-1:0][         7:0] wait_bound_i,
    output gj_op_t         [Cfg.threads-1:0][NumSlots-1:0] is_ops_o,
    output gj_binfo_t      [Cfg.threads-1:0]               is_info_o,
    output logic           [Cfg.threads-1:0]               is_ready_o,
    output logic           [Cfg.threads-1:0]               issue_o,
    output logic           [Cfg.threads-1:0]               take_o,
    output gj_op_t         [   NumSlots-1:0]               rd_op_o,
    output gj_binfo_t      [Cfg.threads-1:0]               rd_info_o,
    output gj_sched_perf_t                                 perf_o
);

  gj_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bundle_i      (bundle_i),
      .bundle_ready_o(bundle_ready_o),
      .redirect_i    (redirect_i),
      .kill_i        (kill_i),
      .is_ops_o      (is_ops_o),
      .is_info_o     (is_info_o),
      .is_ready_o    (is_ready_o),
      .issue_i       (take_o),
      .mloss_i       (mloss_i),
      .mland_i       (mland_i)
  );

  gj_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .is_ops_i     (is_ops_o),
      .is_info_i    (is_info_o),
      .is_ready_i   (is_ready_o),
      .take_o       (take_o),
      .run_i        (run_i),
      .redirect_i   (redirect_i),
      .ctl_release_i(ctl_release_i),
      .kill_i       (kill_i),
      .credit_ret_i (credit_ret_i),
      .share_i      (share_i),
      .wait_bound_i (wait_bound_i),
      .rd_op_o      (rd_op_o),
      .rd_info_o    (rd_info_o),
      .perf_o       (perf_o)
  );

  // Issue is a take that no kill drops
  assign issue_o = take_o & ~kill_i;

endmodule

module tb_issue_core
  import gj_pkg::*;
  import tb_issue_gen_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
);

  localparam int Threads = Cfg.threads;
  localparam int WatchdogCycles = 400000;
  localparam int Window = 256;

  logic                                           clk;
  logic                                           rst_n;
  gj_fe_bundle_t  [    Threads-1:0]               bundle;
  logic           [    Threads-1:0]               bundle_ready;
  gj_redirect_t   [    Threads-1:0]               redirect;
  logic           [    Threads-1:0]               kill;
  gj_mdest_t      [            1:0]               mloss;
  gj_mdest_t      [ReturnLanes-1:0]               mland;
  gj_mdest_t      [            1:0]               mloss_report;
  gj_mdest_t      [ReturnLanes-1:0]               mland_report;
  logic           [    Threads-1:0]               run;
  logic           [    Threads-1:0]               ctl_release;
  logic           [    Threads-1:0][         3:0] credit_ret;
  logic           [    Threads-1:0][         7:0] share;
  logic           [    Threads-1:0][         7:0] wait_bound;
  gj_op_t         [    Threads-1:0][NumSlots-1:0] is_ops;
  gj_binfo_t      [    Threads-1:0]               is_info;
  logic           [    Threads-1:0]               is_ready;
  logic           [    Threads-1:0]               issue;
  logic           [    Threads-1:0]               take;
  gj_op_t         [   NumSlots-1:0]               rd_op;
  gj_binfo_t      [    Threads-1:0]               rd_info;
  gj_sched_perf_t                                 perf;

  tb_issue_dut #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bundle_i      (bundle),
      .bundle_ready_o(bundle_ready),
      .redirect_i    (redirect),
      .kill_i        (kill),
      .mloss_i       (mloss_report),
      .mland_i       (mland_report),
      .run_i         (run),
      .ctl_release_i (ctl_release),
      .credit_ret_i  (credit_ret),
      .share_i       (share),
      .wait_bound_i  (wait_bound),
      .is_ops_o      (is_ops),
      .is_info_o     (is_info),
      .is_ready_o    (is_ready),
      .issue_o       (issue),
      .take_o        (take),
      .rd_op_o       (rd_op),
      .rd_info_o     (rd_info),
      .perf_o        (perf)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Test state
  longint            cycle;
  int                errors;
  int                seq_next;
  style_e            style               [Threads];
  bit                source_on           [Threads];
  int                source_gap          [Threads];
  tb_bundle_t        scripted            [Threads] [      $];
  bit                scripted_only       [Threads];
  logic       [15:0] next_pc             [Threads];
  tb_bundle_t        offer               [Threads];
  bit                offer_valid         [Threads];
  tb_bundle_t        handed              [Threads] [      $];
  longint            issued_at           [int];
  longint            issue_log           [Threads] [      $];
  int                percent_bad;
  int                percent_ctl;
  int                percent_loss;
  int                percent_kill;
  bit                kill_faults;
  int                long_loss;
  int                force_store_delay;
  bit                allow_gold;
  bit                run_next            [Threads];

  // Event counts of the random mix
  int                count_loss;
  int                count_land;
  int                count_kill;
  int                count_take_kill;
  int                count_ctl;
  int                count_redirect;
  int                count_fault_records;
  int                count_steered;
  int                count_credit_wait;

  // Reference scoreboard, absolute landing cycles
  longint            land_cycle          [Threads] [NumKeys];
  bit                load_pending        [Threads] [NumKeys];
  longint            load_issue          [Threads] [NumKeys];
  bit                replay_wait         [Threads] [NumKeys];

  // Reference control, credits and wait bound
  bit                blocked             [Threads];
  int                credits             [Threads];
  int                waited              [Threads];
  int                issued_window       [Threads];
  bit                issuable_window     [Threads];
  int                share_windows       [Threads];
  int                short_windows;
  int                stall_cycles        [Threads];
  int                bundles_issued      [Threads];
  bit                halted              [Threads];

  typedef struct {
    int         thread;
    longint     at;
    tb_bundle_t bundle;
    bit         killed;
  } flight_t;
  flight_t flights[$];

  typedef struct {
    longint at;
    int     thread;
    bit     release_only;
  } ctl_event_t;
  ctl_event_t ctl_events[$];

  typedef struct {
    longint at;
    int     thread;
    bit     is_load;
    bit     vector;
    int     dest;
  } lsu_event_t;
  lsu_event_t lsu_events [$];
  int         forced_loss[$];

  typedef struct {
    longint at;
    int     thread;
  } redirect_event_t;
  redirect_event_t redirect_events[      $];

  // Previous cycle's issue for the RD check
  bit              last_issue     [Threads];
  tb_bundle_t      last_bundle    [Threads];

  function automatic void fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Readiness of a bundle in cycle q by the architecture's rules
  function automatic bit ref_ready(const ref tb_bundle_t b, input longint q);
    int t;
    t = b.thread;
    if (b.illegal || b.fe_fault != FaultNone) return 1'b1;
    for (int i = 0; i < b.num_ops; i++) begin
      for (int j = 0; j < b.ops[i].num_src; j++) begin
        int k;
        k = b.ops[i].src[j];
        if (replay_wait[t][k]) return 1'b0;
        if (land_cycle[t][k] > q + (b.ops[i].late[j] ? 4 : 2)) return 1'b0;
      end
      for (int j = 0; j < b.ops[i].num_dst; j++) begin
        int k;
        k = b.ops[i].dst[j];
        if (replay_wait[t][k]) return 1'b0;
        if (land_cycle[t][k] >= q + 2 + b.ops[i].lat[j]) return 1'b0;
        if (load_pending[t][k] && q <= load_issue[t][k] + 3) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int mem_ops(const ref tb_bundle_t b);
    int count;
    count = 0;
    if (b.illegal || b.fe_fault != FaultNone) return 0;
    for (int i = 0; i < b.num_ops; i++) count += b.ops[i].mem;
    return count;
  endfunction

  function automatic bit has_ctl(const ref tb_bundle_t b);
    if (b.illegal || b.fe_fault != FaultNone) return 1'b0;
    for (int i = 0; i < b.num_ops; i++) begin
      if (b.ops[i].ctl) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Next bundle of a thread's stream
  function automatic tb_bundle_t next_bundle(int t);
    tb_bundle_t b;
    if (scripted[t].size() > 0) begin
      b = scripted[t].pop_front();
    end else if (style[t] == StyleFull) begin
      b = make_full(t, next_pc[t]);
    end else if (style[t] == StyleHonor) begin
      b = make_honoring(t, next_pc[t]);
    end else if (chance(percent_bad)) begin
      b = chance(85) ? make_bad(t, next_pc[t], bad_e'(pick(0, BadKinds - 1))) :
          make_fe_fault(t, next_pc[t]);
    end else begin
      b = make_bundle(t, next_pc[t], pick(1, 8), chance(percent_ctl), allow_gold);
    end
    b.seq = seq_next++;
    b.thread = t;
    b.pc = next_pc[t];
    b.fe.pc = next_pc[t];
    b.fe.next_pc = next_pc[t] + 16'(4 * b.num_ops);
    next_pc[t] = next_pc[t] + 16'(4 * (b.num_ops == 0 ? 1 : b.num_ops));
    return b;
  endfunction

  // Latency-honoring stream, by the rule that no bundle reads or writes a
  // register within L-1 bundles of a write of latency L
  int honor_last [Threads] [NumKeys];
  int honor_lat  [Threads] [NumKeys];
  int honor_count[Threads];

  function automatic bit honors(int t, const ref tb_op_t op);
    for (int j = 0; j < op.num_src; j++) begin
      int k;
      k = op.src[j];
      if (op.late[j] && honor_lat[t][k] == 3) continue;
      if (honor_count[t] - honor_last[t][k] < honor_lat[t][k]) return 1'b0;
    end
    for (int j = 0; j < op.num_dst; j++) begin
      int k;
      k = op.dst[j];
      if (honor_count[t] - honor_last[t][k] < honor_lat[t][k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic tb_bundle_t make_honoring(int t, logic [15:0] pc);
    tb_bundle_t b;
    int         order[8];
    b = '{default: 0};
    b.thread = t;
    b.pc = pc;
    b.fe_fault = FaultNone;
    for (int s = 0; s < 8; s++) order[s] = s;
    order.shuffle();
    for (int k = 0; k < pick(1, 8); k++) begin
      tb_op_t op;
      int     tries;
      bit     ok;
      tries = 0;
      do begin
        op = make_op(order[k], 1'b0, 1'b1);
        ok = honors(t, op) && !clashes(b, op);
        tries++;
      end while (!ok && tries < 30);
      if (!ok) continue;
      b.ops[b.num_ops] = op;
      b.num_ops++;
    end
    if (b.num_ops == 0) begin
      tb_op_t op;
      start_op(op, encode(SlotS0, SopNop, 0, 0, 0, 0));
      b.ops[0]  = op;
      b.num_ops = 1;
    end
    for (int i = 0; i < b.num_ops; i++) begin
      for (int j = 0; j < b.ops[i].num_dst; j++) begin
        honor_last[t][b.ops[i].dst[j]] = honor_count[t];
        honor_lat[t][b.ops[i].dst[j]]  = b.ops[i].lat[j];
      end
    end
    honor_count[t]++;
    shuffle_ops(b);
    finish(b, 1'b1);
    return b;
  endfunction

  // Drive inputs for this cycle
  task automatic drive();
    int ret[Threads];
    int loss_slot;
    int land_lane;
    lsu_event_t keep[$];

    for (int t = 0; t < Threads; t++) begin
      ret[t] = 0;
      redirect[t] = '0;
      kill[t] = 1'b0;
      ctl_release[t] = 1'b0;
    end

    // Report last cycle's losses and landings, as the load-store unit does from its registers
    mloss_report = mloss;
    mland_report = mland;
    mloss = '0;
    mland = '0;

    // Redirects of taken control bundles and of halted threads
    foreach (ctl_events[i]) begin
      if (ctl_events[i].at == cycle && !ctl_events[i].release_only) begin
        redirect[ctl_events[i].thread].valid = 1'b1;
        redirect[ctl_events[i].thread].pc = 16'(pick(0, 16383) * 4);
      end
    end
    foreach (redirect_events[i]) begin
      if (redirect_events[i].at == cycle) begin
        redirect[redirect_events[i].thread].valid = 1'b1;
        redirect[redirect_events[i].thread].pc = 16'(pick(0, 16383) * 4);
      end
    end

    // Kill a thread's bundle in EX2 now and then, and every fault record
    foreach (flights[i]) begin
      int t;
      t = flights[i].thread;
      if (flights[i].at == cycle - 3 && !flights[i].killed && !halted[t] && !redirect[t].valid) begin
        bit faulty;
        faulty = flights[i].bundle.illegal || flights[i].bundle.fe_fault != FaultNone;
        if ((faulty && kill_faults) || chance(percent_kill)) kill[t] = 1'b1;
      end
    end

    // Releases of control bundles that were not killed
    foreach (ctl_events[i]) begin
      if (ctl_events[i].at == cycle && ctl_events[i].release_only && !kill[ctl_events[i].thread]) begin
        ctl_release[ctl_events[i].thread] = 1'b1;
      end
    end

    // Report bank outcomes of accesses in EX2
    loss_slot = 0;
    foreach (flights[i]) begin
      int t;
      t = flights[i].thread;
      if (flights[i].at != cycle - 3 || flights[i].killed) continue;
      for (int o = 0; o < flights[i].bundle.num_ops; o++) begin
        tb_op_t op;
        op = flights[i].bundle.ops[o];
        if (!op.mem || flights[i].bundle.illegal) continue;
        if (kill[t]) begin
          ret[t]++;
        end else if (!op.is_load && force_store_delay > 0 && t == 0) begin
          lsu_events.push_back('{cycle + force_store_delay, t, 1'b0, 1'b0, 0});
        end else if (loss_slot < 2 && (chance(
                percent_loss
            ) || (op.is_load && forced_loss.size() > 0))) begin
          int delay;
          delay = (!op.is_load && chance(long_loss)) ? pick(10, 60) : pick(1, 8);
          if (op.is_load && forced_loss.size() > 0) delay = forced_loss.pop_front();
          if (op.is_load) begin
            mloss[loss_slot].valid  = 1'b1;
            mloss[loss_slot].thread = ThreadBits'(t);
            mloss[loss_slot].vector = op.load_vector;
            mloss[loss_slot].dest   = 5'(op.load_dest);
            loss_slot++;
          end
          lsu_events.push_back('{cycle + delay, t, op.is_load, op.load_vector, op.load_dest});
        end else begin
          ret[t]++;
        end
      end
    end

    // Replays that claim a lane, and freed entries
    land_lane = 0;
    foreach (lsu_events[i]) begin
      if (lsu_events[i].at <= cycle && (!lsu_events[i].is_load || land_lane < ReturnLanes)) begin
        if (lsu_events[i].is_load) begin
          mland[land_lane].valid  = 1'b1;
          mland[land_lane].thread = ThreadBits'(lsu_events[i].thread);
          mland[land_lane].vector = lsu_events[i].vector;
          mland[land_lane].dest   = 5'(lsu_events[i].dest);
          land_lane++;
        end
        ret[lsu_events[i].thread]++;
      end else begin
        keep.push_back(lsu_events[i]);
      end
    end
    lsu_events = keep;

    for (int t = 0; t < Threads; t++) begin
      credit_ret[t] = 4'(ret[t]);
      run[t] = run_next[t];
    end

    // Offer bundles
    for (int t = 0; t < Threads; t++) begin
      if (!offer_valid[t] && source_on[t] && !halted[t] &&
          (!scripted_only[t] || scripted[t].size() > 0)) begin
        if (source_gap[t] == 0 || !chance(source_gap[t])) begin
          offer[t] = next_bundle(t);
          offer_valid[t] = 1'b1;
        end
      end
      bundle[t] = offer_valid[t] ? offer[t].fe : '0;
    end
  endtask

  // Compare a decoded operation with the expected one
  function automatic void check_op(string where, gj_op_t seen, gj_op_t expect_op, int t,
                                   const ref tb_bundle_t b);
    gj_op_t want;
    want = expect_op;
    want.thread = ThreadBits'(t);
    want.pc = b.pc;
    want.next_pc = b.pc + 16'(4 * b.num_ops);
    if (seen !== want) begin
      fail($sformatf(
           "%s: thread %0d pc %h op %h decoded %p, expected %p",
           where,
           t,
           b.pc,
           expect_op,
           seen,
           want
           ));
    end
  endfunction

  // Check the IS stage and issue of every thread, then update the reference
  task automatic check_and_update();
    int         rd_count;
    bit         seen_slot [NumSlots];
    tb_bundle_t now_issued[ Threads];
    bit         now_issue [ Threads];
    tb_bundle_t now_taken [ Threads];
    bit         now_take  [ Threads];

    // RD registers hold last cycle's issue on physical slots
    rd_count = 0;
    for (int s = 0; s < NumSlots; s++) seen_slot[s] = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      if (rd_info[t].valid !== last_issue[t]) fail($sformatf("rd_info valid of thread %0d", t));
      if (last_issue[t]) begin
        tb_bundle_t b;
        bit         faulty;
        b = last_bundle[t];
        faulty = b.illegal || b.fe_fault != FaultNone;
        if (rd_info[t].pc !== b.pc) fail($sformatf("rd_info pc of thread %0d", t));
        if (rd_info[t].fault !== (b.fe_fault != FaultNone ? b.fe_fault :
                                  (b.illegal ? FaultIllegal : FaultNone))) begin
          fail($sformatf("rd_info fault of thread %0d", t));
        end
        if (faulty) begin
          count_fault_records++;
          continue;
        end
        for (int i = 0; i < b.num_ops; i++) begin
          int enc;
          int found;
          enc   = b.ops[i].word[30:28];
          found = -1;
          for (int s = 0; s < NumSlots; s++) begin
            if (rd_op[s].valid && rd_op[s].thread == t && rd_op[s].enc_slot == enc) found = s;
          end
          if (found < 0) begin
            fail($sformatf("thread %0d op on slot %0d missing in RD (bundle split)", t, enc));
          end else begin
            int twin;
            twin = (enc == SlotV2 || enc == SlotC) ? enc :
                   (enc inside {SlotV0, SlotM0, SlotS0}) ? enc + 1 : enc - 1;
            if (found != enc && found != twin)
              fail($sformatf("op of slot %0d on slot %0d", enc, found));
            if (found != enc) count_steered++;
            if (seen_slot[found]) fail($sformatf("slot %0d given twice", found));
            seen_slot[found] = 1'b1;
            check_op("RD", rd_op[found], b.ops[i].expect_op, t, b);
            rd_count++;
          end
        end
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (rd_op[s].valid && !seen_slot[s]) fail($sformatf("stray operation on slot %0d", s));
    end

    for (int t = 0; t < Threads; t++) begin
      bit         head_in_is;
      bit         ready;
      bit         issuable;
      tb_bundle_t head;
      now_issue[t] = issue[t];
      head_in_is = 1'b0;
      ready = 1'b0;
      if (handed[t].size() > 0) head = handed[t][0];

      // The IS register holds the oldest bundle not yet issued
      if (is_info[t].valid) begin
        if (handed[t].size() == 0) begin
          fail($sformatf("thread %0d IS holds a bundle the source never gave", t));
        end else if (is_info[t].pc !== head.pc) begin
          fail($sformatf("thread %0d IS pc %h, expected %h", t, is_info[t].pc, head.pc));
        end else begin
          gj_fault_e want_fault;
          head_in_is = 1'b1;
          ready = ref_ready(head, cycle);
          want_fault = head.fe_fault != FaultNone ? head.fe_fault :
                       (head.illegal ? FaultIllegal : FaultNone);
          if (is_info[t].fault !== want_fault) begin
            fail($sformatf(
                 "thread %0d pc %h fault %s, expected %s",
                 t,
                 head.pc,
                 is_info[t].fault.name(),
                 want_fault.name()
                 ));
          end
          if (is_info[t].ctl !== has_ctl(head)) fail($sformatf("thread %0d ctl flag", t));
          if (32'(is_info[t].num_mem) != mem_ops(head)) fail($sformatf("thread %0d num_mem", t));
          if (want_fault == FaultNone) begin
            if (32'(is_info[t].num_ops) != head.num_ops) fail($sformatf("thread %0d num_ops", t));
            for (int s = 0; s < NumSlots; s++) begin
              bit named;
              named = 1'b0;
              for (int i = 0; i < head.num_ops; i++) begin
                if (head.ops[i].word[30:28] == s) begin
                  named = 1'b1;
                  check_op("IS", is_ops[t][s], head.ops[i].expect_op, t, head);
                end
              end
              if (!named && is_ops[t][s].valid) fail($sformatf("thread %0d slot %0d valid", t, s));
            end
          end else begin
            for (int s = 0; s < NumSlots; s++) begin
              if (is_ops[t][s].valid) fail($sformatf("fault record of thread %0d has ops", t));
            end
          end

          // Ready exactly when the reference says so
          if (is_ready[t] !== ready) begin
            fail($sformatf("thread %0d pc %h ready %b, reference %b", t, head.pc, is_ready[t], ready
                 ));
          end
        end
      end else if (is_ready[t]) begin
        fail($sformatf("thread %0d ready with an empty IS", t));
      end

      // Issue only what may issue
      issuable = head_in_is && ready && run[t] && !blocked[t] && credits[t] >= mem_ops(head) &&
          !redirect[t].valid && !kill[t];
      if (issue[t]) begin
        if (!head_in_is) fail($sformatf("thread %0d issued with nothing in IS", t));
        else if (!issuable) begin
          fail($sformatf(
               "thread %0d pc %h issued: ready %b run %b blocked %b credits %0d kill %b",
               t,
               head.pc,
               ready,
               run[t],
               blocked[t],
               credits[t],
               kill[t]
               ));
        end
      end

      if (!issuable) issuable_window[t] = 1'b0;

      // Every issuable bundle issues within the bound
      if (issue[t] || !issuable) begin
        waited[t] = 0;
      end else begin
        waited[t]++;
        if (waited[t] > int'(wait_bound[t]) + Threads) begin
          fail($sformatf("thread %0d waited %0d cycles with bound %0d", t, waited[t], wait_bound[t]
               ));
        end
      end
      if (head_in_is && run[t] && !blocked[t] && !ready) stall_cycles[t]++;
      if (head_in_is && ready && run[t] && !blocked[t] && credits[t] < mem_ops(head)) begin
        count_credit_wait++;
      end

      if (issue[t] && head_in_is) begin
        now_issued[t] = handed[t].pop_front();
        issued_at[now_issued[t].seq] = cycle;
        issue_log[t].push_back(cycle);
        bundles_issued[t]++;
        issued_window[t]++;
      end else begin
        now_issue[t] = 1'b0;
      end

      // A bundle taken in a kill cycle leaves IS like an issued one and never reaches RD
      now_take[t] = take[t] && !issue[t];
      if (now_take[t]) begin
        if (!kill[t]) begin
          fail($sformatf("thread %0d took a bundle without issue or kill", t));
        end else if (!head_in_is) begin
          fail($sformatf("thread %0d took a bundle with nothing in IS", t));
        end else if (!(ready && run[t] && !blocked[t] && credits[t] >= mem_ops(head) &&
                       !redirect[t].valid)) begin
          fail($sformatf("thread %0d pc %h taken under kill but not issuable", t, head.pc));
        end else begin
          now_taken[t] = handed[t].pop_front();
          count_take_kill++;
        end
      end
    end

    // Apply this cycle's events to the reference, as registered at the clock edge
    for (int t = 0; t < Threads; t++) begin
      int refund;
      refund = 0;
      if (kill[t]) begin
        count_kill++;
        foreach (flights[i]) begin
          if (flights[i].thread == t && flights[i].at >= cycle - 3 && !flights[i].killed) begin
            flights[i].killed = 1'b1;
            if (flights[i].at >= cycle - 2) refund += mem_ops(flights[i].bundle);
            foreach (ctl_events[j]) begin
              if (ctl_events[j].thread == t && ctl_events[j].at > cycle) ctl_events[j].at = -1;
            end
          end
        end
        halted[t] = 1'b1;
        redirect_events.push_back('{cycle + pick(2, 12), t});
      end
      credits[t] += int'(credit_ret[t]) + refund;

      // Scoreboard entries of a killed take count down like those of a killed issue
      if (now_take[t] && !now_taken[t].illegal && now_taken[t].fe_fault == FaultNone) begin
        tb_bundle_t b;
        b = now_taken[t];
        for (int i = 0; i < b.num_ops; i++) begin
          for (int j = 0; j < b.ops[i].num_dst; j++) begin
            int k;
            k = b.ops[i].dst[j];
            land_cycle[t][k] = cycle + 2 + b.ops[i].lat[j];
            load_pending[t][k] = b.ops[i].load[j];
            load_issue[t][k] = cycle;
          end
        end
      end

      if (now_issue[t]) begin
        tb_bundle_t b;
        b = now_issued[t];
        credits[t] -= mem_ops(b);
        if (!b.illegal && b.fe_fault == FaultNone) begin
          for (int i = 0; i < b.num_ops; i++) begin
            for (int j = 0; j < b.ops[i].num_dst; j++) begin
              int k;
              k = b.ops[i].dst[j];
              land_cycle[t][k] = cycle + 2 + b.ops[i].lat[j];
              load_pending[t][k] = b.ops[i].load[j];
              load_issue[t][k] = cycle;
            end
          end
        end
        flights.push_back('{t, cycle, b, 1'b0});
        if (has_ctl(b)) begin
          count_ctl++;
          blocked[t] = 1'b1;
          if (chance(50)) ctl_events.push_back('{cycle + 3, t, 1'b1});
          else ctl_events.push_back('{cycle + 4, t, 1'b0});
        end
      end
      if (credits[t] > MemCredits) fail($sformatf("reference credits of thread %0d above %0d", t, MemCredits));
      if (ctl_release[t]) blocked[t] = 1'b0;
      if (redirect[t].valid) begin
        count_redirect++;
        blocked[t] = 1'b0;
        halted[t]  = 1'b0;
        handed[t].delete();
        offer_valid[t] = 1'b0;
        next_pc[t] = redirect[t].pc;
      end
      last_issue[t]  = now_issue[t];
      last_bundle[t] = now_issued[t];
    end
    for (int k = 0; k < 2; k++) begin
      if (mloss[k].valid) begin
        int key_index;
        count_loss++;
        key_index = mloss[k].vector ? key(FileV, mloss[k].dest) : key(FileS, mloss[k].dest);
        replay_wait[mloss[k].thread][key_index] = 1'b1;
      end
    end
    for (int k = 0; k < ReturnLanes; k++) begin
      if (mland[k].valid) begin
        int key_index;
        count_land++;
        key_index = mland[k].vector ? key(FileV, mland[k].dest) : key(FileS, mland[k].dest);
        replay_wait[mland[k].thread][key_index] = 1'b0;
        land_cycle[mland[k].thread][key_index] = cycle + 3;
      end
    end

    // Hand-over from the source
    for (int t = 0; t < Threads; t++) begin
      if (offer_valid[t] && bundle_ready[t] && !redirect[t].valid) begin
        handed[t].push_back(offer[t]);
        offer_valid[t] = 1'b0;
      end
    end

    // Drop old flights
    while (flights.size() > 0 && flights[0].at < cycle - 4) void'(flights.pop_front());
  endtask

  // Check the floor and share of every thread issuable in every cycle of the window
  int window_checks;
  bit check_share;
  bit check_rows;
  bit check_alone;
  int floor_checks;
  int fewest_window[Threads];

  function automatic int share_floor(int t);
    return int'(share[t]) < Window / Threads ? int'(share[t]) : Window / Threads;
  endfunction

  task automatic window_end();
    bit all_issuable;
    all_issuable = 1'b1;
    for (int t = 0; t < Threads; t++) all_issuable &= issuable_window[t];
    for (int t = 0; t < Threads; t++) begin
      if (check_share) begin
        $display(
            "[share] cycle %0d thread %0d issued %0d in the window, share %0d, floor %0d, bound %0d%s",
            cycle, t, issued_window[t], share[t], share_floor(t), wait_bound[t],
            issuable_window[t] ? "" : ", not issuable throughout");
        if (issuable_window[t]) begin
          share_windows[t]++;
          floor_checks++;
          if (issued_window[t] < fewest_window[t]) fewest_window[t] = issued_window[t];
          if (issued_window[t] < share_floor(t)) begin
            fail($sformatf("thread %0d issued %0d in a window, floor %0d (share %0d, bound %0d)", t,
                           issued_window[t], share_floor(t), share[t], wait_bound[t]));
          end
          if ((check_alone || (check_rows && all_issuable)) && issued_window[t] < int'(share[t]))
          begin
            fail($sformatf("thread %0d issued %0d in a window, share %0d", t, issued_window[t],
                           share[t]));
          end
        end else begin
          short_windows++;
        end
      end
      issued_window[t]   = 0;
      issuable_window[t] = 1'b1;
    end
    window_checks++;
  endtask

  // One clock cycle of the environment
  bit   environment_on;
  event cycle_done;

  // Run the environment from one process, so that Verilator copies drive and check once
  always @(posedge clk) begin
    if (environment_on) begin
      #1;
      cycle++;
      drive();
      #3;
      check_and_update();
      if ((cycle % Window) == Window - 2) window_end();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic reset_all();
    environment_on = 1'b0;
    rst_n = 1'b0;
    bundle = '0;
    redirect = '0;
    kill = '0;
    mloss = '0;
    mland = '0;
    mloss_report = '0;
    mland_report = '0;
    run = '0;
    ctl_release = '0;
    credit_ret = '0;
    cycle = -1;
    for (int t = 0; t < Threads; t++) begin
      share[t] = 8'd0;
      wait_bound[t] = 8'd255;
      blocked[t] = 1'b0;
      credits[t] = MemCredits;
      waited[t] = 0;
      issued_window[t] = 0;
      issuable_window[t] = 1'b1;
      share_windows[t] = 0;
      stall_cycles[t] = 0;
      bundles_issued[t] = 0;
      halted[t] = 1'b0;
      offer_valid[t] = 1'b0;
      handed[t].delete();
      issue_log[t].delete();
      scripted[t].delete();
      scripted_only[t] = 1'b0;
      source_on[t] = 1'b0;
      source_gap[t] = 0;
      style[t] = StyleRandom;
      next_pc[t] = 16'(t * 16'h4000);
      last_issue[t] = 1'b0;
      run_next[t] = 1'b0;
      honor_count[t] = 0;
      for (int k = 0; k < NumKeys; k++) begin
        land_cycle[t][k] = 0;
        load_pending[t][k] = 1'b0;
        load_issue[t][k] = -10;
        replay_wait[t][k] = 1'b0;
        honor_last[t][k] = -10;
        honor_lat[t][k] = 0;
      end
    end
    flights.delete();
    ctl_events.delete();
    lsu_events.delete();
    redirect_events.delete();
    forced_loss.delete();
    force_store_delay = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    environment_on = 1'b1;
  endtask

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // Run a random mix on every thread
  task automatic run_random(int cycles_to_run);
    percent_bad  = 3;
    percent_ctl  = 10;
    percent_loss = 20;
    percent_kill = 1;
    kill_faults  = 1'b1;
    allow_gold   = 1'b1;
    sreg_top     = 7;
    vreg_top     = 5;
    small_top    = 3;
    for (int t = 0; t < Threads; t++) begin
      source_on[t]  = 1'b1;
      source_gap[t] = pick(0, 30);
      wait_bound[t] = 8'(pick(0, 20));
      share[t]      = 8'(pick(0, 40));
    end
    long_loss = 10;
    for (int c = 0; c < cycles_to_run; c++) begin
      // Squeeze credits in the second half with slow replays
      if (c == cycles_to_run / 2) begin
        $display("[random] cycle %0d: both M slots busy, losses 70%%, slow store replays", c);
        percent_loss = 70;
        long_loss = 60;
        mem_bias = 80;
        sreg_top = 31;
        vreg_top = 15;
        small_top = 7;
      end

      // Hold every store of thread 0 in replay for 60 cycles in the last quarter
      if (c == cycles_to_run * 3 / 4) begin
        $display("[random] cycle %0d: thread 0 stores replay after 60 cycles", c);
        force_store_delay = 60;
      end

      if (c % 1000 == 0) begin
        $display("[random] cycle %0d, bundles %p, credits %p, replays %0d, errors %0d", c,
                 bundles_issued, credits, lsu_events.size(), errors);
      end
      for (int t = 0; t < Threads; t++) begin
        if (chance(3)) run_next[t] = !run_next[t];
        if (c < 20) run_next[t] = 1'b1;
      end
      step();
    end
    $display("[random] %0d losses, %0d landings, %0d kills, %0d control bundles, %0d redirects",
             count_loss, count_land, count_kill, count_ctl, count_redirect);
    $display("[random] %0d bundles taken from IS in a kill cycle", count_take_kill);
    $display("[random] %0d fault records, %0d steered operations, %0d cycles waiting for credits",
             count_fault_records, count_steered, count_credit_wait);
    if (count_loss == 0 || count_land == 0 || count_kill == 0 || count_ctl == 0 ||
        count_redirect == 0 || count_fault_records == 0 || count_steered == 0 ||
        count_credit_wait == 0 || count_take_kill == 0) begin
      fail("the random mix missed a kind of event");
    end
  endtask

  // Run latency-honoring code on one thread and count its stalls
  task automatic run_honor(int thread, int cycles_to_run);
    int first_issue;
    int last_count;
    int gaps;
    percent_bad       = 0;
    percent_ctl       = 0;
    percent_loss      = 0;
    percent_kill      = 0;
    sreg_top          = 7;
    vreg_top          = 7;
    small_top         = 3;
    style[thread]     = StyleHonor;
    source_on[thread] = 1'b1;
    run_next[thread]  = 1'b1;
    gaps              = 0;
    last_count        = 0;
    for (int c = 0; c < cycles_to_run; c++) begin
      step();
      if (c > 4 && bundles_issued[thread] == last_count) gaps++;
      last_count = bundles_issued[thread];
      if (perf.sb_stall[thread]) fail($sformatf("scoreboard stall on latency-honoring code"));
    end
    $display(
        "[honor] thread %0d: %0d bundles in %0d cycles, %0d scoreboard stall cycles, %0d idle issue cycles",
        thread, bundles_issued[thread], cycles_to_run, stall_cycles[thread], gaps);
    if (stall_cycles[thread] != 0) fail("latency-honoring code stalled");
    if (gaps != 0) fail("latency-honoring code left issue cycles unused");
  endtask

  localparam int SkewedShares[4] = '{60, 110, 20, 40};

  // Bundles a window that shares and wait bounds claim, which the guarantee table holds to 256.
  // A thread's share and its returns by the wait bound overlap while every thread is issuable,
  // and add up when the other threads pause, so a thread alone counts both.
  function automatic int share_load(bit alone = 1'b0);
    int load;
    load = 3 * Threads;
    for (int t = 0; t < Threads; t++) begin
      int bound_share;
      bound_share = (Window + int'(wait_bound[t])) / (int'(wait_bound[t]) + 1);
      if (alone) load += int'(share[t]) + bound_share;
      else load += int'(share[t]) > bound_share ? int'(share[t]) : bound_share;
    end
    return load;
  endfunction

  // Draw wait bounds, then deal shares until the load nearly reaches the window
  function automatic void draw_settings(bit alone = 1'b0);
    for (int t = 0; t < Threads; t++) begin
      wait_bound[t] = chance(30) ? 8'd16 : 8'(pick(4, 40));
      share[t]      = 8'd0;
    end
    for (int i = 0; i < 400; i++) begin
      int t;
      int step;
      t    = pick(0, Threads - 1);
      step = pick(1, 16);
      if (int'(share[t]) + step <= 255) begin
        share[t] += 8'(step);
        if (share_load(alone) > Window) share[t] -= 8'(step);
      end
    end
  endfunction

  // Draw threads at short wait bounds and no share beside threads with shares and long bounds
  function automatic void draw_floor_settings(bit thread_zero_floor, bit under_floor = 1'b0);
    int fast;
    fast = Threads == 2 ? 1 : pick(2, Threads - 1);
    for (int t = 0; t < Threads; t++) begin
      share[t]      = 8'(under_floor ? pick(1, Window / Threads - 1) : pick(Window / Threads, 255));
      wait_bound[t] = 8'(pick(16, 255));
    end
    while (fast > 0) begin
      int t;
      t = pick(thread_zero_floor ? 1 : 0, Threads - 1);
      if (share[t] != 0) begin
        share[t]      = 8'd0;
        wait_bound[t] = 8'(pick(0, 3));
        fast--;
      end
    end
  endfunction

  // Run full bundles on every thread, checking shares from the first whole window
  task automatic run_full(int windows, bit with_share, bit others_pause, bit beyond_load = 1'b0);
    percent_bad  = 0;
    percent_ctl  = 0;
    percent_loss = 0;
    percent_kill = 0;
    check_share  = 1'b0;
    short_windows = 0;
    floor_checks = 0;
    for (int t = 0; t < Threads; t++) begin
      style[t]         = StyleFull;
      source_on[t]     = 1'b1;
      run_next[t]      = 1'b1;
      share_windows[t] = 0;
      fewest_window[t] = Window;
    end
    check_rows  = share_load() <= Window;
    check_alone = share_load(1'b1) <= Window;
    if (with_share) begin
      for (int t = 0; t < Threads; t++) begin
        $display("[share] thread %0d share %0d, floor %0d, wait bound %0d", t, share[t],
                 share_floor(t), wait_bound[t]);
      end
      $display("[share] load %0d of %0d, %0d of %0d for a thread alone%s", share_load(), Window,
               share_load(1'b1), Window,
               check_alone ? "" : check_rows ? ", share checked only while every thread is issuable" :
               ", floor and wait bound checked, share not");
      if (!beyond_load && !check_rows) fail("settings outside the guarantee table's condition");
    end
    for (int c = 0; c < windows * Window; c++) begin
      // Pause threads 1 and up now and then, so that only thread 0 is issuable throughout
      if (others_pause) begin
        for (int t = 1; t < Threads; t++) begin
          if (chance(5)) run_next[t] = !run_next[t];
        end
      end
      step();
      if ((cycle % Window) == Window - 1) check_share = with_share;
    end
    check_share = 1'b0;

    // Require whole windows to check
    if (with_share) begin
      for (int t = 0; t < Threads; t++) begin
        longint gap;
        gap = 0;
        for (int i = 1; i < issue_log[t].size(); i++) begin
          if (issue_log[t][i-1] >= Window - 1 && issue_log[t][i] - issue_log[t][i-1] > gap)
            gap = issue_log[t][i] - issue_log[t][i-1];
        end
        if (share_windows[t] > 0) begin
          $display("[share] thread %0d: fewest %0d in a checked window, floor %0d, longest gap %0d",
                   t, fewest_window[t], share_floor(t), gap);
        end else begin
          $display("[share] thread %0d: not issuable throughout any checked window", t);
        end
      end
      $display("[share] %0d thread windows checked against the floor", floor_checks);
      if (share_windows[0] < windows - 2) fail("thread 0 was not issuable throughout the windows");
      if (!others_pause && short_windows != 0) fail("a thread was not issuable throughout a window");
    end
  endtask

  // Put one scripted bundle on a thread's stream
  function automatic void script(int t, tb_op_t ops[$]);
    tb_bundle_t b;
    b = '{default: 0};
    b.thread = t;
    b.fe_fault = FaultNone;
    foreach (ops[i]) b.ops[i] = ops[i];
    b.num_ops = ops.size();
    finish(b, 1'b1);
    scripted[t].push_back(b);
  endfunction

  function automatic tb_op_t op_of(logic [31:0] word, int dsts[$], int lats[$], bit loads[$],
                                   int srcs[$], bit lates[$]);
    tb_op_t op;
    start_op(op, word);
    foreach (dsts[i]) begin
      op.dst[i] = dsts[i];
      op.lat[i] = lats[i];
      op.load[i] = loads[i];
      op.conflict[i] = dsts[i];
    end
    op.num_dst = dsts.size();
    op.num_conflict = dsts.size();
    foreach (srcs[i]) begin
      op.src[i]  = srcs[i];
      op.late[i] = lates[i];
    end
    op.num_src = srcs.size();
    return op;
  endfunction

  function automatic tb_op_t filler();
    tb_op_t op;
    start_op(op, encode(SlotS0, SopNop, 0, 0, 0, 0));
    return op;
  endfunction

  // Run scripted bundles on thread 0 until all have issued
  task automatic run_script(int first_seq, int count);
    int waited_cycles;
    int base;
    base = issue_log[0].size();
    scripted_only[0] = 1'b1;
    source_on[0] = 1'b1;
    run_next[0] = 1'b1;
    waited_cycles = 0;
    while (issue_log[0].size() < base + count && waited_cycles < 2000) begin
      step();
      waited_cycles++;
    end
    if (issue_log[0].size() < base + count) fail("scripted bundles did not all issue");
    repeat (12) step();
  endtask

  int no_src [$];
  bit no_late[$];

  // A load with a forced bank loss, then a consumer and a writer at latency 4
  task automatic directed_dr2(bit lose, int land_delay);
    int     first;
    longint expect_at;
    tb_op_t load;
    tb_op_t ops       [$];
    tb_op_t use_op;
    tb_op_t move;
    first = seq_next;
    load = op_of(encode(SlotM0, MemLdw, 5, 0, 0, 0), '{key(FileS, 5)}, '{4}, '{1}, '{key(FileA, 0)},
                 '{0});
    load.mem = 1'b1;
    load.is_load = 1'b1;
    load.load_dest = 5;
    load.expect_op.imm = 0;
    script(0, '{load});
    repeat (3) script(0, '{filler()});
    use_op = op_of(
        encode(
            SlotS0, SopAdd, 6, 5, 1, 0
        ),
        '{key(FileS, 6)},
        '{1},
        '{0},
        '{key(FileS, 5), key(FileS, 1)},
        '{0, 0}
    );
    use_op.expect_op.sa_en = 1'b1;
    use_op.expect_op.sa = 5;
    use_op.expect_op.sb_en = 1'b1;
    use_op.expect_op.sb = 1;
    move =
        op_of(encode(SlotS1, SopMovi, 5, 0, 0, 7), '{key(FileS, 5)}, '{1}, '{0}, no_src, no_late);
    move.expect_op.imm = 7;
    ops = '{use_op, move};
    script(0, ops);
    if (lose) forced_loss.push_back(land_delay);
    percent_loss = 0;
    run_script(first, 5);
    expect_at = lose ? issued_at[first] + 3 + land_delay + 1 : issued_at[first] + 4;
    $display("[DR-2] load %s: load issued %0d, latency-4 bundle issued %0d, expected %0d",
             lose ? "lost" : "won", issued_at[first], issued_at[first+4], expect_at);
    if (issued_at[first+4] != expect_at) fail("DR-2 consumer issued at the wrong cycle");
  endtask

  // A multiply and its consumer one bundle later
  task automatic directed_mul();
    int     first;
    tb_op_t mul;
    tb_op_t use_op;
    first = seq_next;
    mul = op_of(
        encode(
            SlotS1, SopMul, 3, 1, 2, 0
        ),
        '{key(FileS, 3)},
        '{2},
        '{0},
        '{key(FileS, 1), key(FileS, 2)},
        '{0, 0}
    );
    mul.expect_op.sa_en = 1'b1;
    mul.expect_op.sa = 1;
    mul.expect_op.sb_en = 1'b1;
    mul.expect_op.sb = 2;
    use_op = op_of(
        encode(
            SlotS0, SopAdd, 4, 3, 0, 0
        ),
        '{key(FileS, 4)},
        '{1},
        '{0},
        '{key(FileS, 3), key(FileS, 0)},
        '{0, 0}
    );
    use_op.expect_op.sa_en = 1'b1;
    use_op.expect_op.sa = 3;
    use_op.expect_op.sb_en = 1'b1;
    use_op.expect_op.sb = 0;
    script(0, '{mul});
    script(0, '{use_op});
    run_script(first, 2);
    $display("[DR-2] multiply issued %0d, consumer issued %0d, expected %0d", issued_at[first],
             issued_at[first+1], issued_at[first] + 2);
    if (issued_at[first+1] != issued_at[first] + 2)
      fail("multiply consumer issued at the wrong cycle");
  endtask

  // A latency-3 readout and a latency-1 move to one vector register
  task automatic directed_dr8(int distance, bit move_first);
    int     first;
    int     stall;
    int     expect_stall;
    tb_op_t readout;
    tb_op_t move;
    first = seq_next;
    readout = op_of(encode(SlotV0, MacRd, 2, 0, 0, 4), '{key(FileV, 2)}, '{3}, '{0},
                    '{key(FileAcc, 0)}, '{1});
    readout.expect_op.imm = 4;
    move = op_of(encode(SlotV2, ValSplat, 2, 1, 0, 0), '{key(FileV, 2)}, '{1}, '{0},
                 '{key(FileS, 1)}, '{0});
    move.expect_op.sa_en = 1'b1;
    move.expect_op.sa = 1;
    if (distance == 0) begin
      tb_bundle_t b;
      b = '{default: 0};
      b.ops[0] = readout;
      b.ops[1] = move;
      b.num_ops = 2;
      b.illegal = 1'b1;
      b.fe_fault = FaultNone;
      finish(b, 1'b1);
      scripted[0].push_back(b);
      run_script(first, 1);
      $display("[DR-8] distance 0: bundle is an illegal-operation fault record");
      return;
    end
    script(0, '{move_first ? move : readout});
    repeat (distance - 1) script(0, '{filler()});
    script(0, '{move_first ? readout : move});
    run_script(first, distance + 1);
    stall = int'(issued_at[first+distance] - issued_at[first]) - distance;
    expect_stall = move_first ? 0 : (distance < 3 ? 3 - distance : 0);
    $display("[DR-8] %s at distance %0d: %0d stall cycles, expected %0d",
             move_first ? "move then readout" : "readout then move", distance, stall, expect_stall);
    if (stall != expect_stall) fail("DR-8 stall count");
  endtask

  // Two loads to one register, the first losing its bank
  task automatic directed_sr1(bit lose, int land_delay);
    int     first;
    longint expect_at;
    tb_op_t load_one;
    tb_op_t load_two;
    first = seq_next;
    load_one = op_of(encode(SlotM0, MemLdw, 7, 0, 0, 0), '{key(FileS, 7)}, '{4}, '{1},
                     '{key(FileA, 0)}, '{0});
    load_two = op_of(encode(SlotM1, MemLdw, 7, 1, 0, 0), '{key(FileS, 7)}, '{4}, '{1},
                     '{key(FileA, 1)}, '{0});
    load_one.mem = 1'b1;
    load_one.is_load = 1'b1;
    load_one.load_dest = 7;
    load_two.mem = 1'b1;
    load_two.is_load = 1'b1;
    load_two.load_dest = 7;
    script(0, '{load_one});
    script(0, '{load_two});
    if (lose) forced_loss.push_back(land_delay);
    percent_loss = 0;
    run_script(first, 2);
    expect_at = lose ? issued_at[first] + 3 + land_delay + 1 : issued_at[first] + 4;
    $display("[SR-1] first load %s: second load issued %0d, expected %0d", lose ? "lost" : "won",
             issued_at[first+1], expect_at);
    if (issued_at[first+1] != expect_at) fail("second load issued at the wrong cycle");
  endtask

  // Two stores a bundle with slow replays use up a thread's credits
  task automatic directed_credits();
    int     base;
    longint at            [$];
    int     first;
    int     others_before;
    int     others_during;
    int     waits;
    int     funded;
    tb_op_t store_zero;
    tb_op_t store_one;
    tb_op_t ops           [$];
    first = seq_next;
    store_zero = op_of(
        encode(
            SlotM0, MemStw, 1, 0, 0, 0
        ),
        no_src,
        no_src,
        no_late,
        '{key(FileA, 0), key(FileS, 1)},
        '{0, 0}
    );
    store_zero.mem = 1'b1;
    store_zero.expect_op.sb_en = 1'b1;
    store_zero.expect_op.sb = 1;
    store_one = op_of(
        encode(
            SlotM1, MemStw, 2, 1, 0, 0
        ),
        no_src,
        no_src,
        no_late,
        '{key(FileA, 1), key(FileS, 2)},
        '{0, 0}
    );
    store_one.mem = 1'b1;
    store_one.expect_op.sb_en = 1'b1;
    store_one.expect_op.sb = 2;
    ops = '{store_zero, store_one};
    repeat (24) script(0, ops);
    force_store_delay = 60;
    for (int t = 1; t < Threads; t++) begin
      source_on[t] = 1'b1;
      run_next[t]  = 1'b1;
    end
    percent_loss  = 0;
    others_before = 0;
    for (int t = 1; t < Threads; t++) others_before += bundles_issued[t];
    count_credit_wait = 0;
    base = issue_log[0].size();
    run_script(first, 24);
    for (int k = 0; k < 24; k++) at.push_back(issue_log[0][base+k]);
    others_during = -others_before;
    for (int t = 1; t < Threads; t++) others_during += bundles_issued[t];
    waits = count_credit_wait;
    // Each bundle takes two of the thread's credits
    funded = MemCredits / 2;
    $display(
        "[DR-7] 24 bundles of two stores: first issued %0d, bundle %0d %0d, last %0d, %0d credit wait cycles, other threads issued %0d",
        at[0], funded + 1, at[funded], at[23], waits, others_during);
    if (at[funded-1] >= at[0] + 3 + 60) fail("a bundle within the credits waited for credits");
    if (at[funded] < at[0] + 3 + 60) fail("the first bundle past the credits issued without credits");
    if (waits == 0) fail("no credit wait seen");
    if (Threads > 1 && others_during == 0)
      fail("other threads stopped while one waited for credits");
    force_store_delay = 0;
    for (int t = 1; t < Threads; t++) source_on[t] = 1'b0;
    repeat (80) step();
  endtask

  // Every kind of illegal bundle becomes a fault record
  task automatic directed_illegal();
    int first;
    int shifts[] = '{VrdShiftMax, VrdShiftMax + 1, 47, 63, 64, 255};
    string listed;
    first = seq_next;
    for (int kind = 0; kind < BadKinds; kind++) begin
      scripted[0].push_back(make_bad(0, 16'h0, bad_e'(kind)));
    end
    scripted[0].push_back(make_fe_fault(0, 16'h0));
    percent_kill = 0;
    run_script(first, BadKinds + 1);
    $display("[illegal] %0d illegal kinds and a front-end fault checked as fault records",
             BadKinds);

    // Check VRD shifts on both sides of the limit, in both MAC slots
    first = seq_next;
    listed = "";
    foreach (shifts[i]) begin
      scripted[0].push_back(make_vrd(0, 16'h0, SlotV0, shifts[i]));
      scripted[0].push_back(make_vrd(0, 16'h0, SlotV1, shifts[i]));
      listed = {listed, $sformatf(" %0d", shifts[i])};
    end
    run_script(first, 2 * shifts.size());
    $display("[illegal] VRD shifts%s on V0 and V1, fault records above %0d", listed,
             VrdShiftMax);
  endtask

  string test_name;

  initial begin
    errors = 0;
    seq_next = 0;
    window_checks = 0;
    check_share = 1'b0;
    allow_gold = 1'b1;
    kill_faults = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_issue: %0d threads, test %s", Threads, test_name);
    reset_all();

    case (test_name)
      "random": run_random(30000);
      "honor": begin
        for (int t = 0; t < Threads; t++) begin
          reset_all();
          run_honor(t, 3000);
        end
      end
      "share": begin
        $display("[share] growing shares, no wait bound");
        for (int t = 0; t < Threads; t++) share[t] = 8'((t + 1) * (Window / 2) / (Threads * Threads));
        share[Threads-1] = 8'(Window / 2);
        run_full(6, 1'b1, 1'b0);

        $display("[share] one thread far above the rest, wait bounds 16");
        reset_all();
        for (int t = 0; t < Threads; t++) begin
          share[t]      = Threads == 4 ? 8'(SkewedShares[t]) : (t == 0 ? 8'd230 : 8'd20);
          wait_bound[t] = 8'd16;
        end
        run_full(6, 1'b1, 1'b0);

        for (int i = 0; i < 2; i++) begin
          $display("[share] drawn settings");
          reset_all();
          draw_settings();
          run_full(6, 1'b1, 1'b0);
        end

        for (int i = 0; i < 2; i++) begin
          $display("[share] drawn settings within the load of a thread alone, threads 1 and up pausing");
          reset_all();
          draw_settings(1'b1);
          run_full(8, 1'b1, 1'b1);
        end

        $display("[share] drawn settings, threads 1 and up pausing, share not checked alone");
        reset_all();
        draw_settings();
        run_full(8, 1'b1, 1'b1);

        $display("[share] one share at the floor beside short wait bounds");
        reset_all();
        for (int t = 0; t < Threads; t++) begin
          share[t]      = t == 0 ? 8'(Window / Threads) : 8'd0;
          wait_bound[t] = t == 0 ? 8'd16 : 8'd1;
        end
        run_full(6, 1'b1, 1'b0, 1'b1);

        for (int i = 0; i < 4; i++) begin
          $display("[share] drawn floor settings");
          reset_all();
          draw_floor_settings(1'b0);
          run_full(6, 1'b1, 1'b0, 1'b1);
        end

        $display("[share] drawn floor settings, shares under the floor");
        reset_all();
        draw_floor_settings(1'b0, 1'b1);
        run_full(6, 1'b1, 1'b0, 1'b1);

        $display("[share] drawn floor settings, threads 1 and up pausing");
        reset_all();
        draw_floor_settings(1'b1);
        run_full(8, 1'b1, 1'b1, 1'b1);

        $display("[share] rotation only");
        reset_all();
        run_full(4, 1'b0, 1'b0);
        for (int t = 0; t < Threads; t++) begin
          $display("[share] thread %0d issued %0d", t, bundles_issued[t]);
          if (bundles_issued[t] < (4 * Window) / Threads - 4) fail("rotation starved a thread");
        end
      end
      "directed": begin
        percent_loss = 0;
        percent_kill = 0;
        percent_bad  = 0;
        allow_gold   = 1'b1;
        directed_dr2(1'b0, 0);
        directed_dr2(1'b1, 5);
        directed_dr2(1'b1, 1);
        directed_mul();
        for (int d = 0; d <= 4; d++) directed_dr8(d, 1'b0);
        for (int d = 1; d <= 4; d++) directed_dr8(d, 1'b1);
        directed_sr1(1'b0, 0);
        directed_sr1(1'b1, 6);
        directed_illegal();
        directed_credits();
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module tb_issue;
  tb_issue_core #(.Cfg(gj_pkg::GjLargeCfg)) u_core ();
endmodule

module tb_issue_small;
  tb_issue_core #(.Cfg(gj_pkg::GjSmallCfg)) u_core ();
endmodule
