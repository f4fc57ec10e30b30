// LSU DMA and host ports

module gj_lsu_agents
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The DMA streams' write flags are implied by the port they arrive on
    input  gj_bank_req_t                                      dma_wr_req_i,
    input  gj_bank_req_t                                      dma_rd_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gj_bank_req_t                                      host_req_i,
    input  logic         [    NumBanks-1:0]                   thread_bank_i,
    input  logic         [    NumBanks-1:0][Cfg.vec_bits-1:0] ram_rdata_i,
    output logic         [    NumBanks-1:0]                   forced_bank_o,
    output logic                                              dma_wr_gnt_o,
    output logic                                              dma_rd_gnt_o,
    output logic                                              dma_rd_valid_o,
    output logic         [Cfg.vec_bits-1:0]                   dma_rd_data_o,
    output logic                                              host_gnt_o,
    output logic                                              host_rvalid_o,
    output logic         [Cfg.vec_bits-1:0]                   host_rdata_o
);

  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned DmaBound = 3;
  localparam int unsigned HostBound = 15;

  typedef logic [BankBits-1:0] bank_t;

  logic  [         3:0] dma_wr_lost_q;
  logic  [         3:0] dma_rd_lost_q;
  logic  [         3:0] host_lost_q;
  logic                 force_wr;
  logic                 force_rd;
  logic                 force_host;
  logic  [NumBanks-1:0] forced_bank;
  logic  [NumBanks-1:0] used_bank;
  bank_t                wr_bank;
  bank_t                rd_bank;
  bank_t                host_bank;
  logic                 wr_gnt;
  logic                 rd_gnt;
  logic                 host_gnt;

  assign wr_bank = dma_wr_req_i.line[BankBits-1:0];
  assign rd_bank = dma_rd_req_i.line[BankBits-1:0];
  assign host_bank = host_req_i.line[BankBits-1:0];

  // Starving DMA streams and host go first
  // Every force comes from the requester's lost count and its line of the last cycle. A losing
  // requester holds its request and line until granted (asserted below), so these equal the
  // current ones, and the request ports do not reach the thread grants and picks.
  bank_t wr_held_bank_q;
  bank_t rd_held_bank_q;
  bank_t host_held_bank_q;

  assign force_wr = dma_wr_lost_q >= 4'(DmaBound);
  assign force_rd = dma_rd_lost_q >= 4'(DmaBound)
                    && !(force_wr && wr_held_bank_q == rd_held_bank_q);
  assign force_host = host_lost_q >= 4'(HostBound)
                      && !(force_wr && wr_held_bank_q == host_held_bank_q)
                      && !(force_rd && rd_held_bank_q == host_held_bank_q);

  always_comb begin
    forced_bank = '0;
    if (force_wr) forced_bank[wr_held_bank_q] = 1'b1;
    if (force_rd) forced_bank[rd_held_bank_q] = 1'b1;
    if (force_host) forced_bank[host_held_bank_q] = 1'b1;
  end

  // Take what the threads left
  always_comb begin
    used_bank = forced_bank | thread_bank_i;
    wr_gnt = dma_wr_req_i.valid && (force_wr || !used_bank[wr_bank]);
    rd_gnt = dma_rd_req_i.valid && (force_rd || (!used_bank[rd_bank]
             && !(wr_gnt && wr_bank == rd_bank)));
    host_gnt = host_req_i.valid && (force_host || (!used_bank[host_bank]
               && !(wr_gnt && wr_bank == host_bank) && !(rd_gnt && rd_bank == host_bank)));
  end

  assign forced_bank_o = forced_bank;
  assign dma_wr_gnt_o = wr_gnt;
  assign dma_rd_gnt_o = rd_gnt;
  assign host_gnt_o = host_gnt;

  // Read returns, two cycles after the grant, straight from the macros
  logic  dma_rd_ex3_q;
  logic  host_rd_ex3_q;
  bank_t dma_rd_bank_q;
  bank_t host_rd_bank_q;
  bank_t dma_rd_bank2_q;
  bank_t host_rd_bank2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_rd_ex3_q <= 1'b0;
      host_rd_ex3_q <= 1'b0;
      dma_rd_valid_o <= 1'b0;
      host_rvalid_o <= 1'b0;
      dma_wr_lost_q <= '0;
      dma_rd_lost_q <= '0;
      host_lost_q <= '0;
    end else begin
      dma_rd_ex3_q   <= rd_gnt;
      host_rd_ex3_q  <= host_gnt && !host_req_i.write;
      dma_rd_valid_o <= dma_rd_ex3_q;
      host_rvalid_o  <= host_rd_ex3_q;
      if (!dma_wr_req_i.valid || wr_gnt) dma_wr_lost_q <= '0;
      else if (dma_wr_lost_q != '1) dma_wr_lost_q <= dma_wr_lost_q + 1'b1;
      if (!dma_rd_req_i.valid || rd_gnt) dma_rd_lost_q <= '0;
      else if (dma_rd_lost_q != '1) dma_rd_lost_q <= dma_rd_lost_q + 1'b1;
      if (!host_req_i.valid || host_gnt) host_lost_q <= '0;
      else if (host_lost_q != '1) host_lost_q <= host_lost_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_held_bank_q <= wr_bank;
    rd_held_bank_q <= rd_bank;
    host_held_bank_q <= host_bank;
    if (rd_gnt) dma_rd_bank_q <= rd_bank;
    if (host_gnt) host_rd_bank_q <= host_bank;
    if (dma_rd_ex3_q) dma_rd_bank2_q <= dma_rd_bank_q;
    if (host_rd_ex3_q) host_rd_bank2_q <= host_rd_bank_q;
  end

  assign dma_rd_data_o = ram_rdata_i[dma_rd_bank2_q];
  assign host_rdata_o  = ram_rdata_i[host_rd_bank2_q];

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_gnt && rd_gnt && wr_bank == rd_bank))
  else $error("both DMA streams granted one bank");

  // Starvation bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_wr_lost_q <= 4'(DmaBound + 1))
  else $error("DMA write stream starved");
  // The read stream yields once to a starving write stream on the same bank
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_rd_lost_q <= 4'(DmaBound + 1))
  else $error("DMA read stream starved");

  // A requester holds its request until granted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dma_wr_req_i.valid && !wr_gnt |=> dma_wr_req_i.valid && $stable(
      dma_wr_req_i.line
  ))
  else $error("DMA write request dropped before its grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dma_rd_req_i.valid && !rd_gnt |=> dma_rd_req_i.valid && $stable(
      dma_rd_req_i.line
  ))
  else $error("DMA read request dropped before its grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_req_i.valid && !host_gnt |=> host_req_i.valid && $stable(
      host_req_i.line
  ))
  else $error("host request dropped before its grant");
`endif

endmodule
