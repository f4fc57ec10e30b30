// Product of a row count byte and a stride

module gj_dma_extent #(
    parameter int unsigned StrideBits = 20,
    localparam int unsigned ProductBits = StrideBits + 8
) (
    input  logic [           7:0] count_i,
    input  logic [StrideBits-1:0] stride_i,
    output logic [ProductBits-1:0] product_o
);

  typedef logic [ProductBits-1:0] row_t;

  // The product is built as a carry-save tree ahead of one prefix adder. The multiply operator
  // left a carry chain of most of the clock period after the tree.
  row_t [7:0] rows;
  row_t [5:0] sums;
  row_t [5:0] carries;

  function automatic row_t sum3(row_t a, row_t b, row_t c);
    return a ^ b ^ c;
  endfunction

  function automatic row_t carry3(row_t a, row_t b, row_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // Shift the stride by each set bit of the count
  always_comb begin
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      rows[bit_index] = count_i[bit_index] ? row_t'(stride_i) << bit_index : '0;
    end
  end

  // Reduce eight rows to two in four levels
  assign sums[0]    = sum3(rows[0], rows[1], rows[2]);
  assign carries[0] = carry3(rows[0], rows[1], rows[2]);
  assign sums[1]    = sum3(rows[3], rows[4], rows[5]);
  assign carries[1] = carry3(rows[3], rows[4], rows[5]);

  assign sums[2]    = sum3(sums[0], carries[0], sums[1]);
  assign carries[2] = carry3(sums[0], carries[0], sums[1]);
  assign sums[3]    = sum3(carries[1], rows[6], rows[7]);
  assign carries[3] = carry3(carries[1], rows[6], rows[7]);

  assign sums[4]    = sum3(sums[2], carries[2], sums[3]);
  assign carries[4] = carry3(sums[2], carries[2], sums[3]);

  assign sums[5]    = sum3(sums[4], carries[4], carries[3]);
  assign carries[5] = carry3(sums[4], carries[4], carries[3]);

  /* verilator lint_off PINCONNECTEMPTY */
  // The product fits its width, so the sum has no carry out
  gj_prefix_add #(
      .Width(ProductBits)
  ) u_add (
      .a_i    (sums[5]),
      .b_i    (carries[5]),
      .carry_i(1'b0),
      .sum_o  (product_o),
      .carry_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
