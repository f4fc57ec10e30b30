// Circular and bit-reversed post-update of one pair of sources

module gj_agu_step #(
    parameter int unsigned RevBits = 18
) (
    input  logic [       31:0] base_i,
    input  logic [       31:0] modifier_i,
    input  logic [RevBits-1:0] window_i,
    output logic [       31:0] circular_o,
    output logic [       31:0] bitrev_o
);

  localparam int unsigned OffsetBits = RevBits + 2;

  logic [   RevBits-1:0] length;
  logic [   RevBits-1:0] masked;
  logic [OffsetBits-1:0] step;
  logic [OffsetBits-1:0] offset;
  logic [OffsetBits-1:0] above;
  logic [   RevBits-1:0] below;
  logic [   RevBits-1:0] wrapped;

  assign length = {modifier_i[31:16], 2'b00};
  assign masked = base_i[RevBits-1:0] & window_i;
  assign step   = OffsetBits'({{16{modifier_i[15]}}, modifier_i[15:0]});

  // Reduce the three terms of above and below to two rows each, the length of above
  // complemented with its one as the carry in
  logic [OffsetBits-1:0] above_x;
  logic [OffsetBits-1:0] above_y;
  logic [OffsetBits-1:0] above_z;
  logic [OffsetBits-1:0] above_sum;
  logic [OffsetBits-1:0] above_carry;
  logic [   RevBits-1:0] below_sum;
  logic [   RevBits-1:0] below_carry;

  assign above_x = OffsetBits'(masked);
  assign above_y = step;
  assign above_z = ~OffsetBits'(length);
  assign above_sum = above_x ^ above_y ^ above_z;
  assign above_carry = ((above_x & above_y) | (above_x & above_z) | (above_y & above_z)) << 1;
  assign below_sum = masked ^ step[RevBits-1:0] ^ length;
  assign below_carry = ((masked & step[RevBits-1:0]) | (masked & length)
      | (step[RevBits-1:0] & length)) << 1;

  // Add on kept carry trees, so that a late bypassed base still meets the cycle
  /* verilator lint_off PINCONNECTEMPTY */
  // The sums wrap and have no carry out
  gj_prefix_add #(
      .Width(OffsetBits)
  ) u_offset_add (
      .a_i    (OffsetBits'(masked)),
      .b_i    (step),
      .carry_i(1'b0),
      .sum_o  (offset),
      .carry_o()
  );

  gj_prefix_add #(
      .Width(OffsetBits)
  ) u_above_add (
      .a_i    (above_sum),
      .b_i    (above_carry),
      .carry_i(1'b1),
      .sum_o  (above),
      .carry_o()
  );

  gj_prefix_add #(
      .Width(RevBits)
  ) u_below_add (
      .a_i    (below_sum),
      .b_i    (below_carry),
      .carry_i(1'b0),
      .sum_o  (below),
      .carry_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Correct the offset once
  always_comb begin
    if (offset[OffsetBits-1]) begin
      wrapped = below;
    end else if (!above[OffsetBits-1]) begin
      wrapped = above[RevBits-1:0];
    end else begin
      wrapped = offset[RevBits-1:0];
    end
  end

  assign circular_o = {
    base_i[31:RevBits], (base_i[RevBits-1:0] & ~window_i) | (wrapped & window_i)
  };

  // Add the reversed base and step, so that the carry runs from the top bit down
  logic [RevBits-1:0] reversed_base;
  logic [RevBits-1:0] reversed_step;
  logic [RevBits-1:0] reversed_sum;
  logic [RevBits-1:0] low;

  always_comb begin
    for (int i = 0; i < RevBits; i++) begin
      reversed_base[i] = base_i[RevBits-1-i];
      reversed_step[i] = step[RevBits-1-i];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The reversed sum wraps and has no carry out
  gj_prefix_add #(
      .Width(RevBits)
  ) u_reversed_add (
      .a_i    (reversed_base),
      .b_i    (reversed_step),
      .carry_i(1'b0),
      .sum_o  (reversed_sum),
      .carry_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int i = 0; i < RevBits; i++) begin
      low[i] = reversed_sum[RevBits-1-i];
    end
  end

  assign bitrev_o = {base_i[31:RevBits], low};

endmodule
