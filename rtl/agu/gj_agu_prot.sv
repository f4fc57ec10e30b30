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
    input  logic       [$clog2(Cfg.dmem_bytes)-1:0]           addr_i,
    input  gj_region_t [     Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output logic                                              fault_o,
    output gj_fault_e                                         cause_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBytes = Cfg.vec_bits / 8;
  localparam int unsigned AddrBits = $clog2(Cfg.dmem_bytes);

  logic       [  AddrBits-1:0] first_byte;
  logic       [  AddrBits-1:0] last_byte;
  logic       [  AddrBits-1:0] span_minus_one;
  logic                        misaligned;
  logic                        first_ok;
  logic                        last_ok;
  gj_region_t [NumRegions-1:0] thread_regions;

  // Pick the thread's regions
  always_comb begin
    thread_regions = regions_i[0];
    for (int t = 1; t < Threads; t++) begin
      if (thread_i == t[ThreadBits-1:0]) begin
        thread_regions = regions_i[t];
      end
    end
  end

  // Size and alignment
  always_comb begin
    span_minus_one = '0;
    misaligned = 1'b0;
    if (vector_i) begin
      span_minus_one = AddrBits'(VecBytes - 1);
      misaligned = addr_i[0];
    end else begin
      unique case (size_i)
        2'd0: span_minus_one = AddrBits'(0);
        2'd1: begin
          span_minus_one = AddrBits'(1);
          misaligned = addr_i[0];
        end
        default: begin
          span_minus_one = AddrBits'(3);
          misaligned = |addr_i[1:0];
        end
      endcase
    end
  end

  // First and last byte, modulo the memory size
  assign first_byte = addr_i;
  assign last_byte  = first_byte + span_minus_one;

  // Look the two bytes up in the enabled regions
  always_comb begin
    first_ok = 1'b0;
    last_ok  = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (thread_regions[r].enable && (store_i ? thread_regions[r].write : thread_regions[r].read)) begin
        if (32'(first_byte) >= thread_regions[r].base && 32'(first_byte) <= thread_regions[r].limit) begin
          first_ok = 1'b1;
        end
        if (32'(last_byte) >= thread_regions[r].base && 32'(last_byte) <= thread_regions[r].limit) begin
          last_ok = 1'b1;
        end
      end
    end
  end

  // Misalignment comes first
  always_comb begin
    fault_o = 1'b1;
    cause_o = FaultMisalign;
    if (!misaligned) begin
      fault_o = !(first_ok && last_ok);
      cause_o = fault_o ? FaultData : FaultNone;
    end
  end

endmodule
