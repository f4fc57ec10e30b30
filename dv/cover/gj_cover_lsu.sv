// Cover points at the load-store unit ports

module gj_cover_lsu
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input gj_mreq_t     [              1:0]      mreq_i,
    input gj_mdest_t    [              1:0]      mloss_i,
    input gj_mdest_t    [   ReturnLanes-1:0]     mland_i,
    input gj_lane_t     [   ReturnLanes-1:0]     lane_i,
    input logic         [   Cfg.threads-1:0]     replay_empty_i,
    input gj_bank_req_t                          dma_wr_req_i,
    input logic                                  dma_wr_gnt_i,
    input gj_bank_req_t                          dma_rd_req_i,
    input logic                                  dma_rd_gnt_i,
    input gj_bank_req_t                          host_req_i,
    input logic                                  host_gnt_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBytes = Cfg.vec_bits / 8;
  localparam int unsigned OffsetBits = $clog2(VecBytes);
  localparam int unsigned AddrBits = $clog2(Cfg.dmem_bytes);
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [AddrBits:0] span_addr_t;

  // Byte span of a request, its end one past the last byte and not wrapped
  function automatic span_addr_t first_byte(input gj_mreq_t req);
    return {1'b0, req.addr[AddrBits-1:0]};
  endfunction

  function automatic span_addr_t past_end(input gj_mreq_t req);
    int unsigned bytes;
    bytes = req.vector ? VecBytes : (req.size == 2'd0 ? 1 : req.size == 2'd1 ? 2 : 4);
    return first_byte(req) + span_addr_t'(bytes);
  endfunction

  function automatic logic live(input gj_mreq_t req);
    return req.valid && req.exec;
  endfunction

  function automatic logic unaligned(input gj_mreq_t req);
    return live(req) && req.vector && req.addr[OffsetBits-1:0] != '0;
  endfunction

  function automatic logic wraps(input gj_mreq_t req);
    return live(req) && req.vector && past_end(req) > span_addr_t'(Cfg.dmem_bytes);
  endfunction

  function automatic logic overlaps(input gj_mreq_t a, input gj_mreq_t b);
    return first_byte(a) < past_end(b) && first_byte(b) < past_end(a);
  endfunction

  function automatic logic covers(input gj_mreq_t outer, input gj_mreq_t inner);
    return first_byte(outer) <= first_byte(inner) && past_end(inner) <= past_end(outer);
  endfunction

  function automatic logic [BankBits-1:0] bank_of_req(input gj_mreq_t req);
    return req.addr[OffsetBits+:BankBits];
  endfunction

  function automatic logic lost(input gj_mreq_t req, input int unsigned slot);
    return mloss_i[slot].valid && mloss_i[slot].thread == req.thread;
  endfunction

  // Requests of one bundle, in encoded order
  gj_mreq_t older, younger;
  logic     older_slot, same_bundle;

  assign older_slot = mreq_i[0].enc_m1;
  assign older = mreq_i[older_slot];
  assign younger = mreq_i[!older_slot];
  assign same_bundle = live(mreq_i[0]) && live(mreq_i[1]) && mreq_i[0].thread == mreq_i[1].thread;

  // Accesses of either request slot
  logic [1:0] unaligned_loads, unaligned_stores, wrap_loads, wrap_stores, unaligned_lost;
  logic [1:0] byte_stores, half_stores;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      unaligned_loads[slot] = unaligned(mreq_i[slot]) && !mreq_i[slot].store;
      unaligned_stores[slot] = unaligned(mreq_i[slot]) && mreq_i[slot].store;
      wrap_loads[slot] = wraps(mreq_i[slot]) && !mreq_i[slot].store;
      wrap_stores[slot] = wraps(mreq_i[slot]) && mreq_i[slot].store;
      unaligned_lost[slot] = unaligned_loads[slot] && mloss_i[slot].valid;
      byte_stores[slot] = live(mreq_i[slot]) && mreq_i[slot].store && !mreq_i[slot].vector
                       && mreq_i[slot].size == 2'd0;
      half_stores[slot] = live(mreq_i[slot]) && mreq_i[slot].store && !mreq_i[slot].vector
                       && mreq_i[slot].size == 2'd1;
    end
  end

  // Unaligned accesses and wrap at the top of memory
  unaligned_load: cover property (@(posedge clk_i) disable iff (!rst_ni) |unaligned_loads);
  unaligned_store: cover property (@(posedge clk_i) disable iff (!rst_ni) |unaligned_stores);
  wrap_load: cover property (@(posedge clk_i) disable iff (!rst_ni) |wrap_loads);
  wrap_store: cover property (@(posedge clk_i) disable iff (!rst_ni) |wrap_stores);
  unaligned_load_lost: cover property (@(posedge clk_i) disable iff (!rst_ni) |unaligned_lost);

  // Partial stores
  byte_store: cover property (@(posedge clk_i) disable iff (!rst_ni) |byte_stores);
  half_store: cover property (@(posedge clk_i) disable iff (!rst_ni) |half_stores);

  // Same-bundle order and forwarding
  bundle_store_then_load: cover property (@(posedge clk_i) disable iff (!rst_ni)
    same_bundle && older.store && !younger.store && overlaps(older, younger));
  bundle_load_then_store: cover property (@(posedge clk_i) disable iff (!rst_ni)
    same_bundle && !older.store && younger.store && overlaps(older, younger));
  bundle_store_then_store: cover property (@(posedge clk_i) disable iff (!rst_ni)
    same_bundle && older.store && younger.store && overlaps(older, younger));
  bundle_forward: cover property (@(posedge clk_i) disable iff (!rst_ni)
    same_bundle && older.store && !younger.store && covers(older, younger)
    && !lost(younger, !older_slot));
  bundle_older_load_lost: cover property (@(posedge clk_i) disable iff (!rst_ni)
    same_bundle && !older.store && younger.store && overlaps(older, younger)
    && lost(older, older_slot));
  bundle_one_lost: cover property (@(posedge clk_i) disable iff (!rst_ni)
    same_bundle && (mloss_i[0].valid || mloss_i[1].valid));

  // Last store of each thread, for forwarding from the replay buffer
  gj_mreq_t [Threads-1:0]      last_store_q;
  logic     [Threads-1:0][2:0] store_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_store_q <= '0;
      store_age_q  <= '1;
    end else begin
      for (int t = 0; t < Threads; t++)
        if (store_age_q[t] != '1) store_age_q[t] <= store_age_q[t] + 3'd1;
      for (int slot = 0; slot < 2; slot++) begin
        if (live(mreq_i[slot]) && mreq_i[slot].store && mreq_i[slot].thread < Threads) begin
          last_store_q[mreq_i[slot].thread] <= mreq_i[slot];
          store_age_q[mreq_i[slot].thread]  <= '0;
        end
      end
    end
  end

  // A new load that a recent store of its thread covers while the thread holds entries
  logic buffer_forward;
  logic store_then_load_replaying;

  always_comb begin
    buffer_forward = 1'b0;
    store_then_load_replaying = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (live(mreq_i[slot]) && !mreq_i[slot].store && mreq_i[slot].thread < Threads
          && store_age_q[mreq_i[slot].thread] < 3'd4
          && !replay_empty_i[mreq_i[slot].thread]) begin
        if (covers(last_store_q[mreq_i[slot].thread], mreq_i[slot]) && !lost(mreq_i[slot], slot))
          buffer_forward = 1'b1;
        if (last_store_q[mreq_i[slot].thread].addr[AddrBits-1:OffsetBits]
            == mreq_i[slot].addr[AddrBits-1:OffsetBits])
          store_then_load_replaying = 1'b1;
      end
    end
  end

  buffer_forward_load: cover property (@(posedge clk_i) disable iff (!rst_ni) buffer_forward);
  cc_replay_store_then_load: cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_then_load_replaying);

  // Two loads to one register, the first lost. The younger load waits in
  // issue until the lost one lands, so each thread's latest loss is held
  // until a later load to the same register reaches EX2.
  gj_mdest_t [Threads-1:0] lost_q;
  logic                    load_after_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++)
        if (live(mreq_i[slot]) && !mreq_i[slot].store)
          for (int t = 0; t < Threads; t++)
            if (lost_q[t].valid && mreq_i[slot].thread == lost_q[t].thread
                && mreq_i[slot].vector == lost_q[t].vector
                && mreq_i[slot].dest == lost_q[t].dest)
              lost_q[t].valid <= 1'b0;
      for (int slot = 0; slot < 2; slot++)
        if (mloss_i[slot].valid) lost_q[mloss_i[slot].thread] <= mloss_i[slot];
    end
  end

  always_comb begin
    load_after_lost = 1'b0;
    for (int slot = 0; slot < 2; slot++)
      for (int t = 0; t < Threads; t++)
        if (live(mreq_i[slot]) && !mreq_i[slot].store && lost_q[t].valid
            && mreq_i[slot].thread == lost_q[t].thread
            && mreq_i[slot].vector == lost_q[t].vector
            && mreq_i[slot].dest == lost_q[t].dest)
          load_after_lost = 1'b1;
  end

  sr1_lost_load_then_load: cover property (@(posedge clk_i) disable iff (!rst_ni) load_after_lost);

  // Replays and return lanes
  replay_load_lands: cover property (@(posedge clk_i) disable iff (!rst_ni)
    mland_i[0].valid || mland_i[1].valid || mland_i[2].valid || mland_i[3].valid);
  four_lanes: cover property (@(posedge clk_i) disable iff (!rst_ni)
    lane_i[0].valid && lane_i[1].valid && lane_i[2].valid && lane_i[3].valid);
  replay_and_new_load_land: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (mland_i[0].valid || mland_i[1].valid) && live(mreq_i[0]) && !mreq_i[0].store
    && !mloss_i[0].valid);

  // Bank arbitration against the oldest line of each DMA stream and the host
  logic write_waits, read_waits, host_waits;
  logic new_on_write_bank, new_on_host_bank;

  assign write_waits = dma_wr_req_i.valid && !dma_wr_gnt_i;
  assign read_waits = dma_rd_req_i.valid && !dma_rd_gnt_i;
  assign host_waits = host_req_i.valid && !host_gnt_i;
  assign new_on_write_bank = live(mreq_i[0]) && bank_of_req(mreq_i[0]) == dma_wr_req_i.line[BankBits-1:0]
                          || live(mreq_i[1]) && bank_of_req(mreq_i[1]) == dma_wr_req_i.line[BankBits-1:0];
  assign new_on_host_bank = live(mreq_i[0]) && bank_of_req(mreq_i[0]) == host_req_i.line[BankBits-1:0]
                         || live(mreq_i[1]) && bank_of_req(mreq_i[1]) == host_req_i.line[BankBits-1:0];

  dma_write_loses_to_new_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_waits && new_on_write_bank);
  dma_read_loses: cover property (@(posedge clk_i) disable iff (!rst_ni) read_waits);
  host_loses_to_new_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
    host_waits && new_on_host_bank);
  dma_write_wins_fourth_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_waits [*3] ##1 (dma_wr_req_i.valid && dma_wr_gnt_i));
  dma_read_wins_fourth_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_waits [*3] ##1 (dma_rd_req_i.valid && dma_rd_gnt_i));
  dma_wins_over_new_access: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_waits [*3] ##1 (dma_wr_req_i.valid && dma_wr_gnt_i && new_on_write_bank));
  dma_wins_over_replays: cover property (@(posedge clk_i) disable iff (!rst_ni)
    write_waits [*3] ##1 (dma_wr_req_i.valid && dma_wr_gnt_i && !(&replay_empty_i)));
  dma_streams_bound_together: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (write_waits && read_waits && dma_wr_req_i.line[BankBits-1:0] == dma_rd_req_i.line[BankBits-1:0]) [*3]
    ##1 (dma_wr_gnt_i && read_waits));
  host_wins_sixteenth_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
    host_waits [*15] ##1 (host_req_i.valid && host_gnt_i));

  // Reset of the unit in mid-traffic and the first cycle after it
  reset_with_new_access: cover property (@(posedge clk_i)
    rst_ni && (mreq_i[0].valid || mreq_i[1].valid) ##1 !rst_ni);
  reset_with_replays: cover property (@(posedge clk_i) rst_ni && !(&replay_empty_i) ##1 !rst_ni);
  reset_with_dma_or_host: cover property (@(posedge clk_i)
    rst_ni && (dma_wr_req_i.valid || dma_rd_req_i.valid || host_req_i.valid) ##1 !rst_ni);
  access_after_reset: cover property (@(posedge clk_i)
    !rst_ni ##1 rst_ni && (mreq_i[0].valid || mreq_i[1].valid || dma_wr_req_i.valid
                           || dma_rd_req_i.valid || host_req_i.valid));

endmodule

bind gj_lsu gj_cover_lsu #(
    .Cfg(Cfg)
) u_cover_lsu (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mreq_i        (mreq_i),
    .mloss_i       (loss_now),
    .mland_i       (land_now),
    .lane_i        (lane_o),
    .replay_empty_i(replay_empty_o),
    .dma_wr_req_i  (dma_wr_req_i[dma_wr_oldest_i]),
    .dma_wr_gnt_i  (dma_wr_gnt_o[dma_wr_oldest_i]),
    .dma_rd_req_i  (dma_rd_req_i[dma_rd_oldest_i]),
    .dma_rd_gnt_i  (dma_rd_gnt_o[dma_rd_oldest_i]),
    .host_req_i    (host_req_i),
    .host_gnt_i    (host_gnt_o)
);
