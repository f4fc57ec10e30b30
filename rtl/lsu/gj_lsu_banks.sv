// LSU data banks

module gj_lsu_banks
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                          clk_i,
    input  logic         [Cfg.threads*MemCredits-1:0]                     entry_use0_i,
    input  logic         [Cfg.threads*MemCredits-1:0]                     entry_use1_i,
    input  logic         [Cfg.threads*MemCredits-1:0]                     entry_store_i,
    input  logic         [Cfg.threads*MemCredits-1:0][      LineBits-1:0] entry_line0_i,
    input  logic         [Cfg.threads*MemCredits-1:0][      LineBits-1:0] entry_line1_i,
    input  logic         [Cfg.threads*MemCredits-1:0][Cfg.vec_bits/8-1:0] entry_mask0_i,
    input  logic         [Cfg.threads*MemCredits-1:0][Cfg.vec_bits/8-1:0] entry_mask1_i,
    input  logic         [Cfg.threads*MemCredits-1:0][  Cfg.vec_bits-1:0] entry_data_i,
    input  logic         [                       1:0]                     new_use0_i,
    input  logic         [                       1:0]                     new_use1_i,
    input  logic         [                       1:0]                     new_store_i,
    input  logic         [                       1:0][    ThreadBits-1:0] new_thread_i,
    input  logic         [                       1:0][      LineBits-1:0] new_line0_i,
    input  logic         [                       1:0][      LineBits-1:0] new_line1_i,
    input  logic         [                       1:0][Cfg.vec_bits/8-1:0] new_mask0_i,
    input  logic         [                       1:0][Cfg.vec_bits/8-1:0] new_mask1_i,
    input  logic         [                       1:0][  Cfg.vec_bits-1:0] new_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Grants arrive apart, so the valid and write flags of the requests are not read
    input  logic                                                          dma_wr_gnt_i,
    input  gj_bank_req_t                                                  dma_wr_req_i,
    input  logic         [        Cfg.vec_bits/8-1:0]                     dma_wr_mask_i,
    input  logic         [          Cfg.vec_bits-1:0]                     dma_wr_data_i,
    input  logic                                                          dma_rd_gnt_i,
    input  gj_bank_req_t                                                  dma_rd_req_i,
    input  logic                                                          host_gnt_i,
    input  gj_bank_req_t                                                  host_req_i,
    input  logic         [        Cfg.vec_bits/8-1:0]                     host_mask_i,
    input  logic         [          Cfg.vec_bits-1:0]                     host_wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [              NumBanks-1:0][  Cfg.vec_bits-1:0] ram_rdata_o,
    output gj_memw_t     [              NumBanks-1:0]                     bank_write_o,
    output logic         [              NumBanks-1:0][Cfg.vec_bits/8-1:0] ram_be_o,
    output logic         [              NumBanks-1:0][  Cfg.vec_bits-1:0] ram_wdata_o
);

  localparam int unsigned Entries = MemCredits;
  localparam int unsigned AllEntries = Cfg.threads * Entries;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned VecBytes = VecBits / 8;
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned RowBits = $clog2(BankLines);

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [BankBits-1:0] bank_t;

  // Each helper reads only its own bits of the line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(input logic [LineBits-1:0] line);
    return line[BankBits-1:0];
  endfunction

  function automatic logic [RowBits-1:0] row_of(input logic [LineBits-1:0] line);
    return line[BankBits+:RowBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  bank_t                                wr_bank;
  bank_t                                rd_bank;
  bank_t                                host_bank;
  logic     [NumBanks-1:0]              ram_req;
  logic     [NumBanks-1:0]              ram_we;
  logic     [NumBanks-1:0][RowBits-1:0] ram_addr;
  mask_t    [NumBanks-1:0]              ram_be;
  data_t    [NumBanks-1:0]              ram_wdata;
  data_t    [NumBanks-1:0]              ram_rdata;
  gj_memw_t [NumBanks-1:0]              bank_write;

  assign wr_bank   = bank_of(dma_wr_req_i.line);
  assign rd_bank   = bank_of(dma_rd_req_i.line);
  assign host_bank = bank_of(host_req_i.line);

  // Select each bank's requester
  always_comb begin
    ram_req = '0;
    ram_we = '0;
    ram_addr = '0;
    ram_be = '0;
    ram_wdata = '0;
    bank_write = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int e = 0; e < AllEntries; e++) begin
        if ((entry_use0_i[e] && bank_of(
                entry_line0_i[e]
            ) == bank_t'(b)) || (entry_use1_i[e] && bank_of(
                entry_line1_i[e]
            ) == bank_t'(b))) begin
          ram_req[b] = 1'b1;
          ram_we[b] = entry_store_i[e];
          ram_addr[b] = ram_addr[b] | row_of(
            entry_use0_i[e] && bank_of(
              entry_line0_i[e]) == bank_t'(b) ? entry_line0_i[e] : entry_line1_i[e]
          );
          ram_be[b] = ram_be[b] | (entry_use0_i[e] && bank_of(entry_line0_i[e]) == bank_t'(b) ?
                                   entry_mask0_i[e] : entry_mask1_i[e]);
          ram_wdata[b] = ram_wdata[b] | entry_data_i[e];
          bank_write[b].source = SrcThread;
          bank_write[b].thread = ThreadBits'(e / Entries);
          bank_write[b].line = entry_use0_i[e] && bank_of(entry_line0_i[e]) == bank_t'(b) ?
              entry_line0_i[e] : entry_line1_i[e];
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (((new_use0_i[s] && bank_of(
                new_line0_i[s]
            ) == bank_t'(b)) || (new_use1_i[s] && bank_of(
                new_line1_i[s]
            ) == bank_t'(b)))) begin
          ram_req[b] = 1'b1;
          ram_we[b] = new_store_i[s];
          ram_addr[b] = row_of(new_use0_i[s] && bank_of(new_line0_i[s]) == bank_t'(b) ?
                               new_line0_i[s] : new_line1_i[s]);
          ram_be[b] = new_use0_i[s] && bank_of(new_line0_i[s]) == bank_t'(b) ? new_mask0_i[s] :
              new_mask1_i[s];
          ram_wdata[b] = new_data_i[s];
          bank_write[b].source = SrcThread;
          bank_write[b].thread = new_thread_i[s];
          bank_write[b].line = new_use0_i[s] && bank_of(new_line0_i[s]) == bank_t'(b) ?
              new_line0_i[s] : new_line1_i[s];
        end
      end
      if (dma_wr_gnt_i && wr_bank == bank_t'(b)) begin
        ram_req[b] = 1'b1;
        ram_we[b] = 1'b1;
        ram_addr[b] = row_of(dma_wr_req_i.line);
        ram_be[b] = dma_wr_mask_i;
        ram_wdata[b] = dma_wr_data_i;
        bank_write[b].source = SrcDma;
        bank_write[b].thread = '0;
        bank_write[b].line = dma_wr_req_i.line;
      end
      if (dma_rd_gnt_i && rd_bank == bank_t'(b)) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b0;
        ram_addr[b] = row_of(dma_rd_req_i.line);
      end
      if (host_gnt_i && host_bank == bank_t'(b)) begin
        ram_req[b] = 1'b1;
        ram_we[b] = host_req_i.write;
        ram_addr[b] = row_of(host_req_i.line);
        ram_be[b] = host_mask_i;
        ram_wdata[b] = host_wdata_i;
        bank_write[b].source = SrcHost;
        bank_write[b].thread = '0;
        bank_write[b].line = host_req_i.line;
      end
      bank_write[b].valid = ram_req[b] && ram_we[b];
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    gj_ram_1rw #(
        .Depth    (BankLines),
        .Width    (VecBits),
        .ByteWrite(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .be_i   (ram_be[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end


  assign ram_rdata_o  = ram_rdata;
  assign bank_write_o = bank_write;
  assign ram_be_o     = ram_be;
  assign ram_wdata_o  = ram_wdata;

endmodule
