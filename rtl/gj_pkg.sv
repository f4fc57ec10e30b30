// Gwangju-DSP shared definitions

package gj_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned threads;
    int unsigned vec_bits;
    int unsigned dmem_bytes;
    int unsigned axi_data_bits;
  } gj_cfg_t;

  localparam gj_cfg_t GjLargeCfg = '{
      threads: 4,
      vec_bits: 512,
      dmem_bytes: 262144,
      axi_data_bits: 512
  };

  localparam gj_cfg_t GjSmallCfg = '{
      threads: 2,
      vec_bits: 256,
      dmem_bytes: 131072,
      axi_data_bits: 256
  };

  // Narrower build that only the layout of the largest units uses
  localparam gj_cfg_t GjLayoutCfg = '{
      threads: 2,
      vec_bits: 128,
      dmem_bytes: 65536,
      axi_data_bits: 128
  };

  // Sizes common to both builds
  localparam int unsigned MaxThreads = 4;
  localparam int unsigned ThreadBits = 2;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankLines = 512;
  localparam int unsigned LineBits = 12;
  localparam int unsigned PmemPackets = 2048;
  localparam int unsigned PacketBits = 256;
  localparam int unsigned PacketOps = 8;
  localparam int unsigned PcBits = 16;
  localparam int unsigned NumSregs = 32;
  localparam int unsigned NumPregs = 8;
  localparam int unsigned NumAregs = 8;
  localparam int unsigned NumVregs = 16;
  localparam int unsigned NumAccs = 8;
  localparam int unsigned AccBits = 40;
  localparam int unsigned LoopLevels = 3;
  localparam int unsigned LoopBufBundles = 32;
  localparam int unsigned ReplayEntries = 8;
  localparam int unsigned HoldEntries = 10;
  localparam int unsigned MemCredits = ReplayEntries + HoldEntries;
  localparam int unsigned ReturnLanes = 4;
  localparam int unsigned NumRegions = 8;
  localparam int unsigned NumBreakpoints = 4;
  localparam int unsigned DmaChannels = 8;
  localparam int unsigned DmaMaxReads = 16;
  localparam int unsigned DmaMaxWrites = 8;
  localparam int unsigned NumIrqs = 32;
  localparam int unsigned NumSems = 16;
  localparam int unsigned DmaAddrBits = 40;
  localparam int unsigned DmaIdBits = 3;
  localparam int unsigned HostAddrBits = 32;
  localparam int unsigned HostIdBits = 4;
  localparam int unsigned HostDataBits = 64;
  localparam int unsigned ApbAddrBits = 16;
  localparam int unsigned GoldNc = 1600;

  // Derived sizes
  function automatic int unsigned lanes(gj_cfg_t cfg);
    return cfg.vec_bits / 16;
  endfunction

  function automatic int unsigned vec_bytes(gj_cfg_t cfg);
    return cfg.vec_bits / 8;
  endfunction

  function automatic int unsigned dmem_addr_bits(gj_cfg_t cfg);
    return $clog2(cfg.dmem_bytes);
  endfunction

  // Data memory bank of a line, from its low bits
  function automatic logic [$clog2(NumBanks)-1:0] bank_of_line(input logic [LineBits-1:0] line);
    return line[$clog2(NumBanks)-1:0];
  endfunction

  // Issue slots, in encoding order
  typedef enum logic [2:0] {
    SlotV0 = 3'd0,
    SlotV1 = 3'd1,
    SlotV2 = 3'd2,
    SlotM0 = 3'd3,
    SlotM1 = 3'd4,
    SlotS0 = 3'd5,
    SlotS1 = 3'd6,
    SlotC  = 3'd7
  } gj_slot_e;

  // Operation word
  typedef struct packed {
    logic       stop;
    gj_slot_e   slot;
    logic       gneg;
    logic [2:0] gpred;
    logic [5:0] opc;
    logic [4:0] d;
    logic [4:0] a;
    logic [4:0] b;
    logic [2:0] c;
  } gj_insn_t;

  // Scalar slots S0 and S1
  typedef enum logic [5:0] {
    SopNop    = 6'h00,
    SopAdd    = 6'h01,
    SopSub    = 6'h02,
    SopAnd    = 6'h03,
    SopOr     = 6'h04,
    SopXor    = 6'h05,
    SopShl    = 6'h06,
    SopShr    = 6'h07,
    SopSra    = 6'h08,
    SopMin    = 6'h09,
    SopMax    = 6'h0a,
    SopMul    = 6'h0c,
    SopMulh   = 6'h0d,
    SopAddi   = 6'h10,
    SopAndi   = 6'h11,
    SopOri    = 6'h12,
    SopXori   = 6'h13,
    SopShli   = 6'h14,
    SopShri   = 6'h15,
    SopSrai   = 6'h16,
    SopMovi   = 6'h18,
    SopMovsh  = 6'h19,
    SopCmpeq  = 6'h20,
    SopCmpne  = 6'h21,
    SopCmplt  = 6'h22,
    SopCmpltu = 6'h23,
    SopCmple  = 6'h24,
    SopCmpeqi = 6'h28,
    SopCmpnei = 6'h29,
    SopCmplti = 6'h2a,
    SopCmpgti = 6'h2b
  } gj_sop_e;

  // Control slot C
  typedef enum logic [5:0] {
    CopNop     = 6'h00,
    CopBr      = 6'h01,
    CopBrl     = 6'h02,
    CopJr      = 6'h03,
    CopLoop    = 6'h04,
    CopLoopi   = 6'h05,
    CopRti     = 6'h06,
    CopPand    = 6'h07,
    CopPor     = 6'h08,
    CopPxor    = 6'h09,
    CopPandn   = 6'h0a,
    CopPnot    = 6'h0b,
    CopMfcr    = 6'h0c,
    CopMtcr    = 6'h0d,
    CopSemtake = 6'h0e,
    CopSemgive = 6'h0f,
    CopBarrier = 6'h10,
    CopEvent   = 6'h11,
    CopWait    = 6'h12,
    CopHalt    = 6'h13
  } gj_cop_e;

  // Vector MAC slots V0 and V1
  typedef enum logic [5:0] {
    MacNop   = 6'h00,
    MacMul   = 6'h01,
    MacMac   = 6'h02,
    MacMsu   = 6'h03,
    MacMuls  = 6'h04,
    MacMacs  = 6'h05,
    MacMsus  = 6'h06,
    MacCmul  = 6'h08,
    MacCmac  = 6'h09,
    MacCmsu  = 6'h0a,
    MacCmacj = 6'h0b,
    MacCmulj = 6'h0c,
    MacRd    = 6'h10,
    MacClr   = 6'h11,
    MacMov   = 6'h12
  } gj_macop_e;

  // Vector ALU and permute slot V2
  typedef enum logic [5:0] {
    ValNop     = 6'h00,
    ValAdd     = 6'h01,
    ValSub     = 6'h02,
    ValAdds    = 6'h03,
    ValSubs    = 6'h04,
    ValAnd     = 6'h05,
    ValOr      = 6'h06,
    ValXor     = 6'h07,
    ValMin     = 6'h08,
    ValMax     = 6'h09,
    ValShli    = 6'h0a,
    ValSrai    = 6'h0b,
    ValSrli    = 6'h0c,
    ValCmpgt   = 6'h0d,
    ValCmpeq   = 6'h0e,
    ValSplat   = 6'h0f,
    ValSwap    = 6'h10,
    ValConj    = 6'h11,
    ValSflip   = 6'h12,
    ValShuf    = 6'h18,
    ValRot     = 6'h19,
    ValRmax    = 6'h1a,
    ValRargmax = 6'h1b,
    ValExt     = 6'h1c,
    ValGgen    = 6'h20,
    ValGinit   = 6'h21,
    ValGjmp    = 6'h22
  } gj_valop_e;

  // Load-store slots M0 and M1
  typedef enum logic [5:0] {
    MemNop   = 6'h00,
    MemLdv   = 6'h01,
    MemStv   = 6'h02,
    MemLdvp  = 6'h03,
    MemStvp  = 6'h04,
    MemLdw   = 6'h08,
    MemLdh   = 6'h09,
    MemLdhu  = 6'h0a,
    MemLdb   = 6'h0b,
    MemLdbu  = 6'h0c,
    MemStw   = 6'h0d,
    MemSth   = 6'h0e,
    MemStb   = 6'h0f,
    MemLdwp  = 6'h10,
    MemLdhp  = 6'h11,
    MemLdhup = 6'h12,
    MemLdbp  = 6'h13,
    MemLdbup = 6'h14,
    MemStwp  = 6'h15,
    MemSthp  = 6'h16,
    MemStbp  = 6'h17,
    MemAmov  = 6'h18,
    MemMmov  = 6'h19,
    MemAaddi = 6'h1a,
    MemAadd  = 6'h1b
  } gj_memop_e;

  // Post-update modes of the M slots
  typedef enum logic [1:0] {
    AmodLinear   = 2'd0,
    AmodCircular = 2'd1,
    AmodBitrev   = 2'd2
  } gj_amode_e;

  // Declared latencies
  localparam int unsigned LatScalar = 1;
  localparam int unsigned LatMul = 2;
  localparam int unsigned LatMac = 3;
  localparam int unsigned LatLoad = 4;
  localparam int unsigned LatPermute = 2;
  localparam int unsigned LatGoldJump = 4;

  // Control registers seen by MFCR and MTCR, per thread
  localparam logic [7:0] CrStatus = 8'h00;
  localparam logic [7:0] CrEpc = 8'h01;
  localparam logic [7:0] CrCause = 8'h02;
  localparam logic [7:0] CrImask = 8'h03;
  localparam logic [7:0] CrThreadId = 8'h04;
  localparam logic [7:0] CrCycle = 8'h05;
  localparam logic [7:0] CrLoopBase = 8'h08;
  localparam logic [7:0] CrGoldX1 = 8'h14;
  localparam logic [7:0] CrGoldX2 = 8'h15;
  localparam logic [7:0] CrDmaBase = 8'h40;

  // Fault causes
  typedef enum logic [2:0] {
    FaultNone     = 3'd0,
    FaultIllegal  = 3'd1,
    FaultFetch    = 3'd2,
    FaultExec     = 3'd3,
    FaultData     = 3'd4,
    FaultMisalign = 3'd5
  } gj_fault_e;

  // Bundle from align to decode
  typedef struct packed {
    logic                       valid;
    logic [PcBits-1:0]          pc;
    logic [PcBits-1:0]          next_pc;
    logic [3:0]                 num_ops;
    gj_fault_e                  fault;
    logic [PacketOps-1:0][31:0] ops;
  } gj_fe_bundle_t;

  // Decoded operation on one slot
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    gj_slot_e              enc_slot;
    logic [5:0]            opc;
    logic                  gneg;
    logic [2:0]            gpred;
    logic [4:0]            d;
    logic [4:0]            a;
    logic [4:0]            b;
    logic [2:0]            c;
    logic [31:0]           imm;
    logic [PcBits-1:0]     pc;
    logic [PcBits-1:0]     next_pc;
    logic                  sa_en;
    logic [4:0]            sa;
    logic                  sb_en;
    logic [4:0]            sb;
    logic                  va_en;
    logic [3:0]            va;
    logic                  vb_en;
    logic [3:0]            vb;
  } gj_op_t;

  // Bundle record for the commit logic, one per thread and stage
  typedef struct packed {
    logic              valid;
    logic [PcBits-1:0] pc;
    logic [PcBits-1:0] next_pc;
    gj_fault_e         fault;
    logic              ctl;
    logic [1:0]        num_mem;
    logic [3:0]        num_ops;
  } gj_binfo_t;

  // Scalar register write port
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic [4:0]            idx;
    logic [31:0]           data;
  } gj_swb_t;

  // Predicate write port
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic [2:0]            idx;
    logic                  data;
  } gj_pwb_t;

  // Bank write seen by the commit trace, data and mask beside it
  typedef enum logic [1:0] {
    SrcThread = 2'd0,
    SrcDma    = 2'd1,
    SrcHost   = 2'd2
  } gj_src_e;

  typedef struct packed {
    logic                  valid;
    gj_src_e               source;
    logic [ThreadBits-1:0] thread;
    logic [LineBits-1:0]   line;
  } gj_memw_t;

  // Vector register write port, data travels beside it
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic [3:0]            idx;
  } gj_vwb_t;

  // Load return lane, data travels beside it
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic                  vector;
    logic [4:0]            idx;
  } gj_lane_t;

  // Memory access from the AGU, valid in EX2. An access whose guard was false
  // still arrives with exec low, so that the LSU returns its credit.
  typedef struct packed {
    logic                  valid;
    logic                  exec;
    logic [ThreadBits-1:0] thread;
    logic                  enc_m1;
    logic                  store;
    logic                  vector;
    logic [1:0]            size;
    logic                  sign;
    logic [31:0]           addr;
    logic [4:0]            dest;
    logic [PcBits-1:0]     pc;
  } gj_mreq_t;

  // Load destination, for loss reports in EX2 and replay landing reports at grant
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic                  vector;
    logic [4:0]            dest;
  } gj_mdest_t;

  // Memory fault found in EX2
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    gj_fault_e             cause;
  } gj_mfault_t;

  // Bank port of the DMA streams and the host, data and mask beside it
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [LineBits-1:0] line;
  } gj_bank_req_t;

  // Program memory port of the host
  typedef struct packed {
    logic                           valid;
    logic                           write;
    logic [$clog2(PmemPackets)-1:0] packet;
  } gj_pm_req_t;

  // Control-flow outcome of the C slot, valid in EX2
  typedef enum logic [3:0] {
    CtlNone    = 4'd0,
    CtlBranch  = 4'd1,
    CtlLoop    = 4'd2,
    CtlRti     = 4'd3,
    CtlMtcr    = 4'd4,
    CtlSemTake = 4'd5,
    CtlSemGive = 4'd6,
    CtlBarrier = 4'd7,
    CtlEvent   = 4'd8,
    CtlWait    = 4'd9,
    CtlHalt    = 4'd10
  } gj_ctl_kind_e;

  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    gj_ctl_kind_e          kind;
    logic                  taken;
    logic [PcBits-1:0]     target;
    logic [1:0]            loop_level;
    logic [PcBits-1:0]     loop_end;
    logic [15:0]           loop_count;
    logic [7:0]            num;
    logic [31:0]           data;
  } gj_ctl_t;

  // One zero-overhead loop level
  typedef struct packed {
    logic              active;
    logic [PcBits-1:0] start;
    logic [PcBits-1:0] end_pc;
    logic [15:0]       count;
  } gj_loop_t;

  // Front-end restart
  typedef struct packed {
    logic                      valid;
    logic [PcBits-1:0]         pc;
    gj_loop_t [LoopLevels-1:0] loops;
  } gj_redirect_t;

  // Control register write after commit
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic [7:0]            crn;
    logic [31:0]           data;
  } gj_crw_t;

  // Protection region
  typedef struct packed {
    logic        enable;
    logic        read;
    logic        write;
    logic        exec;
    logic [31:0] base;
    logic [31:0] limit;
  } gj_region_t;

  // Scheduler events, one cycle each
  typedef struct packed {
    logic [MaxThreads-1:0]      bundle;
    logic [MaxThreads-1:0][3:0] ops;
    logic [MaxThreads-1:0]      sb_stall;
    logic [MaxThreads-1:0]      credit_stall;
  } gj_sched_perf_t;

  // Load-store counters, kept in the LSU
  typedef struct packed {
    logic [31:0] replays;
    logic [31:0] wait_short;
    logic [31:0] wait_mid;
    logic [31:0] wait_long;
    logic [15:0] wait_max;
    logic [31:0] bank_conflicts;
  } gj_lsu_perf_t;

  // Internal register bus from the APB block to the DMA
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } gj_regbus_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        error;
  } gj_regbus_rsp_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrBits-1:0] paddr;
    logic [2:0]             pprot;
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [31:0]            pwdata;
    logic [3:0]             pstrb;
  } gj_apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
  } gj_apb_rsp_t;

  // AXI4 responses
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

  localparam logic [1:0] AxiFixed = 2'b00;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam logic [1:0] AxiWrap = 2'b10;

  // DMA manager, address channels
  typedef struct packed {
    logic [DmaIdBits-1:0]   id;
    logic [DmaAddrBits-1:0] addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
  } gj_dma_ax_t;

  typedef struct packed {
    logic [DmaIdBits-1:0] id;
    logic [1:0]           resp;
  } gj_dma_b_t;

  // DMA manager, large build data channels
  typedef struct packed {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } gj_dma_w_large_t;

  typedef struct packed {
    logic [DmaIdBits-1:0] id;
    logic [511:0]         data;
    logic [1:0]           resp;
    logic                 last;
  } gj_dma_r_large_t;

  typedef struct packed {
    gj_dma_ax_t      aw;
    logic            aw_valid;
    gj_dma_w_large_t w;
    logic            w_valid;
    logic            b_ready;
    gj_dma_ax_t      ar;
    logic            ar_valid;
    logic            r_ready;
  } gj_dma_req_large_t;

  typedef struct packed {
    logic            aw_ready;
    logic            w_ready;
    gj_dma_b_t       b;
    logic            b_valid;
    logic            ar_ready;
    gj_dma_r_large_t r;
    logic            r_valid;
  } gj_dma_rsp_large_t;

  // DMA manager, small build data channels
  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } gj_dma_w_small_t;

  typedef struct packed {
    logic [DmaIdBits-1:0] id;
    logic [255:0]         data;
    logic [1:0]           resp;
    logic                 last;
  } gj_dma_r_small_t;

  typedef struct packed {
    gj_dma_ax_t      aw;
    logic            aw_valid;
    gj_dma_w_small_t w;
    logic            w_valid;
    logic            b_ready;
    gj_dma_ax_t      ar;
    logic            ar_valid;
    logic            r_ready;
  } gj_dma_req_small_t;

  typedef struct packed {
    logic            aw_ready;
    logic            w_ready;
    gj_dma_b_t       b;
    logic            b_valid;
    logic            ar_ready;
    gj_dma_r_small_t r;
    logic            r_valid;
  } gj_dma_rsp_small_t;

  // Host subordinate, 64-bit
  typedef struct packed {
    logic [HostIdBits-1:0]   id;
    logic [HostAddrBits-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
  } gj_host_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } gj_host_w_t;

  typedef struct packed {
    logic [HostIdBits-1:0] id;
    logic [1:0]            resp;
  } gj_host_b_t;

  typedef struct packed {
    logic [HostIdBits-1:0] id;
    logic [63:0]           data;
    logic [1:0]            resp;
    logic                  last;
  } gj_host_r_t;

  typedef struct packed {
    gj_host_ax_t aw;
    logic        aw_valid;
    gj_host_w_t  w;
    logic        w_valid;
    logic        b_ready;
    gj_host_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } gj_host_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    gj_host_b_t b;
    logic       b_valid;
    logic       ar_ready;
    gj_host_r_t r;
    logic       r_valid;
  } gj_host_rsp_t;

endpackage
