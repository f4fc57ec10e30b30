// ISA reference model

package gj_ref_pkg;
  import gj_pkg::*;

  localparam int unsigned MaxLanes = 32;
  localparam int unsigned PmemWords = PmemPackets * PacketOps;

  typedef logic [511:0] vec_t;
  typedef logic [AccBits-1:0] acc_t;

  // Register classes of the commit trace
  typedef enum int {
    KindScalar,
    KindPred,
    KindAddr,
    KindMod,
    KindVec,
    KindAcc,
    KindGold
  } gj_kind_e;

  localparam int unsigned NumKinds = 7;

  // Thread outcome
  typedef enum int {
    RunActive,
    RunHalted,
    RunFaulted,
    RunWaiting,
    RunLimit
  } gj_run_e;

  // One pending register write of a bundle
  typedef struct {
    gj_kind_e    kind;
    int unsigned idx;
    vec_t        value;
    acc_t        row[MaxLanes];
  } gj_write_t;

  // One data memory access of a bundle, in encoded slot order
  typedef struct {
    bit          store;
    bit          vector;
    int unsigned bytes;
    logic [31:0] addr;
    vec_t        data;
    bit          sign;
    int unsigned dest;
  } gj_access_t;

  class gj_ref_thread;
    int unsigned         thread_id;
    int unsigned         lanes;
    int unsigned         vec_bytes;
    int unsigned         dmem_bytes;

    // Architectural state
    logic         [31:0] r             [  NumSregs];
    bit                  p             [  NumPregs];
    logic         [31:0] a             [  NumAregs];
    logic         [31:0] m             [  NumAregs];
    vec_t                v             [  NumVregs];
    acc_t                acc           [   NumAccs] [MaxLanes];
    logic         [30:0] gold_x1;
    logic         [30:0] gold_x2;
    gj_loop_t            loops         [LoopLevels];
    bit                  sat;
    bit                  irq_enable;
    logic         [31:0] imask;
    logic         [31:0] epc;
    logic         [31:0] cause;
    logic         [15:0] pc;
    bit                  past_end;
    gj_region_t          regions       [NumRegions];

    byte unsigned        mem           [        ];
    bit                  mem_written   [        ];
    bit                  mem_known     [        ];
    int unsigned         unknown_reads;
    logic         [31:0] first_unknown;
    logic         [31:0] pmem          [ PmemWords];

    // Outcome and trace
    gj_run_e             state;
    gj_fault_e           fault;
    logic         [15:0] fault_pc;
    int unsigned         bundles;
    bit                  unmodeled;
    logic         [15:0] pc_trace      [         $];
    vec_t                trace         [  NumKinds] [      32] [$];
    int unsigned         sem_taken     [         $];

    function new(gj_cfg_t cfg, int unsigned thread_id);
      this.thread_id  = thread_id;
      this.lanes      = cfg.vec_bits / 16;
      this.vec_bytes  = cfg.vec_bits / 8;
      this.dmem_bytes = cfg.dmem_bytes;
      mem             = new[dmem_bytes];
      mem_written     = new[dmem_bytes];
      foreach (pmem[i]) pmem[i] = '0;
      reset_state();
    endfunction

    // Register state that a test must set before it reads a register
    function void reset_state();
      foreach (r[i]) r[i] = '0;
      foreach (p[i]) p[i] = 1'b0;
      p[0] = 1'b1;
      foreach (a[i]) a[i] = '0;
      foreach (m[i]) m[i] = '0;
      foreach (v[i]) v[i] = '0;
      foreach (acc[i, j]) acc[i][j] = '0;
      gold_x1 = '0;
      gold_x2 = '0;
      foreach (loops[i]) loops[i] = '0;
      sat        = 1'b0;
      irq_enable = 1'b0;
      imask      = '0;
      epc        = '0;
      cause      = '0;
      pc         = '0;
      past_end   = 1'b0;
      foreach (regions[i]) regions[i] = '0;
      regions[0] = '{
          enable: 1'b1,
          read: 1'b1,
          write: 1'b1,
          exec: 1'b1,
          base: 32'h0,
          limit: 32'hffff_ffff
      };
      state = RunActive;
      fault = FaultNone;
      fault_pc = '0;
      bundles = 0;
      unmodeled = 1'b0;
      unknown_reads = 0;
      first_unknown = '0;
      pc_trace.delete();
      foreach (trace[k, i]) trace[k][i].delete();
    endfunction

    // Images
    function void load_program(int unsigned byte_addr, logic [31:0] words[$]);
      foreach (words[i]) pmem[(byte_addr/4+i)%PmemWords] = words[i];
    endfunction

    function void load_data(int unsigned byte_addr, byte unsigned bytes[$]);
      foreach (bytes[i]) mem[(byte_addr+i)%dmem_bytes] = bytes[i];
    endfunction

    // Lane helpers
    function automatic logic signed [15:0] lane(vec_t x, int unsigned i);
      return x[16*i+:16];
    endfunction

    function automatic logic [15:0] sat16(longint value);
      if (value > 32767) return 16'h7fff;
      if (value < -32768) return 16'h8000;
      return 16'(value);
    endfunction

    function automatic longint sext40(acc_t x);
      return longint'($signed(x));
    endfunction

    // Gold sequence, one step
    function automatic void gold_step();
      logic x1_new;
      logic x2_new;
      x1_new  = gold_x1[3] ^ gold_x1[0];
      x2_new  = gold_x2[3] ^ gold_x2[2] ^ gold_x2[1] ^ gold_x2[0];
      gold_x1 = {x1_new, gold_x1[30:1]};
      gold_x2 = {x2_new, gold_x2[30:1]};
    endfunction

    // Bit-reversed add over bits 17:0
    function automatic logic [31:0] bitrev_add(logic [31:0] addr, logic [31:0] inc);
      logic [17:0] ra;
      logic [17:0] ri;
      logic [17:0] sum;
      logic [17:0] out;
      for (int i = 0; i < 18; i++) begin
        ra[i] = addr[17-i];
        ri[i] = inc[17-i];
      end
      sum = ra + ri;
      for (int i = 0; i < 18; i++) out[i] = sum[17-i];
      return {addr[31:18], out};
    endfunction

    // Post-update of an address register by mode
    function automatic logic [31:0] post_update(logic [31:0] addr, logic [31:0] modifier,
                                                int unsigned mode);
      longint inc;
      longint len;
      longint pow;
      longint base;
      longint offset;
      inc = longint'($signed(modifier[15:0]));
      len = 4 * longint'(modifier[31:16]);
      case (mode)
        AmodCircular: begin
          pow = 1;
          while (pow < len) pow = pow * 2;
          base   = longint'(addr) & ~(pow - 1);
          offset = longint'(addr) - base + inc;
          if (len > 0) begin
            while (offset >= len) offset -= len;
            while (offset < 0) offset += len;
          end
          return 32'(base + offset);
        end
        AmodBitrev: return bitrev_add(addr, 32'(inc));
        default: return addr + 32'(inc);
      endcase
    endfunction

    // Region check of one byte address. Regions are whole lines, so the low bits of a base
    // count as zero and those of a limit as one, whatever was written.
    function automatic bit granted(logic [31:0] at, int unsigned kind);
      logic [31:0] line_low = 32'(vec_bytes - 1);
      foreach (regions[i]) begin
        bit grant;
        grant = (kind == 0) ? regions[i].read : (kind == 1) ? regions[i].write : regions[i].exec;
        if (regions[i].enable && grant && at >= (regions[i].base & ~line_low) &&
            at <= (regions[i].limit | line_low))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Region check of a bundle over every byte, and of a data access on its first and last
    // bytes taken modulo the memory size, as the ISA's load-store section says
    function automatic bit permitted(logic [31:0] addr, int unsigned bytes, int unsigned kind);
      if (kind != 2)
        return granted(addr % dmem_bytes, kind) && granted((addr + bytes - 1) % dmem_bytes, kind);
      for (int unsigned k = 0; k < bytes; k++) if (!granted(addr + k, kind)) return 1'b0;
      return 1'b1;
    endfunction

    // Control registers
    function automatic logic [31:0] read_cr(int unsigned crn);
      if (crn >= CrLoopBase && crn < CrLoopBase + 3 * LoopLevels) begin
        int unsigned l = (crn - CrLoopBase) / 3;
        case ((crn - CrLoopBase) % 3)
          0: return 32'(loops[l].start);
          1: return 32'(loops[l].end_pc);
          default: return loops[l].active ? 32'(loops[l].count) : 32'h0;
        endcase
      end
      case (crn)
        CrStatus: return {30'h0, irq_enable, sat};
        CrEpc: return epc;
        CrCause: return cause;
        CrImask: return imask;
        CrThreadId: return thread_id;
        CrGoldX1: return {1'b0, gold_x1};
        CrGoldX2: return {1'b0, gold_x2};
        CrCycle: begin
          unmodeled = 1'b1;
          return 32'h0;
        end
        default: begin
          if (crn >= CrDmaBase && crn < CrDmaBase + 64) unmodeled = 1'b1;
          return 32'h0;
        end
      endcase
    endfunction

    function automatic void write_cr(int unsigned crn, logic [31:0] value);
      if (crn >= CrLoopBase && crn < CrLoopBase + 3 * LoopLevels) begin
        int unsigned l = (crn - CrLoopBase) / 3;
        case ((crn - CrLoopBase) % 3)
          0: loops[l].start = value[15:0];
          1: loops[l].end_pc = value[15:0];
          default: begin
            loops[l].count  = value[15:0];
            loops[l].active = value[15:0] != 0;
          end
        endcase
        return;
      end
      case (crn)
        CrStatus: begin
          sat        = value[0];
          irq_enable = value[1];
        end
        CrEpc: epc = {16'h0, value[15:0]};
        CrCause: cause = {27'h0, value[4:0]};
        CrImask: imask = value;
        CrGoldX1: gold_x1 = value[30:0];
        CrGoldX2: gold_x2 = value[30:0];
        default: if (crn >= CrDmaBase && crn < CrDmaBase + 64) unmodeled = 1'b1;
      endcase
    endfunction

    // Memory image access, wrapping at the top
    function automatic vec_t mem_read(logic [31:0] addr, int unsigned bytes);
      vec_t data = '0;
      for (int unsigned k = 0; k < bytes; k++) begin
        int unsigned at = (addr + k) % dmem_bytes;
        data[8*k+:8] = mem[at];

        // Count loads of bytes that were neither loaded nor stored, when the caller says which
        if (mem_known.size() != 0 && !mem_known[at] && !mem_written[at]) begin
          if (unknown_reads == 0) first_unknown = at;
          unknown_reads++;
        end
      end
      return data;
    endfunction

    function automatic void mem_write(logic [31:0] addr, int unsigned bytes, vec_t data);
      for (int unsigned k = 0; k < bytes; k++) begin
        mem[(addr+k)%dmem_bytes]         = data[8*k+:8];
        mem_written[(addr+k)%dmem_bytes] = 1'b1;
      end
    endfunction

    function automatic void stop_fault(gj_fault_e cause_code, logic [15:0] at);
      state    = RunFaulted;
      fault    = cause_code;
      fault_pc = at;
    endfunction

    // Destination of one operation as kind and index, or -1 for none
    function automatic void dests(logic [31:0] w, output int kinds[$], output int idxs[$]);
      gj_insn_t op = gj_insn_t'(w);
      kinds.delete();
      idxs.delete();
      case (op.slot)
        SlotS0, SlotS1: begin
          if (op.opc inside {[SopCmpeq : SopCmpgti]}) begin
            kinds.push_back(KindPred);
            idxs.push_back(op.d);
          end else if (op.opc != SopNop) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.d);
          end
        end
        SlotC: begin
          if (op.opc inside {CopPand, CopPor, CopPxor, CopPandn, CopPnot}) begin
            kinds.push_back(KindPred);
            idxs.push_back(op.d);
          end else if (op.opc == CopMfcr) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.d);
          end else if (op.opc == CopBrl) begin
            kinds.push_back(KindScalar);
            idxs.push_back(31);
          end
        end
        SlotV0, SlotV1: begin
          if (op.opc == MacRd) begin
            kinds.push_back(KindVec);
            idxs.push_back(op.d);
          end else if (op.opc != MacNop) begin
            kinds.push_back(KindAcc);
            idxs.push_back(op.d);
          end
        end
        SlotV2: begin
          if (op.opc inside {ValRmax, ValRargmax, ValExt}) begin
            kinds.push_back(KindScalar);
            idxs.push_back(op.d);
          end else if (op.opc inside {ValGinit, ValGjmp}) begin
            kinds.push_back(KindGold);
            idxs.push_back(0);
          end else if (op.opc == ValGgen) begin
            kinds.push_back(KindVec);
            idxs.push_back(op.d);
            kinds.push_back(KindGold);
            idxs.push_back(0);
          end else if (op.opc != ValNop) begin
            kinds.push_back(KindVec);
            idxs.push_back(op.d);
          end
        end
        default: begin
          case (op.opc)
            MemLdv, MemLdvp: begin
              kinds.push_back(KindVec);
              idxs.push_back(op.d);
            end
            MemLdw, MemLdh, MemLdhu, MemLdb, MemLdbu, MemLdwp, MemLdhp, MemLdhup, MemLdbp, MemLdbup: begin
              kinds.push_back(KindScalar);
              idxs.push_back(op.d);
            end
            MemAmov, MemAaddi, MemAadd: begin
              kinds.push_back(KindAddr);
              idxs.push_back(op.d);
            end
            MemMmov: begin
              kinds.push_back(KindMod);
              idxs.push_back(op.d);
            end
            default: ;
          endcase
          if (op.opc inside {MemLdvp, MemStvp, [MemLdwp : MemStbp]}) begin
            kinds.push_back(KindAddr);
            idxs.push_back(op.a[2:0]);
          end
        end
      endcase
    endfunction

    // Defined operation with every register field in range
    function automatic bit legal_op(logic [31:0] w);
      gj_insn_t op = gj_insn_t'(w);
      case (op.slot)
        SlotS0, SlotS1: begin
          if (!(op.opc inside {[SopNop : SopMax], SopMul, SopMulh, [SopAddi : SopSrai], SopMovi, SopMovsh,
                               [SopCmpeq : SopCmple], [SopCmpeqi : SopCmpgti]}))
            return 1'b0;
          if (op.opc inside {[SopCmpeq : SopCmpgti]} && op.d >= NumPregs) return 1'b0;
          return 1'b1;
        end
        SlotC: begin
          if (op.opc > CopHalt) return 1'b0;
          if (op.opc inside {CopLoop, CopLoopi} && w[17:16] == 2'd3) return 1'b0;
          if (op.opc inside {CopPand, CopPor, CopPxor, CopPandn, CopPnot} &&
              (op.d >= NumPregs || op.a >= NumPregs))
            return 1'b0;
          if (op.opc inside {CopPand, CopPor, CopPxor, CopPandn} && op.b >= NumPregs) return 1'b0;
          return 1'b1;
        end
        SlotV0, SlotV1: begin
          if (!(op.opc inside {[MacNop : MacMsus], [MacCmul : MacCmulj], [MacRd : MacMov]}))
            return 1'b0;
          if (op.opc == MacRd) return op.d < NumVregs && op.a < NumAccs && w[7:0] <= 8'd39;
          if (op.opc == MacNop) return 1'b1;
          if (op.d >= NumAccs) return 1'b0;
          if (op.opc == MacClr) return 1'b1;
          if (op.a >= NumVregs) return 1'b0;
          if (op.opc inside {[MacMul : MacMsu], [MacCmul : MacCmulj]} && op.b >= NumVregs)
            return 1'b0;
          return 1'b1;
        end
        SlotV2: begin
          if (!(op.opc inside {[ValNop : ValSflip], [ValShuf : ValExt], [ValGgen : ValGjmp]}))
            return 1'b0;
          if (op.opc inside {ValGinit, ValGjmp, ValNop}) return 1'b1;
          if (op.opc inside {ValRmax, ValRargmax, ValExt}) return op.a < NumVregs;
          if (op.d >= NumVregs) return 1'b0;
          if (op.opc inside {ValGgen, ValSplat}) return 1'b1;
          if (op.a >= NumVregs) return 1'b0;
          if (op.opc inside {[ValAdd : ValMax], ValCmpgt, ValCmpeq, ValSflip, ValShuf} && op.b >= NumVregs)
            return 1'b0;
          return 1'b1;
        end
        default: begin
          if (!(op.opc inside {[MemNop : MemStvp], [MemLdw : MemAadd]})) return 1'b0;
          if (op.opc == MemNop) return 1'b1;
          if (op.opc inside {MemLdvp, MemStvp, [MemLdwp : MemStbp]} && op.c[1:0] == 2'd3)
            return 1'b0;
          if (op.opc inside {MemLdv, MemStv, MemLdvp, MemStvp} && op.d >= NumVregs) return 1'b0;
          if (op.opc inside {MemAmov, MemMmov, MemAaddi, MemAadd} && op.d >= NumAregs) return 1'b0;
          if (op.opc != MemAmov && op.opc != MemMmov && op.a >= NumAregs) return 1'b0;
          return 1'b1;
        end
      endcase
    endfunction

    // Execute one bundle at the current PC
    function automatic void step();
      logic        [31:0] ops          [       $];
      gj_write_t          writes       [       $];
      gj_access_t         accesses     [       $];
      bit                 slot_used    [NumSlots];
      int                 seen_kind    [       $];
      int                 seen_idx     [       $];
      logic        [15:0] next_pc;
      logic        [15:0] here;
      bit                 taken;
      logic        [15:0] target;
      bit                 halt;
      bit                 wait_op;
      bit                 loop_setup;
      int unsigned        loop_level;
      logic        [15:0] loop_count;
      logic        [15:0] loop_end;
      bit                 cr_write;
      int unsigned        cr_num;
      logic        [31:0] cr_value;
      bit                 new_sat;
      int unsigned        gold_steps;
      bit                 gold_init;
      logic        [30:0] gold_cinit;
      int unsigned        gold_ggen_vd;
      bit                 gold_ggen;
      bit                 illegal;
      gj_fault_e          mem_fault;

      if (state != RunActive) return;
      here = pc;

      // Fault the PC after a bundle that ended on the last word, as the front end does
      if (past_end && here == 16'h0) begin
        past_end = 1'b0;
        stop_fault(FaultFetch, here);
        return;
      end
      past_end = 1'b0;

      // Check the PC's execute permission ahead of the end of program memory
      if (!granted(32'(here), 2)) begin
        bundles++;
        stop_fault(FaultExec, here);
        return;
      end

      // Fetch up to the stop bit
      illegal = 1'b0;
      for (int unsigned k = 0; k < PacketOps + 1; k++) begin
        if (32'(here) + 4 * k >= 32'(PmemWords * 4)) begin
          stop_fault(FaultFetch, here);
          return;
        end
        if (k == PacketOps) begin
          illegal = 1'b1;
          break;
        end
        ops.push_back(pmem[here/4+k]);
        if (pmem[here/4+k][31]) break;
      end
      next_pc = here + 16'(4 * ops.size());
      bundles++;

      // Check the rest of the bundle's bytes
      if (!permitted(32'(here), 4 * ops.size(), 2)) begin
        stop_fault(FaultExec, here);
        return;
      end

      // Bundle rules
      foreach (slot_used[i]) slot_used[i] = 1'b0;
      foreach (ops[i]) begin
        gj_insn_t op = gj_insn_t'(ops[i]);
        int       kinds                   [$];
        int       idxs                    [$];
        if (slot_used[op.slot]) illegal = 1'b1;
        slot_used[op.slot] = 1'b1;
        if (!legal_op(ops[i])) illegal = 1'b1;
        dests(ops[i], kinds, idxs);
        foreach (kinds[j]) begin
          foreach (seen_kind[s])
          if (seen_kind[s] == kinds[j] && seen_idx[s] == idxs[j]) illegal = 1'b1;
          seen_kind.push_back(kinds[j]);
          seen_idx.push_back(idxs[j]);
        end
      end
      if (illegal) begin
        stop_fault(FaultIllegal, here);
        return;
      end

      // Execute every operation against the state before the bundle
      taken        = 1'b0;
      target       = '0;
      halt         = 1'b0;
      wait_op      = 1'b0;
      loop_setup   = 1'b0;
      loop_level   = 0;
      loop_count   = '0;
      loop_end     = '0;
      cr_write     = 1'b0;
      cr_num       = 0;
      cr_value     = '0;
      new_sat      = 1'b0;
      gold_steps   = 0;
      gold_init    = 1'b0;
      gold_cinit   = '0;
      gold_ggen    = 1'b0;
      gold_ggen_vd = 0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        foreach (ops[i]) begin
          gj_insn_t op = gj_insn_t'(ops[i]);
          if (op.slot != gj_slot_e'(s)) continue;
          if (!(p[op.gpred] ^ op.gneg)) continue;
          case (op.slot)
            SlotS0, SlotS1: exec_scalar(ops[i], writes);
            SlotC:
            exec_control(ops[i], here, next_pc, writes, taken, target, halt, wait_op, loop_setup,
                         loop_level, loop_count, loop_end, cr_write, cr_num, cr_value);
            SlotV0, SlotV1: exec_mac(ops[i], writes, new_sat);
            SlotV2:
            exec_valu(ops[i], writes, gold_steps, gold_init, gold_cinit, gold_ggen, gold_ggen_vd);
            default: exec_mem(ops[i], writes, accesses);
          endcase
        end
      end

      // Check memory faults before anything is written
      mem_fault = FaultNone;
      foreach (accesses[i]) begin
        if (mem_fault != FaultNone) break;
        if (accesses[i].vector ? accesses[i].addr[0] : (accesses[i].addr % accesses[i].bytes != 0))
          mem_fault = FaultMisalign;
        else if (!permitted(accesses[i].addr, accesses[i].bytes, accesses[i].store ? 1 : 0))
          mem_fault = FaultData;
      end
      if (mem_fault != FaultNone) begin
        stop_fault(mem_fault, here);
        return;
      end

      // Memory in encoded slot order, M0 before M1
      foreach (accesses[i]) begin
        if (accesses[i].store) begin
          mem_write(accesses[i].addr, accesses[i].bytes, accesses[i].data);
        end else begin
          vec_t data = mem_read(accesses[i].addr, accesses[i].bytes);
          if (!accesses[i].vector) begin
            case (accesses[i].bytes)
              1: data = accesses[i].sign ? {{504{data[7]}}, data[7:0]} : {504'h0, data[7:0]};
              2: data = accesses[i].sign ? {{496{data[15]}}, data[15:0]} : {496'h0, data[15:0]};
              default: data = {480'h0, data[31:0]};
            endcase
          end
          writes.push_back(reg_write(
                           accesses[i].vector ? KindVec : KindScalar, accesses[i].dest, data));
        end
      end

      // Gold state
      if (gold_init) begin
        gold_x1 = 31'd1;
        gold_x2 = gold_cinit;
        repeat (GoldNc) gold_step();
      end
      if (gold_ggen) begin
        vec_t out = '0;
        for (int unsigned k = 0; k < 64; k++) begin
          out[k] = gold_x1[0] ^ gold_x2[0];
          gold_step();
        end
        writes.push_back(reg_write(KindVec, gold_ggen_vd, out));
      end
      repeat (gold_steps) gold_step();
      if (gold_init || gold_ggen || gold_steps != 0)
        trace[KindGold][0].push_back({449'h0, gold_x2, 1'b0, gold_x1});

      // Register writes
      pc_trace.push_back(here);
      foreach (writes[i]) apply(writes[i]);
      if (new_sat) sat = 1'b1;
      if (cr_write) write_cr(cr_num, cr_value);

      // Next PC, loops and halts
      if (loop_setup) begin
        loops[loop_level].start = next_pc;
        loops[loop_level].end_pc = loop_end;
        loops[loop_level].count = loop_count;
        loops[loop_level].active = loop_count != 0;
        pc = (loop_count != 0) ? next_pc : loop_end;
      end else if (taken) begin
        pc = target;
      end else begin
        pc = next_pc;
        past_end = 32'(here) + 4 * ops.size() == 32'(PmemWords * 4);
        for (int l = LoopLevels - 1; l >= 0; l--) begin
          if (loops[l].active) begin
            if (next_pc == loops[l].end_pc) begin
              loops[l].count--;
              if (loops[l].count != 0) begin
                pc = loops[l].start;
                past_end = 1'b0;
              end else begin
                loops[l].active = 1'b0;
              end
            end
            break;
          end
        end
      end
      if (halt) state = RunHalted;
      else if (wait_op) state = RunWaiting;
    endfunction

    function automatic void apply(gj_write_t wr);
      case (wr.kind)
        KindScalar: r[wr.idx] = wr.value[31:0];
        KindPred: if (wr.idx != 0) p[wr.idx] = wr.value[0];
        KindAddr: a[wr.idx] = wr.value[31:0];
        KindMod: m[wr.idx] = wr.value[31:0];
        KindVec: v[wr.idx] = wr.value;
        KindAcc: for (int unsigned i = 0; i < lanes; i++) acc[wr.idx][i] = wr.row[i];
        default: ;
      endcase
      if (wr.kind == KindAcc || (wr.kind == KindPred && wr.idx == 0)) return;

      // Trace scalar, address and modifier writes at 32 bits and predicates at one bit
      case (wr.kind)
        KindVec:  trace[wr.kind][wr.idx].push_back(wr.value & lane_mask());
        KindPred: trace[wr.kind][wr.idx].push_back(vec_t'(wr.value[0]));
        KindGold: trace[wr.kind][wr.idx].push_back(wr.value);
        default:  trace[wr.kind][wr.idx].push_back(vec_t'(wr.value[31:0]));
      endcase
    endfunction

    function automatic vec_t lane_mask();
      vec_t mask = '0;
      for (int unsigned i = 0; i < 8 * vec_bytes; i++) mask[i] = 1'b1;
      return mask;
    endfunction

    function automatic void exec_scalar(logic [31:0] w, ref gj_write_t writes[$]);
      gj_insn_t           op = gj_insn_t'(w);
      logic        [31:0] ra = r[op.a];
      logic        [31:0] rb = r[op.b];
      logic        [31:0] imm8 = {{24{w[7]}}, w[7:0]};
      logic        [31:0] imm13 = {{19{w[12]}}, w[12:0]};
      logic        [31:0] res;
      logic signed [63:0] product;
      bit                 pred;
      bit                 is_cmp = 1'b0;
      case (gj_sop_e'(op.opc))
        SopNop: return;
        SopAdd: res = ra + rb;
        SopSub: res = ra - rb;
        SopAnd: res = ra & rb;
        SopOr: res = ra | rb;
        SopXor: res = ra ^ rb;
        SopShl: res = ra << rb[4:0];
        SopShr: res = ra >> rb[4:0];
        SopSra: res = $signed(ra) >>> rb[4:0];
        SopMin: res = ($signed(ra) < $signed(rb)) ? ra : rb;
        SopMax: res = ($signed(ra) > $signed(rb)) ? ra : rb;
        SopMul: res = ra * rb;
        SopMulh: begin
          product = $signed(ra) * $signed(rb);
          res = product[63:32];
        end
        SopAddi: res = ra + imm8;
        SopAndi: res = ra & imm8;
        SopOri: res = ra | imm8;
        SopXori: res = ra ^ imm8;
        SopShli: res = ra << imm8[4:0];
        SopShri: res = ra >> imm8[4:0];
        SopSrai: res = $signed(ra) >>> imm8[4:0];
        SopMovi: res = imm13;
        SopMovsh: res = (r[op.d] << 13) | {19'h0, w[12:0]};
        default: begin
          is_cmp = 1'b1;
          case (gj_sop_e'(op.opc))
            SopCmpeq:  pred = ra == rb;
            SopCmpne:  pred = ra != rb;
            SopCmplt:  pred = $signed(ra) < $signed(rb);
            SopCmpltu: pred = ra < rb;
            SopCmple:  pred = $signed(ra) <= $signed(rb);
            SopCmpeqi: pred = ra == imm8;
            SopCmpnei: pred = ra != imm8;
            SopCmplti: pred = $signed(ra) < $signed(imm8);
            default:   pred = $signed(ra) > $signed(imm8);
          endcase
        end
      endcase
      if (is_cmp) writes.push_back(reg_write(KindPred, op.d, vec_t'(pred)));
      else writes.push_back(reg_write(KindScalar, op.d, vec_t'(res)));
    endfunction

    function automatic void exec_control(
        logic [31:0] w, logic [15:0] here, logic [15:0] next_pc, ref gj_write_t writes[$],
        ref bit taken, ref logic [15:0] target, ref bit halt, ref bit wait_op, ref bit loop_setup,
        ref int unsigned loop_level, ref logic [15:0] loop_count, ref logic [15:0] loop_end,
        ref bit cr_write, ref int unsigned cr_num, ref logic [31:0] cr_value);
      gj_insn_t op = gj_insn_t'(w);
      logic [15:0] offset18 = 16'(4 * $signed(w[17:0]));
      case (gj_cop_e'(op.opc))
        CopBr: begin
          taken  = 1'b1;
          target = here + offset18;
        end
        CopBrl: begin
          taken  = 1'b1;
          target = here + offset18;
          writes.push_back(reg_write(KindScalar, 31, vec_t'(next_pc)));
        end
        CopJr: begin
          taken  = 1'b1;
          target = r[op.a][15:0];
        end
        CopLoop: begin
          loop_setup = 1'b1;
          loop_level = w[17:16];
          loop_count = r[w[15:11]][15:0];
          loop_end   = here + 16'(4 * w[10:0]);
        end
        CopLoopi: begin
          loop_setup = 1'b1;
          loop_level = w[17:16];
          loop_count = 16'(w[15:8]);
          loop_end   = here + 16'(4 * w[7:0]);
        end
        CopRti: begin
          taken    = 1'b1;
          target   = epc[15:0];
          cr_write = 1'b1;
          cr_num   = CrStatus;
          cr_value = {30'h0, 1'b1, sat};
        end
        CopPand: writes.push_back(reg_write(KindPred, op.d, vec_t'(p[op.a] & p[op.b])));
        CopPor: writes.push_back(reg_write(KindPred, op.d, vec_t'(p[op.a] | p[op.b])));
        CopPxor: writes.push_back(reg_write(KindPred, op.d, vec_t'(p[op.a] ^ p[op.b])));
        CopPandn: writes.push_back(reg_write(KindPred, op.d, vec_t'(p[op.a] & !p[op.b])));
        CopPnot: writes.push_back(reg_write(KindPred, op.d, vec_t'(!p[op.a])));
        CopMfcr: writes.push_back(reg_write(KindScalar, op.d, vec_t'(read_cr(w[7:0]))));
        CopMtcr: begin
          cr_write = 1'b1;
          cr_num   = w[7:0];
          cr_value = r[op.a];
        end
        CopSemtake: sem_taken.push_back(w[3:0]);
        CopWait: wait_op = 1'b1;
        CopHalt: halt = 1'b1;
        default: ;
      endcase
    endfunction

    function automatic void exec_mac(logic [31:0] w, ref gj_write_t writes[$], ref bit new_sat);
      gj_insn_t    op = gj_insn_t'(w);
      acc_t        result                                      [MaxLanes];
      vec_t        va = v[op.a[3:0]];
      vec_t        vb = v[op.b[3:0]];
      longint      scalar_b = longint'($signed(r[op.b][15:0]));
      int unsigned half_lo;
      if (op.opc == MacNop) return;
      if (op.opc == MacRd) begin
        vec_t out = '0;
        int unsigned shift = w[7:0];
        for (int unsigned i = 0; i < lanes; i++) begin
          longint value = sext40(acc[op.a[2:0]][i]);
          if (shift > 0) value = (value + (longint'(1) << (shift - 1))) >>> shift;
          if (value > 32767 || value < -32768) new_sat = 1'b1;
          out[16*i+:16] = sat16(value);
        end
        writes.push_back(reg_write(KindVec, op.d, out));
        return;
      end
      for (int unsigned i = 0; i < lanes; i++) result[i] = acc[op.d[2:0]][i];
      half_lo = op.c[0] * lanes / 2;
      for (int unsigned i = 0; i < lanes; i++) begin
        longint prod;
        longint old = sext40(acc[op.d[2:0]][i]);
        case (gj_macop_e'(op.opc))
          MacMul:  result[i] = acc_t'(longint'(lane(va, i)) * longint'(lane(vb, i)));
          MacMac:  result[i] = acc_t'(old + longint'(lane(va, i)) * longint'(lane(vb, i)));
          MacMsu:  result[i] = acc_t'(old - longint'(lane(va, i)) * longint'(lane(vb, i)));
          MacMuls: result[i] = acc_t'(longint'(lane(va, i)) * scalar_b);
          MacMacs: result[i] = acc_t'(old + longint'(lane(va, i)) * scalar_b);
          MacMsus: result[i] = acc_t'(old - longint'(lane(va, i)) * scalar_b);
          MacClr:  result[i] = '0;
          MacMov:  result[i] = acc_t'(longint'(lane(va, i)));
          default: begin
            if (i >= half_lo && i < half_lo + lanes / 2) begin
              int unsigned re = i & ~1;
              longint ar = lane(va, re);
              longint ai = lane(va, re + 1);
              longint br = lane(vb, re);
              longint bi = lane(vb, re + 1);
              bit conj = op.opc inside {MacCmacj, MacCmulj};
              if (i % 2 == 0) prod = conj ? ar * br + ai * bi : ar * br - ai * bi;
              else prod = conj ? ai * br - ar * bi : ar * bi + ai * br;
              case (gj_macop_e'(op.opc))
                MacCmul, MacCmulj: result[i] = acc_t'(prod);
                MacCmsu: result[i] = acc_t'(old - prod);
                default: result[i] = acc_t'(old + prod);
              endcase
            end
          end
        endcase
      end
      writes.push_back(acc_write(op.d[2:0], result));
    endfunction

    function automatic gj_write_t acc_write(int unsigned idx, acc_t row[MaxLanes]);
      gj_write_t wr;
      wr.kind  = KindAcc;
      wr.idx   = idx;
      wr.value = '0;
      wr.row   = row;
      return wr;
    endfunction

    function automatic gj_write_t reg_write(gj_kind_e kind, int unsigned idx, vec_t value);
      gj_write_t wr;
      wr.kind  = kind;
      wr.idx   = idx;
      wr.value = value;
      foreach (wr.row[i]) wr.row[i] = '0;
      return wr;
    endfunction

    function automatic void exec_valu(
        logic [31:0] w, ref gj_write_t writes[$], ref int unsigned gold_steps, ref bit gold_init,
        ref logic [30:0] gold_cinit, ref bit gold_ggen, ref int unsigned gold_ggen_vd);
      gj_insn_t           op = gj_insn_t'(w);
      vec_t               va = v[op.a[3:0]];
      vec_t               vb = v[op.b[3:0]];
      vec_t               out = '0;
      int                 imm8 = $signed(w[7:0]);
      int unsigned        amount = w[3:0];
      logic signed [15:0] x;
      logic signed [15:0] y;
      longint             best;
      int unsigned        best_lane;
      case (gj_valop_e'(op.opc))
        ValNop:  return;
        ValGinit: begin
          gold_init  = 1'b1;
          gold_cinit = r[op.a][30:0];
          return;
        end
        ValGjmp: begin
          gold_steps = r[op.a][19:0];
          return;
        end
        ValGgen: begin
          gold_ggen    = 1'b1;
          gold_ggen_vd = op.d;
          return;
        end
        ValRmax, ValRargmax: begin
          best      = lane(va, 0);
          best_lane = 0;
          for (int unsigned i = 1; i < lanes; i++) begin
            if (lane(va, i) > best) begin
              best      = lane(va, i);
              best_lane = i;
            end
          end
          writes.push_back(
              reg_write(KindScalar, op.d, vec_t'(op.opc == ValRmax ? 32'(best) : 32'(best_lane))));
          return;
        end
        ValExt: begin
          writes.push_back(reg_write(
                           KindScalar, op.d, vec_t'(32'(longint'(lane(va, imm8 & (lanes - 1)))))));
          return;
        end
        default: ;
      endcase
      for (int unsigned i = 0; i < lanes; i++) begin
        logic [15:0] res;
        x = lane(va, i);
        y = lane(vb, i);
        case (gj_valop_e'(op.opc))
          ValAdd: res = x + y;
          ValSub: res = x - y;
          ValAdds: res = sat16(longint'(x) + longint'(y));
          ValSubs: res = sat16(longint'(x) - longint'(y));
          ValAnd: res = x & y;
          ValOr: res = x | y;
          ValXor: res = x ^ y;
          ValMin: res = (x < y) ? x : y;
          ValMax: res = (x > y) ? x : y;
          ValShli: res = x << amount;
          ValSrai: res = x >>> amount;
          ValSrli: res = 16'(x) >> amount;
          ValCmpgt: res = (x > y) ? 16'hffff : 16'h0;
          ValCmpeq: res = (x == y) ? 16'hffff : 16'h0;
          ValSplat: res = r[op.a][15:0];
          ValSwap: res = lane(va, i ^ 1);
          ValConj: res = (i % 2 == 1) ? sat16(-longint'(x)) : x;
          ValSflip: res = vb[i] ? sat16(-longint'(x)) : x;
          ValShuf: res = lane(va, 32'(y) & (lanes - 1));
          ValRot: res = lane(va, (i + imm8) & (lanes - 1));
          default: res = '0;
        endcase
        out[16*i+:16] = res;
      end
      writes.push_back(reg_write(KindVec, op.d, out));
    endfunction

    function automatic void exec_mem(logic [31:0] w, ref gj_write_t writes[$],
                                     ref gj_access_t accesses[$]);
      gj_insn_t          op = gj_insn_t'(w);
      logic       [31:0] base = a[op.a[2:0]];
      logic       [31:0] imm8 = {{24{w[7]}}, w[7:0]};
      gj_access_t        acc;
      bit                post;
      acc.store  = 1'b0;
      acc.vector = 1'b0;
      acc.bytes  = 4;
      acc.sign   = 1'b0;
      acc.dest   = op.d;
      acc.data   = '0;
      post       = 1'b0;
      case (gj_memop_e'(op.opc))
        MemNop:         return;
        MemAmov: begin
          writes.push_back(reg_write(KindAddr, op.d, vec_t'(r[op.a])));
          return;
        end
        MemMmov: begin
          writes.push_back(reg_write(KindMod, op.d, vec_t'(r[op.a])));
          return;
        end
        MemAaddi: begin
          writes.push_back(reg_write(KindAddr, op.d, vec_t'(32'(base + imm8))));
          return;
        end
        MemAadd: begin
          writes.push_back(reg_write(KindAddr, op.d, vec_t'(32'(base + r[op.b]))));
          return;
        end
        MemLdv, MemStv: begin
          acc.vector = 1'b1;
          acc.bytes  = vec_bytes;
          acc.addr   = base + 2 * imm8;
        end
        MemLdvp, MemStvp: begin
          acc.vector = 1'b1;
          acc.bytes  = vec_bytes;
          acc.addr   = base;
          post       = 1'b1;
        end
        MemLdw, MemStw: acc.addr = base + 4 * imm8;
        MemLdh, MemLdhu, MemSth: begin
          acc.bytes = 2;
          acc.addr  = base + 2 * imm8;
        end
        MemLdb, MemLdbu, MemStb: begin
          acc.bytes = 1;
          acc.addr  = base + imm8;
        end
        MemLdwp, MemStwp: begin
          acc.addr = base;
          post     = 1'b1;
        end
        MemLdhp, MemLdhup, MemSthp: begin
          acc.bytes = 2;
          acc.addr  = base;
          post      = 1'b1;
        end
        default: begin
          acc.bytes = 1;
          acc.addr  = base;
          post      = 1'b1;
        end
      endcase
      acc.store = op.opc inside {MemStv, MemStvp, MemStw, MemSth, MemStb, MemStwp, MemSthp, MemStbp};
      acc.sign = op.opc inside {MemLdh, MemLdb, MemLdhp, MemLdbp};
      if (acc.store) acc.data = acc.vector ? v[op.d[3:0]] : vec_t'(r[op.d]);
      accesses.push_back(acc);
      if (post)
        writes.push_back(reg_write(
                         KindAddr, op.a[2:0], vec_t'(post_update(base, m[op.a[2:0]], op.c[1:0]))));
    endfunction

    // Run until the thread stops or the bundle limit is reached
    function automatic gj_run_e run(int unsigned max_bundles);
      while (state == RunActive && bundles < max_bundles) step();
      if (state == RunActive) state = RunLimit;
      return state;
    endfunction

  endclass

endpackage
