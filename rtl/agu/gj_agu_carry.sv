// Carry out of a sum

module gj_agu_carry #(
    parameter int unsigned Width = 20
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic             carry_o
);

  localparam int unsigned Leaves = 1 << $clog2(Width);

  // Merge generate and propagate in a binary tree, node k over nodes 2k + 1 (high) and 2k
  // (low). The nodes are kept, because synthesis otherwise folds the tree into a ripple chain
  // wherever its own estimate shows time to spare.
  (* keep *) logic [2*Leaves-1:1] node_generate;
  /* verilator lint_off UNUSEDSIGNAL */
  // The propagate of a node on the low edge of the tree is not read
  (* keep *) logic [2*Leaves-1:2] node_propagate;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form the leaves, the carry in folded into bit 0 and the padding passing the carry on
  for (genvar i = 0; i < Leaves; i++) begin : g_leaf
    if (i == 0) begin : g_first
      assign node_generate[Leaves] = (a_i[0] & b_i[0]) | ((a_i[0] ^ b_i[0]) & carry_i);
      assign node_propagate[Leaves] = a_i[0] ^ b_i[0];
    end else if (i < Width) begin : g_bit
      assign node_generate[Leaves+i] = a_i[i] & b_i[i];
      assign node_propagate[Leaves+i] = a_i[i] ^ b_i[i];
    end else begin : g_pad
      assign node_generate[Leaves+i] = 1'b0;
      assign node_propagate[Leaves+i] = 1'b1;
    end
  end

  // Merge pairs up to the root
  for (genvar k = 1; k < Leaves; k++) begin : g_node
    assign node_generate[k] = node_generate[2*k+1] | (node_propagate[2*k+1] & node_generate[2*k]);
    if (k > 1) begin : g_pass
      assign node_propagate[k] = node_propagate[2*k+1] & node_propagate[2*k];
    end
  end

  assign carry_o = node_generate[1];

endmodule
