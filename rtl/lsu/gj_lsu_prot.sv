// LSU protection and alignment check

module gj_lsu_prot
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  gj_mreq_t                                     mreq_i,
    input  gj_region_t [Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output gj_mfault_t                                   mfault_o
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
      if (mreq_i.thread == t[ThreadBits-1:0]) begin
        thread_regions = regions_i[t];
      end
    end
  end

  // Size and alignment
  always_comb begin
    span_minus_one = '0;
    misaligned = 1'b0;
    if (mreq_i.vector) begin
      span_minus_one = AddrBits'(VecBytes - 1);
      misaligned = mreq_i.addr[0];
    end else begin
      unique case (mreq_i.size)
        2'd0: span_minus_one = AddrBits'(0);
        2'd1: begin
          span_minus_one = AddrBits'(1);
          misaligned = mreq_i.addr[0];
        end
        default: begin
          span_minus_one = AddrBits'(3);
          misaligned = |mreq_i.addr[1:0];
        end
      endcase
    end
  end

  // First and last byte, modulo the memory size
  assign first_byte = mreq_i.addr[AddrBits-1:0];
  assign last_byte  = first_byte + span_minus_one;

  // Look the two bytes up in the enabled regions
  always_comb begin
    first_ok = 1'b0;
    last_ok  = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (thread_regions[r].enable
          && (mreq_i.store ? thread_regions[r].write : thread_regions[r].read)) begin
        if (32'(first_byte) >= thread_regions[r].base && 32'(first_byte) <= thread_regions[r].limit) begin
          first_ok = 1'b1;
        end
        if (32'(last_byte) >= thread_regions[r].base && 32'(last_byte) <= thread_regions[r].limit) begin
          last_ok = 1'b1;
        end
      end
    end
  end

  // Report; misalignment comes first
  always_comb begin
    mfault_o = '0;
    mfault_o.thread = mreq_i.thread;
    if (mreq_i.valid && mreq_i.exec) begin
      if (misaligned) begin
        mfault_o.valid = 1'b1;
        mfault_o.cause = FaultMisalign;
      end else if (!(first_ok && last_ok)) begin
        mfault_o.valid = 1'b1;
        mfault_o.cause = FaultData;
      end
    end
  end

endmodule
