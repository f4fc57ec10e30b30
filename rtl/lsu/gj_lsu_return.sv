// LSU load return lanes

module gj_lsu_return
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg        = GjLargeCfg,
    parameter type     record_t   = logic,
    parameter type     lane_ctl_t = logic,
    localparam int unsigned EntrySpan = 2 ** $clog2(Cfg.threads * MemCredits)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  lane_ctl_t [           ReturnLanes-1:0]                   claim_i,
    input  logic      [                       1:0][Cfg.vec_bits-1:0] fwd_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The merge reads an entry's data only
    input  record_t   [             EntrySpan-1:0]                   entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [              NumBanks-1:0][Cfg.vec_bits-1:0] ram_rdata_i,
    output gj_lane_t  [           ReturnLanes-1:0]                   lane_o,
    output gj_lane_t  [           ReturnLanes-1:0]                   lane_next_o,
    output logic      [           ReturnLanes-1:0][Cfg.vec_bits-1:0] lane_data_o
);

  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned VecBytes = VecBits / 8;

  typedef logic [VecBits-1:0] data_t;

  lane_ctl_t [ReturnLanes-1:0] ex3_q;
  lane_ctl_t [ReturnLanes-1:0] ex4_q;
  data_t     [ReturnLanes-1:0] ex4_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex3_q <= '0;
      ex4_q <= '0;
    end else begin
      ex3_q <= claim_i;
      ex4_q <= ex3_q;
    end
  end

  // EX3: take forwarded store data while its source still holds it
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < ReturnLanes; l++) begin
      if (ex3_q[l].valid) ex4_base_q[l] <= ex3_q[l].from_slot ? fwd_data_i[ex3_q[l].slot] : '0;
    end
  end

  // EX4: merge bank data over what the entry or the forwarding store holds
  data_t [ReturnLanes-1:0] merged;

  always_comb begin
    for (int l = 0; l < ReturnLanes; l++) begin
      merged[l] = ex4_q[l].from_entry ? entry_i[ex4_q[l].entry].data : ex4_base_q[l];
      for (int k = 0; k < VecBytes; k++) begin
        if (ex4_q[l].use0 && ex4_q[l].mask0[k])
          merged[l][8*k+:8] = ram_rdata_i[ex4_q[l].bank0][8*k+:8];
        if (ex4_q[l].use1 && ex4_q[l].mask1[k])
          merged[l][8*k+:8] = ram_rdata_i[ex4_q[l].bank1][8*k+:8];
      end
    end
  end

  // Align to the destination and extend scalars
  data_t [ReturnLanes-1:0] aligned;

  always_comb begin
    for (int l = 0; l < ReturnLanes; l++) begin
      data_t rotated;
      rotated = data_t'({merged[l], merged[l]} >> (8 * int'(ex4_q[l].off)));
      aligned[l] = rotated;
      if (!ex4_q[l].vector) begin
        aligned[l] = '0;
        unique case (ex4_q[l].size)
          2'd0: aligned[l][31:0] = {{24{ex4_q[l].sign && rotated[7]}}, rotated[7:0]};
          2'd1: aligned[l][31:0] = {{16{ex4_q[l].sign && rotated[15]}}, rotated[15:0]};
          default: aligned[l][31:0] = rotated[31:0];
        endcase
      end
    end
  end

  // Lane tags of the next cycle, for bypass selects decoded a cycle ahead
  always_comb begin
    for (int l = 0; l < ReturnLanes; l++) begin
      lane_next_o[l] = '{
          valid: ex4_q[l].valid,
          thread: ex4_q[l].thread,
          vector: ex4_q[l].vector,
          idx: ex4_q[l].dest
      };
    end
  end

  // Lane write ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_o <= '0;
    end else begin
      for (int l = 0; l < ReturnLanes; l++) begin
        lane_o[l].valid <= ex4_q[l].valid;
        lane_o[l].thread <= ex4_q[l].thread;
        lane_o[l].vector <= ex4_q[l].vector;
        lane_o[l].idx <= ex4_q[l].dest;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < ReturnLanes; l++) begin
      if (ex4_q[l].valid) lane_data_o[l] <= aligned[l];
    end
  end

endmodule
