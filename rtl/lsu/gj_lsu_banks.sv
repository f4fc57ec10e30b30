// LSU data banks

module gj_lsu_banks
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic         [      NumBanks-1:0]                     thread_use_i,
    input  logic         [      NumBanks-1:0]                     thread_we_i,
    input  logic         [      NumBanks-1:0][    ThreadBits-1:0] thread_id_i,
    input  logic         [      NumBanks-1:0][      LineBits-1:0] thread_line_i,
    input  logic         [      NumBanks-1:0][Cfg.vec_bits/8-1:0] thread_mask_i,
    input  logic         [      NumBanks-1:0][  Cfg.vec_bits-1:0] thread_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Grants arrive apart, so the valid and write flags of the requests are not read
    input  logic         [      NumBanks-1:0]                     dma_wr_gnt_i,
    input  gj_bank_req_t [      NumBanks-1:0]                     dma_wr_req_i,
    input  logic         [      NumBanks-1:0][Cfg.vec_bits/8-1:0] dma_wr_mask_i,
    input  logic         [      NumBanks-1:0][  Cfg.vec_bits-1:0] dma_wr_data_i,
    input  logic         [      NumBanks-1:0]                     dma_rd_gnt_i,
    input  gj_bank_req_t [      NumBanks-1:0]                     dma_rd_req_i,
    input  logic                                                  host_gnt_i,
    input  gj_bank_req_t                                          host_req_i,
    input  logic         [Cfg.vec_bits/8-1:0]                     host_mask_i,
    input  logic         [  Cfg.vec_bits-1:0]                     host_wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [      NumBanks-1:0][  Cfg.vec_bits-1:0] ram_rdata_o,
    output gj_memw_t     [      NumBanks-1:0]                     bank_write_o,
    output logic         [      NumBanks-1:0][Cfg.vec_bits/8-1:0] ram_be_o,
    output logic         [      NumBanks-1:0][  Cfg.vec_bits-1:0] ram_wdata_o
);

  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned VecBytes = VecBits / 8;
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned RowBits = $clog2(BankLines);

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [BankBits-1:0] bank_t;

  bank_t host_bank;

  assign host_bank = host_req_i.line[BankBits-1:0];

  // Select each bank's requester
  logic     [NumBanks-1:0] ram_req;
  logic     [NumBanks-1:0] ram_we;
  gj_memw_t [NumBanks-1:0] ram_access;
  mask_t    [NumBanks-1:0] ram_be;
  data_t    [NumBanks-1:0] ram_wdata;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      ram_req[b] = thread_use_i[b];
      ram_we[b] = thread_we_i[b];
      ram_access[b].valid = 1'b0;
      ram_access[b].source = SrcThread;
      ram_access[b].thread = thread_id_i[b];
      ram_access[b].line = thread_line_i[b];
      ram_be[b] = thread_mask_i[b];
      ram_wdata[b] = thread_data_i[b];
      if (dma_wr_gnt_i[b]) begin
        ram_req[b] = 1'b1;
        ram_we[b] = 1'b1;
        ram_access[b].source = SrcDma;
        ram_access[b].thread = '0;
        ram_access[b].line = dma_wr_req_i[b].line;
        ram_be[b] = dma_wr_mask_i[b];
        ram_wdata[b] = dma_wr_data_i[b];
      end
      if (dma_rd_gnt_i[b]) begin
        ram_req[b] = 1'b1;
        ram_we[b] = 1'b0;
        ram_access[b].line = dma_rd_req_i[b].line;
      end
      if (host_gnt_i && host_bank == bank_t'(b)) begin
        ram_req[b] = 1'b1;
        ram_we[b] = host_req_i.write;
        ram_access[b].source = SrcHost;
        ram_access[b].thread = '0;
        ram_access[b].line = host_req_i.line;
        ram_be[b] = host_mask_i;
        ram_wdata[b] = host_wdata_i;
      end
      ram_access[b].valid = ram_req[b] && ram_we[b];
    end
  end

  // Macro inputs leave flops at the end of EX2
  // Only the write enable carries the late commit kill.
  logic     [NumBanks-1:0] ram_req_q;
  logic     [NumBanks-1:0] ram_we_q;
  gj_memw_t [NumBanks-1:0] ram_access_q;
  mask_t    [NumBanks-1:0] ram_be_q;
  data_t    [NumBanks-1:0] ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= '0;
      ram_we_q  <= '0;
    end else begin
      ram_req_q <= ram_req;
      ram_we_q  <= ram_we & ram_req;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_access_q <= ram_access;
    ram_be_q     <= ram_be;
    ram_wdata_q  <= ram_wdata;
  end

  data_t [NumBanks-1:0] ram_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    gj_ram_1rw #(
        .Depth    (BankLines),
        .Width    (VecBits),
        .ByteWrite(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req_q[b]),
        .we_i   (ram_we_q[b]),
        .addr_i (ram_access_q[b].line[BankBits+:RowBits]),
        .be_i   (ram_be_q[b]),
        .wdata_i(ram_wdata_q[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_write_o[b] = ram_access_q[b];
      bank_write_o[b].valid = ram_we_q[b];
    end
  end

  assign ram_rdata_o = ram_rdata;
  assign ram_be_o    = ram_be_q;
  assign ram_wdata_o = ram_wdata_q;

endmodule
