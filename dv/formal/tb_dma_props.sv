// DMA burst property testbench

module tb_dma_props;

  import gj_pkg::*;

  localparam int unsigned Channels = 4;
  localparam int unsigned VecBits = GjSmallCfg.vec_bits;
  localparam int unsigned Ids = DmaChannels;

  logic                             clk_i;
  logic                             rst_ni;
  gj_dma_rsp_small_t                axi_rsp;
  gj_regbus_req_t                   reg_req;
  gj_crw_t                          crw;
  logic              [NumBanks-1:0] wr_gnt;
  logic              [NumBanks-1:0] rd_gnt;
  logic                             rd_valid;
  logic              [ VecBits-1:0] rd_data;
  logic              [         1:0] grants_q;

  int unsigned                      cycles;
  logic                             quiet;
  logic                             done;
  int unsigned                      transfers;
  int unsigned                      errors;
  int unsigned                      aborts;
  int unsigned                      stops_in_flight;
  int unsigned                      most_reads;
  int unsigned                      most_writes;

  gj_dma_props #(
      .ActiveChannels(Channels),
      .DataBits      (VecBits)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ar_ready_i(axi_rsp.ar_ready),
      .aw_ready_i(axi_rsp.aw_ready),
      .w_ready_i (axi_rsp.w_ready),
      .r_valid_i (axi_rsp.r_valid),
      .r_id_i    (axi_rsp.r.id),
      .r_data_i  (axi_rsp.r.data),
      .r_resp_i  (axi_rsp.r.resp),
      .r_last_i  (axi_rsp.r.last),
      .b_valid_i (axi_rsp.b_valid),
      .b_id_i    (axi_rsp.b.id),
      .b_resp_i  (axi_rsp.b.resp),
      .reg_req_i (reg_req),
      .crw_i     (crw),
      .wr_gnt_i  (wr_gnt),
      .rd_gnt_i  (rd_gnt),
      .rd_valid_i(rd_valid),
      .rd_data_i (rd_data)
  );

  tb_props_bench #(
      .Cycles        (40000),
      .WatchdogCycles(60000),
      .ResetCycles   (2),
      .QuietCycles   (20)
  ) u_bench (
      .clk_o   (clk_i),
      .rst_no  (rst_ni),
      .cycles_o(cycles),
      .quiet_o (quiet),
      .done_o  (done)
  );

  // Subordinate state: read bursts per ID with their due cycle, write responses in any order
  // across IDs
  int unsigned read_due           [Ids] [$];
  int unsigned write_id           [  $];
  int unsigned write_len          [  $];
  int unsigned write_beat;
  int unsigned write_beats        [  $];
  int unsigned b_id               [  $];
  int unsigned b_due              [  $];
  logic        r_hold;
  logic        b_hold;
  int          b_pick;
  int unsigned b_out_of_order = 0;

  // Answer at the negative edge, holding every response until it is taken
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      axi_rsp = '0;
      r_hold  = 1'b0;
      b_hold  = 1'b0;
      for (int i = 0; i < Ids; i++) read_due[i].delete();
      write_id.delete();
      write_len.delete();
      write_beats.delete();
      b_id.delete();
      b_due.delete();
      write_beat = 0;
      b_pick = 0;
    end else begin
      axi_rsp.ar_ready = $urandom_range(0, 3) != 0;
      axi_rsp.aw_ready = $urandom_range(0, 3) != 0;
      axi_rsp.w_ready  = $urandom_range(0, 3) != 0;

      if (!r_hold) begin
        int start;
        axi_rsp.r_valid = 1'b0;
        start = $urandom_range(0, Ids - 1);
        for (int k = 0; k < Ids; k++) begin
          int i;
          i = (start + k) % Ids;
          if (!axi_rsp.r_valid && read_due[i].size() != 0 && read_due[i][0] <= cycles &&
              $urandom_range(
                  0, 1
              ) == 0) begin
            axi_rsp.r_valid = 1'b1;
            axi_rsp.r.id    = DmaIdBits'(i);
            axi_rsp.r.last  = 1'b1;
            axi_rsp.r.resp  = $urandom_range(0, 79) == 0 ? AxiSlvErr : AxiOkay;
            axi_rsp.r.data  = {8{$urandom}};
          end
        end
      end

      // Offer a random due response that is the oldest of its ID
      if (!b_hold) begin
        int due[$];
        axi_rsp.b_valid = 1'b0;
        due.delete();
        for (int i = 0; i < b_id.size(); i++) begin
          bit blocked;
          blocked = 1'b0;
          for (int j = 0; j < i; j++) if (b_id[j] == b_id[i]) blocked = 1'b1;
          if (!blocked && b_due[i] <= cycles) due.push_back(i);
        end
        if (due.size() != 0) begin
          b_pick = due[$urandom_range(0, due.size() - 1)];
          axi_rsp.b_valid = 1'b1;
          axi_rsp.b.id    = DmaIdBits'(b_id[b_pick]);
          axi_rsp.b.resp  = $urandom_range(0, 39) == 0 ? AxiSlvErr : AxiOkay;
        end
      end
    end
  end

  // Take handshakes at the positive edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      gj_dma_req_small_t req;
      req = u_props.axi_req;
      r_hold = axi_rsp.r_valid && !req.r_ready;
      b_hold = axi_rsp.b_valid && !req.b_ready;
      if (req.ar_valid && axi_rsp.ar_ready) begin
        read_due[req.ar.id].push_back(cycles + $urandom_range(20, 80));
      end
      if (axi_rsp.r_valid && req.r_ready) void'(read_due[axi_rsp.r.id].pop_front());
      if (req.aw_valid && axi_rsp.aw_ready) begin
        write_id.push_back(req.aw.id);
        write_len.push_back(req.aw.len);
      end
      if (req.w_valid && axi_rsp.w_ready) begin
        write_beat++;
        if (req.w.last) begin
          write_beats.push_back(write_beat);
          write_beat = 0;
        end
      end

      // Pair each finished data burst with its address, which may come later
      while (write_id.size() != 0 && write_beats.size() != 0) begin
        if (write_beats[0] != write_len[0] + 1) begin
          $error("write burst of %0d beats for AWLEN %0d", write_beats[0], write_len[0]);
        end
        b_id.push_back(write_id.pop_front());
        b_due.push_back(cycles + $urandom_range(5, 60));
        void'(write_len.pop_front());
        void'(write_beats.pop_front());
      end
      if (axi_rsp.b_valid && req.b_ready) begin
        if (b_pick != 0) b_out_of_order++;
        b_id.delete(b_pick);
        b_due.delete(b_pick);
      end
    end
  end

  // Grant the banks at random, read data two cycles after a read grant
  always @(negedge clk_i) begin
    wr_gnt = '0;
    rd_gnt = '0;
    if (rst_ni && $urandom_range(0, 3) != 0) wr_gnt = pick_held(1'b1);
    if (rst_ni && $urandom_range(0, 3) != 0) rd_gnt = pick_held(1'b0);
    rd_valid = rst_ni && grants_q[1];
    rd_data  = {8{$urandom}};
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grants_q <= '0;
    else grants_q <= {grants_q[0], rd_gnt != '0};
  end

  // One held line of a stream, at random
  function automatic logic [NumBanks-1:0] pick_held(input bit write);
    logic        [NumBanks-1:0] one;
    int unsigned                start;
    one   = '0;
    start = $urandom_range(0, NumBanks - 1);
    for (int i = NumBanks - 1; i >= 0; i--) begin
      int unsigned b;
      b = (start + i) % NumBanks;
      if (write ? u_props.wr_held[b] : u_props.rd_held[b]) begin
        one    = '0;
        one[b] = 1'b1;
      end
    end
    return one;
  endfunction

  // Write one channel register for one cycle
  task automatic reg_write(int channel, int index, logic [31:0] data);
    @(negedge clk_i);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: 12'(32 * channel + 4 * index), wdata: data};
    @(negedge clk_i);
    reg_req = '0;
  endtask

  // Start a transfer of a few short rows, one beat a burst
  task automatic start_transfer(int channel);
    int rows;
    int row_len;
    rows    = $urandom_range(1, 4);
    row_len = 4 * $urandom_range(1, 96);
    reg_write(channel, 2, 32'($urandom_range(0, 'hffff)) & 32'hffff_fffc);
    reg_write(channel, 3, 32'h0);
    reg_write(channel, 4, 32'(4 * $urandom_range(0, 'h1000)));
    reg_write(channel, 5, {16'(rows), 16'(row_len)});
    reg_write(channel, 6, 32'(4 * $urandom_range(96, 1024)));
    reg_write(channel, 7, 32'(4 * $urandom_range(96, 256)));
    reg_write(channel, 0, {16'h0, 8'h0, 3'b000, 1'b1, 1'b1, 1'($urandom_range(0, 1)), 1'b0, 1'b1});
    transfers++;
  endtask

  // Count stops with bursts in flight and the deepest traffic
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (32'(u_props.reads_total) > most_reads) most_reads = 32'(u_props.reads_total);
      if (32'(u_props.writes_total) > most_writes) most_writes = 32'(u_props.writes_total);
      for (int c = 0; c < Channels; c++) begin
        if (u_props.busy[c] && !u_props.stopped_q[c] && u_props.stop_events[c] &&
            (u_props.reads_q[c] != '0 || u_props.writes_q[c] != '0)) begin
          stops_in_flight++;
        end
      end
      if (axi_rsp.r_valid && u_props.axi_req.r_ready && axi_rsp.r.resp[1]) errors++;
      if (axi_rsp.b_valid && u_props.axi_req.b_ready && axi_rsp.b.resp[1]) errors++;
    end
  end

  // Keep the channels busy and abort now and then, pausing around the mid-run reset
  initial begin
    reg_req = '0;
    crw     = '0;
    wait (rst_ni);
    while (!done) begin
      int c;
      c = $urandom_range(0, Channels - 1);
      if (quiet) begin
        @(negedge clk_i);
      end else if (!u_props.busy[c]) begin
        start_transfer(c);
      end else if ($urandom_range(0, 199) == 0) begin
        reg_write(c, 0, 32'h2);
        aborts++;
      end else begin
        @(negedge clk_i);
      end
    end

    // Require full read and write depth and stops with bursts in flight
    $display("%0d transfers, %0d error responses, %0d aborts, %0d stops with bursts in flight",
             transfers, errors, aborts, stops_in_flight);
    $display("most reads in flight %0d, most writes in flight %0d", most_reads, most_writes);
    $display("%0d write responses passed an older one", b_out_of_order);
    u_bench.finish(
        transfers >= 200 && errors >= 20 && aborts >= 5 && stops_in_flight >= 20 &&
                   most_reads == DmaMaxReads && most_writes == DmaMaxWrites &&
                   b_out_of_order >= 20,
        "traffic too thin to exercise the properties");
  end

endmodule
