// Address stage of one M slot

module gj_agu_addr
  import gj_pkg::*;
#(
    parameter gj_cfg_t     Cfg     = GjLargeCfg,
    parameter int unsigned Sources = 3,
    localparam int unsigned RevBits = 18
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          valid_i,
    input  logic       [  ThreadBits-1:0]                 thread_i,
    input  gj_slot_e                                      enc_slot_i,
    input  logic       [             5:0]                 opc_i,
    input  logic       [             4:0]                 d_i,
    input  logic       [             2:0]                 a_i,
    input  logic       [             7:0]                 imm_i,
    input  logic       [      PcBits-1:0]                 pc_i,
    input  logic       [             5:0]                 rd_opc_i,
    input  logic       [             7:0]                 rd_imm_i,
    input  logic                                          guard_i,
    input  logic       [            31:0]                 areg_i,
    input  logic       [     Sources-1:0][          31:0] a_source_i,
    input  logic       [     Sources-1:0]                 a_pick_i,
    input  logic       [            31:0]                 mreg_i,
    input  logic       [     Sources-1:0][          31:0] m_source_i,
    input  logic       [     Sources-1:0]                 m_pick_i,
    input  logic       [     Sources-1:0][   RevBits-1:0] m_window_i,
    input  logic       [            31:0]                 sa_i,
    input  logic       [            31:0]                 sb_i,
    input  logic       [Cfg.vec_bits-1:0]                 va_i,
    input  logic       [ Cfg.threads-1:0]                 kill_i,
    input  gj_region_t [ Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output logic       [             4:0]                 awb_idx_o,
    output gj_swb_t                                       awb_o,
    output logic       [     RevBits-1:0]                 awb_window_o,
    output gj_mreq_t                                      mreq_o,
    output gj_mfault_t                                    mfault_o,
    output logic       [Cfg.vec_bits-1:0]                 mreq_data_o
);

  localparam int unsigned OffsetBits = RevBits + 2;
  localparam logic [4:0] ModifierBase = 5'd8;

  logic      [MaxThreads-1:0] kill;
  logic                       go;
  gj_memop_e                  opcode;
  gj_amode_e                  mode;

  assign kill   = MaxThreads'(kill_i);
  assign go     = valid_i && !kill[thread_i];
  assign opcode = gj_memop_e'(opc_i);
  assign mode   = gj_amode_e'(imm_i[1:0]);

  // Classify an operation
  typedef struct packed {
    logic       is_mem;
    logic       is_post;
    logic       store;
    logic       vector;
    logic [1:0] size;
    logic       sign;
    logic [1:0] scale;
  } access_t;

  function automatic access_t classify(gj_memop_e op);
    access_t access;
    access = '{
        is_mem: 1'b1,
        is_post: 1'b0,
        store: 1'b0,
        vector: 1'b0,
        size: 2'd2,
        sign: 1'b0,
        scale: 2'd0
    };
    unique case (op)
      MemLdv, MemStv, MemLdvp, MemStvp: begin
        access.vector = 1'b1;
        access.size   = 2'd1;
        access.scale  = 2'd1;
      end
      MemLdw, MemStw, MemLdwp, MemStwp: access.scale = 2'd2;
      MemLdh, MemSth, MemLdhp, MemSthp: begin
        access.size  = 2'd1;
        access.sign  = 1'b1;
        access.scale = 2'd1;
      end
      MemLdhu, MemLdhup: begin
        access.size  = 2'd1;
        access.scale = 2'd1;
      end
      MemLdb, MemStb, MemLdbp, MemStbp: begin
        access.size = 2'd0;
        access.sign = 1'b1;
      end
      MemLdbu, MemLdbup: access.size = 2'd0;
      default: access.is_mem = 1'b0;
    endcase
    unique case (op)
      MemStv, MemStvp, MemStw, MemSth, MemStb, MemStwp, MemSthp, MemStbp: access.store = 1'b1;
      default: ;
    endcase
    unique case (op)
      MemLdvp, MemStvp, MemLdwp, MemLdhp, MemLdhup, MemLdbp, MemLdbup, MemStwp, MemSthp, MemStbp:
      access.is_post = 1'b1;
      default: ;
    endcase
    access.sign = access.sign && !access.store;
    return access;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The scale is applied in RD, and there only the offsets are formed
  access_t       access;
  access_t       rd_access;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          is_mem;
  logic          is_post;
  logic          store;
  logic          vector;
  logic    [1:0] size;
  logic          sign;

  assign access  = classify(opcode);
  assign is_mem  = access.is_mem;
  assign is_post = access.is_post;
  assign store   = access.store;
  assign vector  = access.vector;
  assign size    = access.size;
  assign sign    = access.sign;

  // Form the offsets of the first and last byte in RD
  localparam int unsigned AddrBits = $clog2(Cfg.dmem_bytes);
  localparam int unsigned VecBytes = Cfg.vec_bits / 8;

  logic [        31:0] rd_offset;
  logic [AddrBits-1:0] rd_span;
  logic [        31:0] offset_q;
  logic [AddrBits-1:0] last_offset_q;

  assign rd_access = classify(gj_memop_e'(rd_opc_i));
  assign rd_offset = rd_access.is_post ? 32'd0 : {{24{rd_imm_i[7]}}, rd_imm_i} << rd_access.scale;

  always_comb begin
    if (rd_access.vector) begin
      rd_span = AddrBits'(VecBytes - 1);
    end else begin
      unique case (rd_access.size)
        2'd0: rd_span = AddrBits'(0);
        2'd1: rd_span = AddrBits'(1);
        default: rd_span = AddrBits'(3);
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    offset_q      <= rd_offset;
    last_offset_q <= rd_offset[AddrBits-1:0] + rd_span;
  end

  // Effective address
  // The sum is formed from every source of the address register, the register read and each
  // bypassed write, and the registered pick chooses among the sums. The bypass select then runs
  // beside the carry trees instead of ahead of them.
  logic [Sources-1:0][31:0] address_sum;
  logic [       31:0]       address;

  /* verilator lint_off PINCONNECTEMPTY */
  // The sums have no carry out
  for (genvar c = 0; c < Sources; c++) begin : g_source
    gj_prefix_add #(
        .Width(32)
    ) u_address_add (
        .a_i    (a_source_i[c]),
        .b_i    (offset_q),
        .carry_i(1'b0),
        .sum_o  (address_sum[c]),
        .carry_o()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    address = '0;
    for (int c = 0; c < Sources; c++) begin
      if (a_pick_i[c]) address = address | address_sum[c];
    end
  end

  // Post-update candidates
  // Every pair of an address source and a modifier source gets its own linear, circular and
  // bit-reversed result, and the registered picks choose one pair at the end, so a bypassed
  // write-back enters the adders straight from its register. A write port carries one register,
  // so it never supplies both the address and the modifier.
  logic [Sources-1:0][Sources-1:0][31:0] post_sum;
  logic [Sources-1:0][Sources-1:0]       pair_pick;
  logic [       31:0]                    post_next;

  for (genvar c = 0; c < Sources; c++) begin : g_base
    for (genvar k = 0; k < Sources; k++) begin : g_modifier
      if (c == k && c > 0) begin : g_none
        assign post_sum[c][k]  = '0;
        assign pair_pick[c][k] = 1'b0;
      end else begin : g_pair
        logic [31:0] linear;
        logic [31:0] circular;
        logic [31:0] bitrev;

        /* verilator lint_off PINCONNECTEMPTY */
        // The step has no carry out
        gj_prefix_add #(
            .Width(32)
        ) u_linear_add (
            .a_i    (a_source_i[c]),
            .b_i    ({{16{m_source_i[k][15]}}, m_source_i[k][15:0]}),
            .carry_i(1'b0),
            .sum_o  (linear),
            .carry_o()
        );
        /* verilator lint_on PINCONNECTEMPTY */

        // The window comes registered with the modifier
        gj_agu_step #(
            .RevBits(RevBits)
        ) u_step (
            .base_i    (a_source_i[c]),
            .modifier_i(m_source_i[k]),
            .window_i  (m_window_i[k]),
            .circular_o(circular),
            .bitrev_o  (bitrev)
        );

        always_comb begin
          unique case (mode)
            AmodCircular: post_sum[c][k] = circular;
            AmodBitrev: post_sum[c][k] = bitrev;
            default: post_sum[c][k] = linear;
          endcase
        end

        assign pair_pick[c][k] = a_pick_i[c] && m_pick_i[k];
      end
    end
  end

  always_comb begin
    post_next = '0;
    for (int c = 0; c < Sources; c++) begin
      for (int k = 0; k < Sources; k++) begin
        if (pair_pick[c][k]) post_next = post_next | post_sum[c][k];
      end
    end
  end

  // Add Rb for AADD, which arrives late from the scalar unit's bypass
  logic [31:0] register_sum;

  /* verilator lint_off PINCONNECTEMPTY */
  // The address has no carry out
  gj_prefix_add #(
      .Width(32)
  ) u_register_add (
      .a_i    (areg_i),
      .b_i    (sb_i),
      .carry_i(1'b0),
      .sum_o  (register_sum),
      .carry_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register write of this slot
  logic        writes;
  logic [ 4:0] write_idx;
  logic [31:0] write_data;

  // AADDI takes the address sum, because RD forms the offset of a non-memory operation as
  // its sign-extended immediate
  always_comb begin
    writes     = 1'b1;
    write_idx  = {2'b00, d_i[2:0]};
    write_data = address;
    if (is_post) begin
      write_idx  = {2'b00, a_i};
      write_data = post_next;
    end else begin
      unique case (opcode)
        MemAmov:  write_data = sa_i;
        MemMmov: begin
          write_idx  = ModifierBase | {2'b00, d_i[2:0]};
          write_data = sa_i;
        end
        MemAaddi: write_data = address;
        MemAadd:  write_data = register_sum;
        default:  writes = 1'b0;
      endcase
    end
  end

  // Hold the write through EX2
  logic                  awb_valid_q;
  logic [ThreadBits-1:0] awb_thread_q;
  logic [           4:0] awb_idx_q;
  logic [          31:0] awb_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awb_valid_q <= 1'b0;
    end else begin
      awb_valid_q <= go && guard_i && writes;
    end
  end

  always_ff @(posedge clk_i) begin
    awb_thread_q <= thread_i;
    awb_idx_q    <= write_idx;
    awb_data_q   <= write_data;
  end

  assign awb_o = '{valid: awb_valid_q, thread: awb_thread_q, idx: awb_idx_q, data: awb_data_q};
  assign awb_idx_o = write_idx;

  // Form the window of an MMOV from the scalar operand beside the write, for a reader in the
  // next cycle. Only MMOV writes a modifier, so no other write needs one.
  logic [RevBits-1:0] move_window;
  logic [RevBits-1:0] awb_window_q;

  gj_agu_window #(
      .RevBits(RevBits)
  ) u_move_window (
      .length_i(sa_i[31:16]),
      .window_o(move_window)
  );

  always_ff @(posedge clk_i) begin
    awb_window_q <= move_window;
  end

  assign awb_window_o = awb_window_q;

  // Register the memory request into EX2
  logic     mreq_valid_q;
  gj_mreq_t mreq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_valid_q <= 1'b0;
    end else begin
      mreq_valid_q <= go && is_mem;
    end
  end

  always_ff @(posedge clk_i) begin
    mreq_q <= '{
        valid: 1'b0,
        exec: guard_i,
        thread: thread_i,
        enc_m1: enc_slot_i == SlotM1,
        store: store,
        vector: vector,
        size: size,
        sign: sign,
        addr: address,
        dest: d_i,
        pc: pc_i
    };
  end

  always_ff @(posedge clk_i) begin
    if (go && store) begin
      mreq_data_o <= vector ? va_i : Cfg.vec_bits'(sb_i);
    end
  end

  always_comb begin
    mreq_o       = mreq_q;
    mreq_o.valid = mreq_valid_q;
  end

  // Check protection in EX1 so that the fault leaves a register in EX2
  logic      fault;
  gj_fault_e cause;
  logic      fault_q;
  gj_fault_e cause_q;

  gj_agu_prot #(
      .Cfg(Cfg)
  ) u_prot (
      .thread_i      (thread_i),
      .store_i       (store),
      .vector_i      (vector),
      .size_i        (size),
      .base_i        (areg_i[AddrBits-1:0]),
      .first_offset_i(offset_q[AddrBits-1:0]),
      .last_offset_i (last_offset_q),
      .regions_i     (regions_i),
      .fault_o       (fault),
      .cause_o       (cause)
  );

  always_ff @(posedge clk_i) begin
    fault_q <= fault;
    cause_q <= cause;
  end

  always_comb begin
    mfault_o        = '0;
    mfault_o.thread = mreq_q.thread;
    if (mreq_valid_q && mreq_q.exec && fault_q) begin
      mfault_o.valid = 1'b1;
      mfault_o.cause = cause_q;
    end
  end

`ifndef SYNTHESIS
  // The check gives the fault of a plain range check on the address as formed
  gj_region_t [NumRegions-1:0] plain_regions;
  logic       [  AddrBits-1:0] plain_first;
  logic       [  AddrBits-1:0] plain_last;
  logic                        plain_first_ok;
  logic                        plain_last_ok;
  logic                        plain_misaligned;
  logic                        plain_fault;
  gj_fault_e                   plain_cause;

  always_comb begin
    plain_regions = regions_i[thread_i];
    plain_first = address[AddrBits-1:0];
    plain_last     = plain_first + (vector ? AddrBits'(VecBytes - 1) : (size == 2'd0) ? AddrBits'(0)
                                    : (size == 2'd1) ? AddrBits'(1) : AddrBits'(3));
    plain_misaligned = (vector || size == 2'd1) ? plain_first[0]
                     : (size == 2'd0) ? 1'b0 : |plain_first[1:0];
    plain_first_ok = 1'b0;
    plain_last_ok = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (plain_regions[r].enable && (store ? plain_regions[r].write : plain_regions[r].read)) begin
        if (32'(plain_first) >= plain_regions[r].base && 32'(plain_first) <= plain_regions[r].limit)
          plain_first_ok = 1'b1;
        if (32'(plain_last) >= plain_regions[r].base && 32'(plain_last) <= plain_regions[r].limit)
          plain_last_ok = 1'b1;
      end
    end
    plain_fault = plain_misaligned || !(plain_first_ok && plain_last_ok);
    plain_cause = plain_misaligned ? FaultMisalign : plain_fault ? FaultData : FaultNone;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && is_mem |->
                   fault == plain_fault && cause == plain_cause);

  // The picked sums equal the sums of the selected register
  logic [31:0] imm8;

  assign imm8 = {{24{imm_i[7]}}, imm_i};

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(a_pick_i) && $onehot(m_pick_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> m_source_i[$clog2(
      m_pick_i
  )] == mreg_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> a_source_i[$clog2(
      a_pick_i
  )] == areg_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> address == areg_i + offset_q);

  // The picked post-update equals the step formed from the selected registers
  logic [31:0] plain_step;
  logic [RevBits-1:0] plain_length;
  logic [RevBits-1:0] plain_window;
  logic [OffsetBits-1:0] plain_offset;
  logic [OffsetBits-1:0] plain_above;
  logic [RevBits-1:0] plain_below;
  logic [RevBits-1:0] plain_wrapped;
  logic [RevBits-1:0] plain_reversed;
  logic [31:0] plain_post;

  always_comb begin
    plain_step   = {{16{mreg_i[15]}}, mreg_i[15:0]};
    plain_length = {mreg_i[31:16], 2'b00};
    plain_window = plain_length - RevBits'(1);
    for (int shift = 1; shift < RevBits; shift = shift * 2) begin
      plain_window = plain_window | (plain_window >> shift);
    end
    plain_offset = OffsetBits'(areg_i[RevBits-1:0] & plain_window) + OffsetBits'(plain_step);
    plain_above = plain_offset - OffsetBits'(plain_length);
    plain_below = plain_offset[RevBits-1:0] + plain_length;
    plain_wrapped = plain_offset[OffsetBits-1] ? plain_below
                  : !plain_above[OffsetBits-1] ? plain_above[RevBits-1:0]
                  : plain_offset[RevBits-1:0];
    plain_reversed = '0;
    for (int i = 0; i < RevBits; i++) begin
      plain_reversed = plain_reversed + (RevBits'(areg_i[i] + plain_step[i]) << (RevBits - 1 - i));
    end
    plain_reversed = {<<{plain_reversed}};
    unique case (mode)
      AmodCircular:
      plain_post = {areg_i[31:RevBits], (areg_i[RevBits-1:0] & ~plain_window) |
                    (plain_wrapped & plain_window)};
      AmodBitrev: plain_post = {areg_i[31:RevBits], plain_reversed};
      default: plain_post = areg_i + plain_step;
    endcase
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> m_window_i[$clog2(
      m_pick_i
  )] == plain_window);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && is_post |->
                   post_next == plain_post);
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> $onehot(pair_pick));

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && opcode == MemAaddi |->
                   address == areg_i + imm8);

  assert property (@(posedge clk_i) disable iff (!rst_ni) mreq_o.valid |-> mreq_o.size != 2'd3);
  assert property (@(posedge clk_i) disable iff (!rst_ni) awb_valid_q |-> awb_idx_q < 5'd16);
`endif

endmodule
