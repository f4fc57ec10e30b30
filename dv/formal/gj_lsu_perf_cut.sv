// Empty replay counters for the load-store proofs

// The counters need eight entries or more, and no property reads them.
/* verilator lint_off UNUSEDSIGNAL */

module gj_lsu_perf
  import gj_pkg::*;
#(
    parameter gj_cfg_t     Cfg      = GjLargeCfg,
    parameter type         span_t   = logic,
    parameter type         record_t = logic,
    parameter int unsigned WaitBits = 16
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              perf_clear_i,
    input  span_t        [                       1:0]                         new_span_i,
    input  gj_bank_req_t [              NumBanks-1:0]                         dma_wr_req_i,
    input  gj_bank_req_t [              NumBanks-1:0]                         dma_rd_req_i,
    input  gj_bank_req_t                                                      host_req_i,
    input  record_t      [Cfg.threads*MemCredits-1:0]                         entry_i,
    input  logic         [              NumBanks-1:0]                         head_valid_i,
    input  logic         [              NumBanks-1:0][$clog2(Cfg.threads*MemCredits+1)-1:0] queue_count_i,
    input  logic         [                       1:0]                         new_req_i,
    input  logic         [                       1:0]                         alloc_i,
    input  logic         [Cfg.threads*MemCredits-1:0]                         replay_done_i,
    output gj_lsu_perf_t                                                      perf_o
);

  assign perf_o = '0;

endmodule
