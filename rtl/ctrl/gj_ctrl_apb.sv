// Control unit APB register file

module gj_ctrl_apb
  import gj_pkg::*;
  import gj_ctrl_pkg::*;
#(
    parameter gj_cfg_t Cfg       = GjLargeCfg,
    parameter type     apb_req_t = gj_apb_req_t,
    parameter type     apb_rsp_t = gj_apb_rsp_t
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    // The protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                                                         apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                                                         apb_rsp_o,
    output gj_regbus_req_t                                                   dma_reg_req_o,
    input  gj_regbus_rsp_t                                                   dma_reg_rsp_i,
    output logic                                                             access_o,
    output logic                                                             is_write_o,
    output logic                                                             partial_write_o,
    output logic                                                             write_o,
    output logic           [           15:0]                                 address_o,
    output logic           [            9:0]                                 offset_o,
    output logic                                                             thread_hit_o,
    output logic           [ ThreadBits-1:0]                                 thread_sel_o,
    output logic           [           31:0]                                 wdata_o,
    output logic           [Cfg.threads-1:0][        PcBits-1:0]             start_pc_o,
    output logic           [Cfg.threads-1:0][        PcBits-1:0]             vector_base_o,
    output logic           [Cfg.threads-1:0][               7:0]             share_o,
    output logic           [Cfg.threads-1:0][               7:0]             wait_bound_o,
    output gj_region_t     [Cfg.threads-1:0][    NumRegions-1:0]             regions_o,
    output logic           [Cfg.threads-1:0][NumBreakpoints-1:0]             bp_enable_o,
    output logic           [Cfg.threads-1:0][NumBreakpoints-1:0][PcBits-1:0] bp_pc_o,
    input  logic           [Cfg.threads-1:0][               1:0]             state_i,
    input  logic           [Cfg.threads-1:0][               2:0]             halt_reason_i,
    input  gj_fault_e      [Cfg.threads-1:0]                                 fault_cause_i,
    input  logic           [Cfg.threads-1:0][        PcBits-1:0]             fault_pc_i,
    input  logic           [Cfg.threads-1:0][        PcBits-1:0]             pc_i,
    input  logic           [Cfg.threads-1:0]                                 ie_i,
    input  logic           [Cfg.threads-1:0][       NumIrqs-1:0]             imask_i,
    input  logic           [Cfg.threads-1:0][       NumIrqs-1:0]             pending_i,
    input  logic           [Cfg.threads-1:0][              31:0]             event_cause_i,
    input  logic           [Cfg.threads-1:0][              31:0]             event_enable_i,
    input  logic           [Cfg.threads-1:0][              15:0]             sys_cause_i,
    input  logic           [Cfg.threads-1:0][              15:0]             sys_enable_i,
    input  logic           [Cfg.threads-1:0][              31:0]             perf_bundles_i,
    input  logic           [Cfg.threads-1:0][              31:0]             perf_ops_i,
    input  logic           [Cfg.threads-1:0][              31:0]             perf_sb_stall_i,
    input  logic           [Cfg.threads-1:0][              31:0]             perf_credit_stall_i,
    input  logic           [           63:0]                                 cycle_i,
    input  logic           [           31:0]                                 dma_beats_i,
    input  logic           [           31:0]                                 issue_stall_i,
    input  gj_lsu_perf_t                                                     lsu_perf_i,
    input  logic           [Cfg.threads-1:0][               2:0]             dbg_class_i,
    input  logic           [Cfg.threads-1:0][               4:0]             dbg_index_i,
    input  logic           [Cfg.threads-1:0][               5:0]             dbg_word_i,
    input  logic           [Cfg.threads-1:0][              31:0]             dbg_data_i,
    input  logic           [Cfg.threads-1:0]                                 dbg_done_i,
    input  logic                                                             dbg_busy_i,
    input  logic                                                             dbg_refused_i,
    input  logic                                                             pc_refused_i,
    input  logic                                                             sem_hit_i,
    input  logic                                                             sem_rdata_i,
    input  logic           [    NumSems-1:0]                                 sem_flags_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned IndexBits = (Cfg.threads > 1) ? $clog2(Cfg.threads) : 1;

  // Regions are kept in whole lines, so the low bits of a base read as zero and of a limit as one
  localparam logic [31:0] LineMask = 32'(vec_bytes(Cfg) - 1);

  localparam logic [7:0] ShareReset = 8'd0;
  localparam logic [7:0] WaitBoundReset = 8'd16;

  // APB access, answered one cycle after the access phase starts
  logic        setup;
  logic        setup_q;
  logic [15:0] setup_addr_q;
  logic        setup_write_q;
  logic [31:0] setup_wdata_q;
  logic [ 3:0] setup_strb_q;
  logic        access;
  logic        respond_q;
  logic [31:0] prdata_q;
  logic        pslverr_q;
  logic        write;
  logic [15:0] address;
  logic [31:0] read_data;
  logic        decode_error;

  // Registers are written whole, so a partial write is refused
  logic        partial_write;

  // Decode the access from the request taken in the setup phase. APB holds the
  // request stable and always follows a setup phase with the access phase, so
  // no late bus input reaches the register writes. A transfer whose setup phase
  // met the reset is taken in its first access cycle and answered a cycle later.
  assign setup = apb_req_i.psel && !setup_q && !respond_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q       <= 1'b0;
      setup_addr_q  <= '0;
      setup_write_q <= 1'b0;
      setup_wdata_q <= '0;
      setup_strb_q  <= '0;
    end else begin
      setup_q <= setup;
      if (setup) begin
        setup_addr_q  <= 16'(apb_req_i.paddr);
        setup_write_q <= apb_req_i.pwrite;
        setup_wdata_q <= apb_req_i.pwdata;
        setup_strb_q  <= apb_req_i.pstrb;
      end
    end
  end

  assign access        = setup_q;
  assign partial_write = setup_write_q && setup_strb_q != 4'hf;
  assign write         = access && setup_write_q && !partial_write;
  assign address       = {setup_addr_q[15:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      respond_q <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      respond_q <= access;
      if (access) begin
        prdata_q  <= setup_write_q ? '0 : read_data;
        pslverr_q <= decode_error || partial_write || dbg_refused_i || pc_refused_i;
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = respond_q;
    apb_rsp_o.prdata  = respond_q ? prdata_q : '0;
    apb_rsp_o.pslverr = respond_q && pslverr_q;
  end

  // Decode the thread block
  logic                  thread_hit;
  logic [ThreadBits-1:0] thread_sel;
  logic [ IndexBits-1:0] sel_index;
  logic [           9:0] offset;
  logic                  dma_hit;

  assign thread_hit = address >= AddrThreadBase
                   && address < AddrThreadBase + 16'(ThreadStride * Threads);
  assign thread_sel = ThreadBits'((address - AddrThreadBase) >> $clog2(ThreadStride));
  assign sel_index = IndexBits'(thread_sel);
  assign offset = address[9:0];
  assign dma_hit = address[15:12] == AddrDmaBase[15:12];

  // Drive the decoded access
  assign access_o = access;
  assign is_write_o = setup_write_q;
  assign partial_write_o = partial_write;
  assign write_o = write;
  assign address_o = address;
  assign offset_o = offset;
  assign thread_hit_o = thread_hit;
  assign thread_sel_o = thread_sel;
  assign wdata_o = setup_wdata_q;

  // DMA window on the register bus
  assign dma_reg_req_o = '{
          valid: access && dma_hit && !partial_write,
          write: setup_write_q,
          addr: setup_addr_q[11:0],
          wdata: setup_wdata_q
      };

  // Writable registers of each thread
  logic       [Threads-1:0][        PcBits-1:0]             start_pc_q;
  logic       [Threads-1:0][        PcBits-1:0]             vector_base_q;
  logic       [Threads-1:0][               7:0]             share_q;
  logic       [Threads-1:0][               7:0]             wait_bound_q;
  gj_region_t [Threads-1:0][    NumRegions-1:0]             regions_q;
  logic       [Threads-1:0][NumBreakpoints-1:0]             bp_enable_q;
  logic       [Threads-1:0][NumBreakpoints-1:0][PcBits-1:0] bp_pc_q;

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    logic thread_write;

    assign thread_write = write && thread_hit && thread_sel == ThreadBits'(t);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_pc_q[t]    <= '0;
        vector_base_q[t] <= '0;
        share_q[t]       <= ShareReset;
        wait_bound_q[t]  <= WaitBoundReset;
        bp_enable_q[t]   <= '0;
        bp_pc_q[t]       <= '0;
      end else if (thread_write) begin
        unique case (offset)
          OffStartPc:    start_pc_q[t] <= setup_wdata_q[PcBits-1:0];
          OffVectorBase: vector_base_q[t] <= setup_wdata_q[PcBits-1:0];
          OffShare:      share_q[t] <= setup_wdata_q[7:0];
          OffWaitBound:  wait_bound_q[t] <= setup_wdata_q[7:0];
          default:       ;
        endcase
        for (int b = 0; b < NumBreakpoints; b++) begin
          if (offset == OffBreakBase + 10'(8 * b)) begin
            bp_pc_q[t][b] <= setup_wdata_q[PcBits-1:0];
          end
          if (offset == OffBreakBase + 10'(8 * b + 4)) begin
            bp_enable_q[t][b] <= setup_wdata_q[0];
          end
        end
      end
    end

    // Protection regions, region 0 open out of reset and the others covering line 0, disabled
    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          regions_q[t][r] <= '{
              enable: r == 0,
              read: r == 0,
              write: r == 0,
              exec: r == 0,
              base: 32'h0,
              limit: (r == 0) ? 32'hffff_ffff : LineMask
          };
        end else if (thread_write) begin
          if (offset == OffRegionBase + 10'(16 * r)) begin
            regions_q[t][r].base <= setup_wdata_q & ~LineMask;
          end
          if (offset == OffRegionBase + 10'(16 * r + 4)) begin
            regions_q[t][r].limit <= setup_wdata_q | LineMask;
          end
          if (offset == OffRegionBase + 10'(16 * r + 8)) begin
            regions_q[t][r].enable <= setup_wdata_q[0];
            regions_q[t][r].read   <= setup_wdata_q[1];
            regions_q[t][r].write  <= setup_wdata_q[2];
            regions_q[t][r].exec   <= setup_wdata_q[3];
          end
        end
      end
    end
  end

  assign start_pc_o    = start_pc_q;
  assign vector_base_o = vector_base_q;
  assign share_o       = share_q;
  assign wait_bound_o  = wait_bound_q;
  assign regions_o     = regions_q;
  assign bp_enable_o   = bp_enable_q;
  assign bp_pc_o       = bp_pc_q;

  // Register reads
  always_comb begin
    read_data    = '0;
    decode_error = 1'b0;
    if (dma_hit) begin
      read_data    = dma_reg_rsp_i.rdata;
      decode_error = dma_reg_rsp_i.error;
    end else if (sem_hit_i) begin
      read_data = 32'(sem_rdata_i);
    end else if (thread_hit) begin
      decode_error = 1'b0;
      unique case (offset)
        OffStartPc: read_data = 32'(start_pc_q[sel_index]);
        OffRunCtrl: read_data = '0;
        OffStatus:
        read_data = {
          21'b0,
          halt_reason_i[sel_index],
          1'b0,
          fault_cause_i[sel_index],
          ie_i[sel_index],
          1'b0,
          state_i[sel_index]
        };
        OffFaultPc: read_data = 32'(fault_pc_i[sel_index]);
        OffPc: read_data = 32'(pc_i[sel_index]);
        OffIrqEnable: read_data = imask_i[sel_index];
        OffIrqPending: read_data = pending_i[sel_index];
        OffVectorBase: read_data = 32'(vector_base_q[sel_index]);
        OffEventCause: read_data = event_cause_i[sel_index];
        OffEventEnable: read_data = event_enable_i[sel_index];
        OffSysCause: read_data = 32'(sys_cause_i[sel_index]);
        OffSysEnable: read_data = 32'(sys_enable_i[sel_index]);
        OffShare: read_data = 32'(share_q[sel_index]);
        OffWaitBound: read_data = 32'(wait_bound_q[sel_index]);
        OffPerfBundles: read_data = perf_bundles_i[sel_index];
        OffPerfOps: read_data = perf_ops_i[sel_index];
        OffPerfSbStall: read_data = perf_sb_stall_i[sel_index];
        OffPerfCreditStall: read_data = perf_credit_stall_i[sel_index];
        OffDbgAddr:
        read_data = {
          10'b0, dbg_word_i[sel_index], 5'b0, dbg_class_i[sel_index], 3'b0, dbg_index_i[sel_index]
        };
        OffDbgData: read_data = dbg_data_i[sel_index];
        OffDbgCtrl: read_data = {28'b0, dbg_busy_i, dbg_done_i[sel_index], 2'b00};
        default: begin
          decode_error = 1'b1;
          for (int r = 0; r < NumRegions; r++) begin
            if (offset == OffRegionBase + 10'(16 * r)) begin
              read_data    = regions_q[sel_index][r].base;
              decode_error = 1'b0;
            end
            if (offset == OffRegionBase + 10'(16 * r + 4)) begin
              read_data    = regions_q[sel_index][r].limit;
              decode_error = 1'b0;
            end
            if (offset == OffRegionBase + 10'(16 * r + 8)) begin
              read_data = {
                28'b0,
                regions_q[sel_index][r].exec,
                regions_q[sel_index][r].write,
                regions_q[sel_index][r].read,
                regions_q[sel_index][r].enable
              };
              decode_error = 1'b0;
            end
          end
          for (int b = 0; b < NumBreakpoints; b++) begin
            if (offset == OffBreakBase + 10'(8 * b)) begin
              read_data    = 32'(bp_pc_q[sel_index][b]);
              decode_error = 1'b0;
            end
            if (offset == OffBreakBase + 10'(8 * b + 4)) begin
              read_data    = 32'(bp_enable_q[sel_index][b]);
              decode_error = 1'b0;
            end
          end
        end
      endcase
    end else begin
      unique case (address)
        AddrId:         read_data = {8'h47, 8'h4a, 8'(Cfg.vec_bits / 64), 8'(Threads)};
        AddrSemFlags:   read_data = 32'(sem_flags_i);
        AddrPerfCtrl:   read_data = '0;
        AddrCycleLo:    read_data = cycle_i[31:0];
        AddrCycleHi:    read_data = cycle_i[63:32];
        AddrDmaBeats:   read_data = dma_beats_i;
        AddrIssueStall: read_data = issue_stall_i;
        AddrReplays:    read_data = lsu_perf_i.replays;
        AddrWaitShort:  read_data = lsu_perf_i.wait_short;
        AddrWaitMid:    read_data = lsu_perf_i.wait_mid;
        AddrWaitLong:   read_data = lsu_perf_i.wait_long;
        AddrWaitMax:    read_data = 32'(lsu_perf_i.wait_max);
        AddrConflicts:  read_data = lsu_perf_i.bank_conflicts;
        default:        decode_error = 1'b1;
      endcase
    end
  end

`ifndef SYNTHESIS
  // APB handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup_q |-> apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite == setup_write_q
      && 16'(apb_req_i.paddr) == setup_addr_q && apb_req_i.pwdata == setup_wdata_q
      && apb_req_i.pstrb == setup_strb_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=> apb_req_i.psel && apb_req_i.penable
      && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  // Region bounds keep their line bits
  for (genvar t = 0; t < Threads; t++) begin : g_line_bits
    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (regions_q[t][r].base & LineMask) == '0 && (regions_q[t][r].limit & LineMask) == LineMask);
    end
  end
`endif

endmodule
