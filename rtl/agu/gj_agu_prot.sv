// Protection and alignment check

module gj_agu_prot
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic       [      ThreadBits-1:0]                 thread_i,
    input  logic                                              store_i,
    input  logic                                              vector_i,
    input  logic       [                 1:0]                 size_i,
    input  logic       [$clog2(Cfg.dmem_bytes)-1:0]           base_i,
    input  logic       [$clog2(Cfg.dmem_bytes)-1:0]           first_offset_i,
    input  logic       [$clog2(Cfg.dmem_bytes)-1:0]           last_offset_i,
    input  gj_region_t [     Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output logic                                              fault_o,
    output gj_fault_e                                         cause_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned AddrBits = $clog2(Cfg.dmem_bytes);
  localparam int unsigned Wide = AddrBits + 2;

  // Carry bits of three rows, one place up and without the top one
  function automatic logic [Wide-2:0] majority(logic [Wide-2:0] x, logic [Wide-2:0] y,
                                               logic [Wide-2:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  gj_region_t [NumRegions-1:0] thread_regions;
  logic       [           1:0] first_low;
  logic                        misaligned;

  // Pick the thread's regions
  always_comb begin
    thread_regions = regions_i[0];
    for (int t = 1; t < Threads; t++) begin
      if (thread_i == t[ThreadBits-1:0]) begin
        thread_regions = regions_i[t];
      end
    end
  end

  // Alignment from the low bits of the first byte
  assign first_low = base_i[1:0] + first_offset_i[1:0];

  always_comb begin
    misaligned = 1'b0;
    if (vector_i) begin
      misaligned = first_low[0];
    end else begin
      unique case (size_i)
        2'd0: misaligned = 1'b0;
        2'd1: misaligned = first_low[0];
        default: misaligned = |first_low[1:0];
      endcase
    end
  end

  // Compare base plus offset with every region bound without forming the address. One row of
  // full adders takes base, offset and the negated bound, and only the carry into the two top
  // bits of their sum is built.
  logic [1:0][AddrBits-1:0] offset;
  logic [1:0]               wrapped;
  logic [1:0]               byte_ok;

  assign offset[0] = first_offset_i;
  assign offset[1] = last_offset_i;

  for (genvar b = 0; b < 2; b++) begin : g_byte
    logic [      Wide-1:0] base_wide;
    logic [      Wide-1:0] offset_wide;
    logic [      Wide-1:0] base_inverse;
    logic [      Wide-1:0] offset_inverse;
    logic [NumRegions-1:0] above_base;
    logic [NumRegions-1:0] below_limit;
    logic [NumRegions-1:0] granted;

    // Widen base and offset by two bits
    assign base_wide      = Wide'(base_i);
    assign offset_wide    = Wide'(offset[b]);
    assign base_inverse   = ~base_wide;
    assign offset_inverse = ~offset_wide;

    // Note whether the byte wraps at the end of the memory
    gj_agu_carry #(
        .Width(AddrBits)
    ) u_wrap (
        .a_i    (base_i),
        .b_i    (offset[b]),
        .carry_i(1'b0),
        .carry_o(wrapped[b])
    );

    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      logic [Wide-1:0] lower_bound;
      logic [Wide-1:0] upper_bound;
      logic [Wide-1:0] low_sum;
      logic [Wide-1:0] low_carry;
      logic [Wide-1:0] high_sum;
      logic [Wide-1:0] high_carry;
      logic [     1:0] low_top;
      logic [     1:0] high_top;
      logic            low_into_top;
      logic            high_into_top;
      logic            base_out;
      logic            limit_out;

      // Bounds above the memory never match a byte, or always do
      assign base_out  = |thread_regions[r].base[31:AddrBits];
      assign limit_out = |thread_regions[r].limit[31:AddrBits];

      assign lower_bound = ~Wide'(thread_regions[r].base[AddrBits-1:0]);
      assign upper_bound = Wide'(thread_regions[r].limit[AddrBits-1:0]);

      // Add base, offset and minus the region base, plus one from the carry in
      assign low_sum = base_wide ^ offset_wide ^ lower_bound;
      assign low_carry = {
        majority(base_wide[Wide-2:0], offset_wide[Wide-2:0], lower_bound[Wide-2:0]), 1'b0
      };

      // Add the region limit, minus the base and minus the offset, plus one from the free low
      // carry bit and one from the carry in
      assign high_sum = upper_bound ^ base_inverse ^ offset_inverse;
      assign high_carry = {
        majority(upper_bound[Wide-2:0], base_inverse[Wide-2:0], offset_inverse[Wide-2:0]), 1'b1
      };

      gj_agu_carry #(
          .Width(AddrBits)
      ) u_low (
          .a_i    (low_sum[AddrBits-1:0]),
          .b_i    (low_carry[AddrBits-1:0]),
          .carry_i(1'b1),
          .carry_o(low_into_top)
      );

      gj_agu_carry #(
          .Width(AddrBits)
      ) u_high (
          .a_i    (high_sum[AddrBits-1:0]),
          .b_i    (high_carry[AddrBits-1:0]),
          .carry_i(1'b1),
          .carry_o(high_into_top)
      );

      // Finish the two top bits of each difference
      assign low_top = low_sum[Wide-1:AddrBits] + low_carry[Wide-1:AddrBits] + 2'(low_into_top);
      assign high_top = high_sum[Wide-1:AddrBits] + high_carry[Wide-1:AddrBits]
          + 2'(high_into_top);

      // A wrapped byte lies one memory size below the sum, so its tests move by that much
      assign above_base[r] = !base_out && !low_top[1] && (!wrapped[b] || low_top[0]);
      assign below_limit[r] = limit_out || !high_top[1] || (wrapped[b] && high_top[0]);
      assign granted[r] = thread_regions[r].enable
          && (store_i ? thread_regions[r].write : thread_regions[r].read);
    end

    assign byte_ok[b] = |(granted & above_base & below_limit);
  end

  // Misalignment comes first
  always_comb begin
    fault_o = 1'b1;
    cause_o = FaultMisalign;
    if (!misaligned) begin
      fault_o = !(&byte_ok);
      cause_o = fault_o ? FaultData : FaultNone;
    end
  end

endmodule
