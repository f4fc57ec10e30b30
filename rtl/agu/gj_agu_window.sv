// Circular window of a modifier

module gj_agu_window #(
    parameter int unsigned RevBits = 18
) (
    input  logic [       15:0] length_i,
    output logic [RevBits-1:0] window_o
);

  // Test each bit of the window against the length field alone instead of smearing the length
  // minus one. Bit i is set when four times the length exceeds 2^i, and a length of 0 opens the
  // whole window as the wrapped decrement does. The compares are flat, so the window is ready
  // early even from a late operand.
  logic zero;

  assign zero = length_i == '0;

  always_comb begin
    window_o = '1;
    for (int i = 2; i < RevBits; i++) begin
      logic above;
      logic at;
      above = (length_i >> (i - 1)) != '0;
      at = length_i[i-2] && (length_i & ((16'd1 << (i - 2)) - 16'd1)) != '0;
      window_o[i] = zero || above || at;
    end
  end

endmodule
