// Round-robin arbiter property testbench

module tb_rr_arb_props;

  localparam int unsigned NumSizes = 2;
  localparam int unsigned Sizes[NumSizes] = '{3, 5};

  int unsigned longest[NumSizes];

  `include "dv/formal/tb_props_bench.svh"

  for (genvar n = 0; n < NumSizes; n++) begin : g_size
    localparam int unsigned N = Sizes[n];

    logic [N-1:0] req;
    logic         advance;

    gj_rr_arb_props #(
        .N(N)
    ) u_props (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req),
        .advance_i(advance)
    );

    // Hold most requests until granted, add and drop some at random
    always @(negedge clk_i) begin
      for (int i = 0; i < N; i++) begin
        if (!rst_ni) begin
          req[i] = 1'b0;
        end else if (req[i] && u_props.gnt[i] && advance) begin
          req[i] = $urandom_range(0, 99) < 60;
        end else if (req[i]) begin
          req[i] = $urandom_range(0, 99) < 98;
        end else begin
          req[i] = $urandom_range(0, 99) < 40;
        end
      end
      advance = $urandom_range(0, 99) < 80;
    end

    // Track the longest wait seen
    always @(posedge clk_i) begin
      for (int i = 0; i < N; i++) begin
        if (rst_ni && 32'(u_props.passed_q[i]) > longest[n]) longest[n] = 32'(u_props.passed_q[i]);
      end
    end
  end

  // The longest wait must reach its bound
  initial begin
    logic enough;
    wait (done);
    enough = 1'b1;
    for (int n = 0; n < NumSizes; n++) begin
      $display("N %0d: longest wait %0d grants to others", Sizes[n], longest[n]);
      if (longest[n] != Sizes[n] - 1) enough = 1'b0;
    end
    u_bench.finish(enough, "the longest wait missed its bound at some size");
  end

endmodule
