// Sum with a prefix carry tree

module gj_prefix_add #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o,
    output logic             carry_o
);

  localparam int unsigned Levels = $clog2(Width);

  // Build the carries as a Kogge-Stone tree. The levels are kept, because synthesis otherwise
  // folds the tree into a ripple chain wherever its own estimate shows time to spare.
  logic [Width-1:0] generated;
  logic [Width-1:0] propagated;
  (* keep *) logic [Levels:0][Width-1:0] group_generate;
  (* keep *) logic [Levels-1:0][Width-1:0] group_propagate;

  assign generated = a_i & b_i;
  assign propagated = a_i ^ b_i;
  assign group_generate[0] = {generated[Width-1:1], generated[0] | (propagated[0] & carry_i)};
  assign group_propagate[0] = propagated;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Span = 1 << level;

    for (genvar i = 0; i < Width; i++) begin : g_bit
      if (i >= Span) begin : g_merge
        assign group_generate[level+1][i] = group_generate[level][i]
            | (group_propagate[level][i] & group_generate[level][i-Span]);
      end else begin : g_pass
        assign group_generate[level+1][i] = group_generate[level][i];
      end

      if (level + 1 < Levels && i >= Span) begin : g_span
        assign group_propagate[level+1][i] = group_propagate[level][i]
            & group_propagate[level][i-Span];
      end else if (level + 1 < Levels) begin : g_low
        assign group_propagate[level+1][i] = group_propagate[level][i];
      end
    end
  end

  assign sum_o   = propagated ^ {group_generate[Levels][Width-2:0], carry_i};
  assign carry_o = group_generate[Levels][Width-1];

endmodule
