// LSU DMA and host ports

module gj_lsu_agents
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stream's line for bank b sits in its place b, so only the valid flags are read here
    input  gj_bank_req_t [        NumBanks-1:0]                   dma_wr_req_i,
    input  logic         [$clog2(NumBanks)-1:0]                   dma_wr_oldest_i,
    input  gj_bank_req_t [        NumBanks-1:0]                   dma_rd_req_i,
    input  logic         [$clog2(NumBanks)-1:0]                   dma_rd_oldest_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gj_bank_req_t                                          host_req_i,
    input  logic         [        NumBanks-1:0]                   thread_bank_i,
    input  logic         [        NumBanks-1:0][Cfg.vec_bits-1:0] ram_rdata_i,
    output logic         [        NumBanks-1:0]                   forced_bank_o,
    output logic         [        NumBanks-1:0]                   dma_wr_gnt_o,
    output logic         [        NumBanks-1:0]                   dma_rd_gnt_o,
    output logic                                                  dma_rd_valid_o,
    output logic         [    Cfg.vec_bits-1:0]                   dma_rd_data_o,
    output logic                                                  host_gnt_o,
    output logic                                                  host_rvalid_o,
    output logic         [    Cfg.vec_bits-1:0]                   host_rdata_o
);

  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned DmaBound = 3;
  localparam int unsigned LineBound = 5;
  localparam int unsigned HostBound = 15;

  typedef logic [BankBits-1:0] bank_t;

  // Grant one of the free banks that a stream asks for, its oldest line first
  function automatic logic [NumBanks-1:0] pick(input logic [NumBanks-1:0] free,
                                               input bank_t oldest);
    logic [NumBanks-1:0] one;
    one = '0;
    for (int i = NumBanks - 1; i >= 0; i--) begin
      if (free[bank_t'(oldest+bank_t'(i))]) begin
        one = '0;
        one[bank_t'(oldest+bank_t'(i))] = 1'b1;
      end
    end
    return one;
  endfunction

  logic  [NumBanks-1:0] wr_want;
  logic  [NumBanks-1:0] rd_want;
  logic  [         3:0] wr_lost_q;
  logic  [         3:0] rd_lost_q;
  logic  [         3:0] wr_line_lost_q;
  logic  [         3:0] rd_line_lost_q;
  logic  [         3:0] host_lost_q;
  bank_t                wr_held_bank_q;
  bank_t                rd_held_bank_q;
  bank_t                host_held_bank_q;
  logic                 force_wr;
  logic                 force_rd;
  logic                 force_host;
  logic  [NumBanks-1:0] forced_bank;
  logic  [NumBanks-1:0] used_bank;
  logic  [NumBanks-1:0] wr_gnt;
  logic  [NumBanks-1:0] rd_gnt;
  logic                 host_gnt;
  bank_t                host_bank;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      wr_want[b] = dma_wr_req_i[b].valid;
      rd_want[b] = dma_rd_req_i[b].valid;
    end
  end

  assign host_bank = host_req_i.line[BankBits-1:0];

  // Starving streams and host go first
  // A stream that wins no bank for three cycles, or whose oldest line loses five cycles
  // running, is given the bank of its oldest line. Every force comes from registered counts
  // and the oldest line's bank of the last cycle, which is held until that line is granted.
  assign force_wr = wr_lost_q >= 4'(DmaBound) || wr_line_lost_q >= 4'(LineBound);
  assign force_rd = (rd_lost_q >= 4'(DmaBound) || rd_line_lost_q >= 4'(LineBound))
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

  // Take what the threads left, the inbound stream first
  always_comb begin
    used_bank = forced_bank | thread_bank_i;
    wr_gnt = '0;
    rd_gnt = '0;
    if (force_wr) wr_gnt[wr_held_bank_q] = 1'b1;
    else wr_gnt = pick(wr_want & ~used_bank, wr_held_bank_q);
    if (force_rd) rd_gnt[rd_held_bank_q] = 1'b1;
    else rd_gnt = pick(rd_want & ~used_bank & ~wr_gnt, rd_held_bank_q);
    host_gnt = host_req_i.valid && (force_host || (!used_bank[host_bank]
               && !wr_gnt[host_bank] && !rd_gnt[host_bank]));
  end

  assign forced_bank_o = forced_bank;
  assign dma_wr_gnt_o = wr_gnt;
  assign dma_rd_gnt_o = rd_gnt;
  assign host_gnt_o = host_gnt;

  // Count lost cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_lost_q <= '0;
      rd_lost_q <= '0;
      wr_line_lost_q <= '0;
      rd_line_lost_q <= '0;
      host_lost_q <= '0;
    end else begin
      if (wr_want == '0 || wr_gnt != '0) wr_lost_q <= '0;
      else if (wr_lost_q != '1) wr_lost_q <= wr_lost_q + 1'b1;
      if (rd_want == '0 || rd_gnt != '0) rd_lost_q <= '0;
      else if (rd_lost_q != '1) rd_lost_q <= rd_lost_q + 1'b1;
      if (!wr_want[dma_wr_oldest_i] || wr_gnt[dma_wr_oldest_i]) wr_line_lost_q <= '0;
      else if (wr_line_lost_q != '1) wr_line_lost_q <= wr_line_lost_q + 1'b1;
      if (!rd_want[dma_rd_oldest_i] || rd_gnt[dma_rd_oldest_i]) rd_line_lost_q <= '0;
      else if (rd_line_lost_q != '1) rd_line_lost_q <= rd_line_lost_q + 1'b1;
      if (!host_req_i.valid || host_gnt) host_lost_q <= '0;
      else if (host_lost_q != '1) host_lost_q <= host_lost_q + 1'b1;
    end
  end

  // Read returns, two cycles after the grant, straight from the macros
  logic  dma_rd_ex3_q;
  logic  host_rd_ex3_q;
  bank_t dma_rd_bank_q;
  bank_t host_rd_bank_q;
  bank_t dma_rd_bank2_q;
  bank_t host_rd_bank2_q;
  bank_t rd_bank;

  always_comb begin
    rd_bank = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (rd_gnt[b]) rd_bank = bank_t'(b);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_rd_ex3_q   <= 1'b0;
      host_rd_ex3_q  <= 1'b0;
      dma_rd_valid_o <= 1'b0;
      host_rvalid_o  <= 1'b0;
    end else begin
      dma_rd_ex3_q   <= rd_gnt != '0;
      host_rd_ex3_q  <= host_gnt && !host_req_i.write;
      dma_rd_valid_o <= dma_rd_ex3_q;
      host_rvalid_o  <= host_rd_ex3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_held_bank_q   <= dma_wr_oldest_i;
    rd_held_bank_q   <= dma_rd_oldest_i;
    host_held_bank_q <= host_bank;
    if (rd_gnt != '0) dma_rd_bank_q <= rd_bank;
    if (host_gnt) host_rd_bank_q <= host_bank;
    if (dma_rd_ex3_q) dma_rd_bank2_q <= dma_rd_bank_q;
    if (host_rd_ex3_q) host_rd_bank2_q <= host_rd_bank_q;
  end

  assign dma_rd_data_o = ram_rdata_i[dma_rd_bank2_q];
  assign host_rdata_o  = ram_rdata_i[host_rd_bank2_q];

`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_gnt))
  else $error("DMA inbound stream granted two banks");
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt))
  else $error("DMA outbound stream granted two banks");
  a_streams_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_gnt & rd_gnt) == '0)
  else $error("both DMA streams granted one bank");
  a_write_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_gnt & ~wr_want) == '0)
  else $error("DMA inbound stream granted a bank it did not ask for");
  a_read_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt & ~rd_want) == '0)
  else $error("DMA outbound stream granted a bank it did not ask for");

  a_write_free_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_want & ~used_bank) != '0 |-> wr_gnt != '0)
  else $error("DMA inbound stream left a free bank it asked for");
  a_threads_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((wr_gnt | rd_gnt) & thread_bank_i & ~forced_bank) == '0)
  else $error("DMA stream granted a thread's bank without force");

  // One bank cycle in four while a line needs a bank, one in five for the outbound stream
  // when it meets a forced inbound grant on the same bank
  a_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_lost_q <= 4'(DmaBound))
  else $error("DMA inbound stream starved");
  a_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_lost_q <= 4'(DmaBound + 1))
  else $error("DMA outbound stream starved");
  a_write_line_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_line_lost_q <= 4'(LineBound))
  else $error("oldest inbound line starved");
  a_read_line_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_line_lost_q <= 4'(LineBound + 1))
  else $error("oldest outbound line starved");

  // A losing line and the host's request are held until granted
  for (genvar b = 0; b < NumBanks; b++) begin : g_held
    a_write_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dma_wr_req_i[b].valid && !wr_gnt[b] |=> dma_wr_req_i[b].valid && $stable(
        dma_wr_req_i[b].line
    ))
    else $error("DMA inbound line dropped before its grant");
    a_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dma_rd_req_i[b].valid && !rd_gnt[b] |=> dma_rd_req_i[b].valid && $stable(
        dma_rd_req_i[b].line
    ))
    else $error("DMA outbound line dropped before its grant");
  end
  a_write_oldest_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_want[dma_wr_oldest_i] && !wr_gnt[dma_wr_oldest_i] |=> $stable(
      dma_wr_oldest_i
  ))
  else $error("DMA inbound oldest line changed before its grant");
  a_read_oldest_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_want[dma_rd_oldest_i] && !rd_gnt[dma_rd_oldest_i] |=> $stable(
      dma_rd_oldest_i
  ))
  else $error("DMA outbound oldest line changed before its grant");
  a_write_oldest_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_want != '0 |-> wr_want[dma_wr_oldest_i])
  else $error("DMA inbound oldest line not held");
  a_read_oldest_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_want != '0 |-> rd_want[dma_rd_oldest_i])
  else $error("DMA outbound oldest line not held");
  a_host_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    host_req_i.valid && !host_gnt |=> host_req_i.valid && $stable(
      host_req_i.line
  ))
  else $error("host request dropped before its grant");
`endif

endmodule
