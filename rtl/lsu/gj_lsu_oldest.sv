// LSU oldest-first selection

module gj_lsu_oldest #(
    parameter int unsigned Width    = 16,
    parameter bit          Ranked   = 1'b0,
    parameter int unsigned RankBits = 1
) (
    input  logic [Width-1:0]               req_i,
    input  logic [Width-1:0][   Width-1:0] older_i,
    output logic [Width-1:0]               first_o,
    output logic [Width-1:0][RankBits-1:0] rank_o
);

  // Row i of older_i flags the requesters that are older than requester i
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      first_o[i] = req_i[i] && !(|(req_i & older_i[i]));
    end
  end

  // Count the older requesters only where the ranks are used
  // The rank keeps only its low RankBits bits, so a count that does not fit wraps to a low rank.
  if (Ranked) begin : g_rank
    always_comb begin
      for (int i = 0; i < Width; i++) begin
        rank_o[i] = RankBits'($countones(req_i & older_i[i]));
      end
    end
  end else begin : g_no_rank
    assign rank_o = '0;
  end

endmodule
