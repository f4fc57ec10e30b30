// DMA line protection check

module gj_dma_prot
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    // The execute permission does not apply to the DMA
    /* verilator lint_off UNUSEDSIGNAL */
    input  gj_region_t [Cfg.threads-1:0][NumRegions-1:0] regions_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ ThreadBits-1:0]                 thread_i,
    input  logic       [   LineBits-1:0]                 line_i,
    input  logic                                         write_i,
    output logic                                         allowed_o
);

  localparam int unsigned OffBits = $clog2(Cfg.vec_bits / 8);

  gj_region_t [NumRegions-1:0] thread_regions;
  logic       [          31:0] first_byte;
  logic       [          31:0] last_byte;

  // Select the thread's regions, none for a thread the build does not have
  always_comb begin
    thread_regions = '0;
    for (int t = 0; t < Cfg.threads; t++) begin
      if (thread_i == ThreadBits'(t)) thread_regions = regions_i[t];
    end
  end

  assign first_byte = 32'({line_i, OffBits'(0)});
  assign last_byte  = 32'({line_i, {OffBits{1'b1}}});

  // Allow the line when one granting region holds all of its bytes
  always_comb begin
    allowed_o = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (thread_regions[r].enable && (write_i ? thread_regions[r].write : thread_regions[r].read) &&
          first_byte >= thread_regions[r].base && last_byte <= thread_regions[r].limit) begin
        allowed_o = 1'b1;
      end
    end
  end

endmodule
