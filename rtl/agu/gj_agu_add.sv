// Sum with a prefix carry tree

module gj_agu_add (
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] sum_o
);

  localparam int unsigned Levels = 5;

  // Build the carries as a Kogge-Stone tree. The levels are kept, because synthesis otherwise
  // folds the tree into a ripple chain wherever its own estimate shows time to spare.
  logic [31:0] propagated;
  (* keep *) logic [Levels:0][31:0] group_generate;
  (* keep *) logic [Levels-1:0][31:0] group_propagate;

  assign propagated = a_i ^ b_i;
  assign group_generate[0] = a_i & b_i;
  assign group_propagate[0] = propagated;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Span = 1 << level;

    for (genvar i = 0; i < 32; i++) begin : g_bit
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

  assign sum_o = propagated ^ {group_generate[Levels][30:0], 1'b0};

endmodule
