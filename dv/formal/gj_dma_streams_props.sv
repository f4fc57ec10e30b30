// DMA bank stream grant properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */

module gj_dma_streams_props
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjSmallCfg,
    localparam int unsigned BankBits = $clog2(NumBanks)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic         [NumBanks-1:0] wr_want_i,
    input logic         [BankBits-1:0] wr_oldest_i,
    input logic         [NumBanks-1:0] rd_want_i,
    input logic         [BankBits-1:0] rd_oldest_i,
    input gj_bank_req_t                host_req_i,
    input logic         [NumBanks-1:0] thread_bank_i
);

  gj_bank_req_t [    NumBanks-1:0] wr_req;
  gj_bank_req_t [    NumBanks-1:0] rd_req;
  logic         [    NumBanks-1:0] forced_bank;
  logic         [    NumBanks-1:0] wr_gnt;
  logic         [    NumBanks-1:0] rd_gnt;
  logic                            host_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read returns play no part in the grants
  logic                            rd_valid;
  logic         [Cfg.vec_bits-1:0] rd_data;
  logic                            host_rvalid;
  logic         [Cfg.vec_bits-1:0] host_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      wr_req[b] = '{valid: wr_want_i[b], write: 1'b1, line: LineBits'(b)};
      rd_req[b] = '{valid: rd_want_i[b], write: 1'b0, line: LineBits'(b)};
    end
  end

  gj_lsu_agents #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dma_wr_req_i   (wr_req),
      .dma_wr_oldest_i(wr_oldest_i),
      .dma_rd_req_i   (rd_req),
      .dma_rd_oldest_i(rd_oldest_i),
      .host_req_i     (host_req_i),
      .thread_bank_i  (thread_bank_i),
      .ram_rdata_i    ('0),
      .forced_bank_o  (forced_bank),
      .dma_wr_gnt_o   (wr_gnt),
      .dma_rd_gnt_o   (rd_gnt),
      .dma_rd_valid_o (rd_valid),
      .dma_rd_data_o  (rd_data),
      .host_gnt_o     (host_gnt),
      .host_rvalid_o  (host_rvalid),
      .host_rdata_o   (host_rdata)
  );

  // Last cycle's requests and grants
  logic         [NumBanks-1:0] wr_want_q;
  logic         [NumBanks-1:0] rd_want_q;
  logic         [NumBanks-1:0] wr_gnt_q;
  logic         [NumBanks-1:0] rd_gnt_q;
  logic         [BankBits-1:0] wr_oldest_q;
  logic         [BankBits-1:0] rd_oldest_q;
  gj_bank_req_t                host_req_q;
  logic                        host_gnt_q;
  logic                        live_q;

  always_ff @(posedge clk_i) begin
    wr_want_q   <= wr_want_i;
    rd_want_q   <= rd_want_i;
    wr_gnt_q    <= wr_gnt;
    rd_gnt_q    <= rd_gnt;
    wr_oldest_q <= wr_oldest_i;
    rd_oldest_q <= rd_oldest_i;
    host_req_q  <= host_req_i;
    host_gnt_q  <= host_gnt;
    live_q      <= rst_ni;
  end

  // Lost cycles in the terms of the specification, counted here apart from the design
  // A stream loses a cycle when it holds a line that needs a bank and wins none. Its oldest
  // line loses a cycle when it is not granted.
  logic [2:0] wr_lost_q;
  logic [2:0] rd_lost_q;
  logic [2:0] wr_old_lost_q;
  logic [2:0] rd_old_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_lost_q <= '0;
      rd_lost_q <= '0;
      wr_old_lost_q <= '0;
      rd_old_lost_q <= '0;
    end else begin
      wr_lost_q <= wr_want_i != '0 && wr_gnt == '0 ? wr_lost_q + 3'd1 : 3'd0;
      rd_lost_q <= rd_want_i != '0 && rd_gnt == '0 ? rd_lost_q + 3'd1 : 3'd0;
      wr_old_lost_q <= wr_want_i[wr_oldest_i] && !wr_gnt[wr_oldest_i] ? wr_old_lost_q + 3'd1 : 3'd0;
      rd_old_lost_q <= rd_want_i[rd_oldest_i] && !rd_gnt[rd_oldest_i] ? rd_old_lost_q + 3'd1 : 3'd0;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // The streams hold every line until its grant, and the oldest line stays the oldest
  always_comb begin
    if (rst_ni && live_q) begin
      assume ((wr_want_q & ~wr_gnt_q & ~wr_want_i) == '0);
      assume ((rd_want_q & ~rd_gnt_q & ~rd_want_i) == '0);
      if (wr_want_q[wr_oldest_q] && !wr_gnt_q[wr_oldest_q]) assume (wr_oldest_i == wr_oldest_q);
      if (rd_want_q[rd_oldest_q] && !rd_gnt_q[rd_oldest_q]) assume (rd_oldest_i == rd_oldest_q);
      if (host_req_q.valid && !host_gnt_q) assume (host_req_i == host_req_q);
    end
    if (rst_ni && wr_want_i != '0) assume (wr_want_i[wr_oldest_i]);
    if (rst_ni && rd_want_i != '0) assume (rd_want_i[rd_oldest_i]);
  end
`endif

  // One bank cycle in four for the inbound stream, in five for the outbound stream
  assert property (@(posedge clk_i) !rst_ni || wr_lost_q <= 3'd3);
  assert property (@(posedge clk_i) !rst_ni || rd_lost_q <= 3'd4);
  assert property (@(posedge clk_i) !rst_ni || wr_lost_q != 3'd3 || wr_want_i == '0 || wr_gnt != '0);

  // The oldest line loses at most five cycles running, six for the outbound stream
  assert property (@(posedge clk_i) !rst_ni || wr_old_lost_q <= 3'd5);
  assert property (@(posedge clk_i) !rst_ni || rd_old_lost_q <= 3'd6);

  // Grant shape
  assert property (@(posedge clk_i) !rst_ni || (wr_gnt & (wr_gnt - 1'b1)) == '0);
  assert property (@(posedge clk_i) !rst_ni || (rd_gnt & (rd_gnt - 1'b1)) == '0);
  assert property (@(posedge clk_i) !rst_ni || (wr_gnt & ~wr_want_i) == '0);
  assert property (@(posedge clk_i) !rst_ni || (rd_gnt & ~rd_want_i) == '0);
  assert property (@(posedge clk_i) !rst_ni || (wr_gnt & rd_gnt) == '0);

  // A free bank asked for is taken, and a bank used by the threads goes to a stream only by force
  assert property (@(posedge clk_i) !rst_ni || (wr_gnt & thread_bank_i & ~forced_bank) == '0);
  assert property (@(posedge clk_i) !rst_ni || (rd_gnt & thread_bank_i & ~forced_bank) == '0);
  assert property (@(posedge clk_i) !rst_ni || (wr_want_i & ~thread_bank_i & ~forced_bank) == '0 ||
                   wr_gnt != '0);

  // Cover a forced grant of each stream, and of the oldest line while the stream wins others
  cover property (@(posedge clk_i) rst_ni && (wr_gnt & forced_bank) != '0);
  cover property (@(posedge clk_i) rst_ni && (rd_gnt & forced_bank) != '0);
  cover property (@(posedge clk_i) rst_ni && wr_old_lost_q == 3'd5 && wr_lost_q == 3'd0);

endmodule
