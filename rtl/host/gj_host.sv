// Host AXI4 subordinate

module gj_host
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type axi_req_t = gj_host_req_t,
    parameter type axi_rsp_t = gj_host_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  axi_req_t                          axi_req_i,
    output axi_rsp_t                          axi_rsp_o,
    output gj_pm_req_t                        pm_req_o,
    output logic         [    PacketBits-1:0] pm_wdata_o,
    input  logic                              pm_gnt_i,
    input  logic         [    PacketBits-1:0] pm_rdata_i,
    output gj_bank_req_t                      bank_req_o,
    output logic         [Cfg.vec_bits/8-1:0] bank_mask_o,
    output logic         [  Cfg.vec_bits-1:0] bank_wdata_o,
    input  logic                              bank_gnt_i,
    input  logic                              bank_rvalid_i,
    input  logic         [  Cfg.vec_bits-1:0] bank_rdata_i
);

  localparam int unsigned LineBytes = Cfg.vec_bits / 8;
  localparam int unsigned LineOff = $clog2(LineBytes);
  localparam int unsigned DmemBits = $clog2(Cfg.dmem_bytes);
  localparam int unsigned LineWords = LineBytes / 8;
  localparam int unsigned PacketOff = $clog2(PacketBits / 8);
  localparam int unsigned PacketIdxBits = $clog2(PmemPackets);
  localparam logic [HostAddrBits-1:0] DmemBase = 32'h0010_0000;
  localparam int unsigned ReadDepth = 4;

  typedef enum logic [1:0] {
    RegionNone,
    RegionPmem,
    RegionDmem
  } region_e;

  typedef struct packed {
    logic [HostIdBits-1:0]   id;
    logic [HostAddrBits-1:0] addr;
    logic [7:0]              left;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
  } burst_t;

  typedef struct packed {
    logic [HostIdBits-1:0] id;
    logic [63:0]           data;
    logic [1:0]            resp;
    logic                  last;
  } rbeat_t;

  typedef struct packed {
    region_e               region;
    logic [LineOff-4:0]    word;
    logic [HostIdBits-1:0] id;
    logic                  last;
  } rtag_t;

  logic                              enable_q;

  // Port slices
  logic                              aw_ready;
  logic                              w_ready;
  logic                              ar_ready;
  logic                              aw_head_valid;
  gj_host_ax_t                       aw_head;
  logic                              aw_take;
  logic                              w_port_valid;
  logic                              w_port_ready;
  gj_host_w_t                        w_port;
  logic                              w_head_valid;
  gj_host_w_t                        w_head;
  logic                              ar_head_valid;
  gj_host_ax_t                       ar_head;
  logic                              ar_take;

  // Write side
  logic                              aw_active_q;
  burst_t                            aw_q;
  region_e                           w_region;
  logic    [              7:0]       w_lanes;
  logic    [             63:0]       w_data;
  logic                              w_beat;
  logic                              w_last;
  logic                              w_done;
  logic                              w_bank_want;
  logic                              w_pm_want;
  logic                              decerr_q;
  logic                              b_valid_q;
  logic    [   HostIdBits-1:0]       b_id_q;
  logic    [              1:0]       b_resp_q;

  // Program memory packet buffer
  logic                              buf_valid_q;
  logic                              buf_read_q;
  logic                              buf_fill_q;
  logic    [PacketIdxBits-1:0]       buf_packet_q;
  logic    [   PacketBits-1:0]       buf_data_q;
  logic    [   PacketBits-1:0]       buf_merged;
  logic                              buf_hit;

  // Read side
  logic                              ar_active_q;
  burst_t                            ar_q;
  region_e                           r_region;
  logic                              r_room;
  logic                              r_bank_want;
  logic                              r_pm_want;
  logic                              r_issue;
  logic                              tag1_valid_q;
  logic                              tag2_valid_q;
  rtag_t                             tag1_q;
  rtag_t                             tag2_q;
  logic    [    ReadDepth-1:0]       rq_valid_q;
  rbeat_t  [    ReadDepth-1:0]       rq_q;
  logic    [              1:0]       rq_wr_q;
  logic    [              1:0]       rq_rd_q;
  logic    [              2:0]       rq_count_q;
  rbeat_t                            r_beat;

  // Port arbitration
  logic                              bank_to_write;
  logic                              pm_to_write;
  logic                              bank_lock_q;
  logic                              bank_owner_q;
  logic                              bank_prio_q;
  logic                              pm_lock_q;
  logic                              pm_owner_q;
  logic                              pm_prio_q;
  logic                              w_bank_gnt;
  logic                              r_bank_gnt;
  logic                              w_pm_gnt;
  logic                              r_pm_gnt;

  function automatic region_e decode(logic [HostAddrBits-1:16] page);
    if (page == '0) return RegionPmem;
    if (page[HostAddrBits-1:DmemBits] == DmemBase[HostAddrBits-1:DmemBits]) return RegionDmem;
    return RegionNone;
  endfunction

  // Byte lanes of one beat, below the first address of an unaligned beat excluded
  function automatic logic [7:0] lanes(logic [2:0] addr, logic [2:0] size);
    logic [7:0] mask;
    logic [3:0] low;
    logic [3:0] high;
    low  = {1'b0, addr} & ~((4'd1 << size) - 4'd1);
    high = low + (4'd1 << size);
    for (int i = 0; i < 8; i++) mask[i] = 4'(i) >= {1'b0, addr} && 4'(i) < high;
    return mask;
  endfunction

  // Next beat address after the AXI4 rules, kept inside the 4 KiB page
  function automatic logic [HostAddrBits-1:0] next_addr(
      logic [HostAddrBits-1:0] addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    logic [11:0] step;
    logic [11:0] incr;
    logic [11:0] wrap;
    step = 12'd1 << size;
    incr = (addr[11:0] & ~(step - 12'd1)) + step;
    wrap = ({4'd0, len} + 12'd1) << size;
    wrap = wrap - 12'd1;
    case (burst)
      AxiFixed: return addr;
      AxiWrap:  return {addr[HostAddrBits-1:12], (addr[11:0] & ~wrap) | (incr & wrap)};
      default:  return {addr[HostAddrBits-1:12], incr};
    endcase
  endfunction

  // Hold every ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Take every request channel into a slice at the port, because the bus inputs arrive late
  gj_host_skid #(
      .data_t(gj_host_ax_t)
  ) u_aw_skid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_q),
      .valid_i (axi_req_i.aw_valid),
      .ready_o (aw_ready),
      .data_i  (axi_req_i.aw),
      .valid_o (aw_head_valid),
      .ready_i (aw_take),
      .data_o  (aw_head)
  );

  gj_host_skid #(
      .data_t(gj_host_w_t)
  ) u_w_skid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_q),
      .valid_i (axi_req_i.w_valid),
      .ready_o (w_ready),
      .data_i  (axi_req_i.w),
      .valid_o (w_port_valid),
      .ready_i (w_port_ready),
      .data_o  (w_port)
  );

  // Queue the data behind a second slice. A burst starts two cycles after its address arrives,
  // and one slice alone would fill with the first two beats and refuse the third.
  gj_host_skid #(
      .data_t(gj_host_w_t)
  ) u_w_queue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_q),
      .valid_i (w_port_valid),
      .ready_o (w_port_ready),
      .data_i  (w_port),
      .valid_o (w_head_valid),
      .ready_i (w_done),
      .data_o  (w_head)
  );

  gj_host_skid #(
      .data_t(gj_host_ax_t)
  ) u_ar_skid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(enable_q),
      .valid_i (axi_req_i.ar_valid),
      .ready_o (ar_ready),
      .data_i  (axi_req_i.ar),
      .valid_o (ar_head_valid),
      .ready_i (ar_take),
      .data_o  (ar_head)
  );

  // Start a burst from the slice once the previous one has ended
  assign aw_take = aw_head_valid && !aw_active_q;
  assign ar_take = ar_head_valid && !ar_active_q;

  // Current write beat
  assign w_region = decode(aw_q.addr[HostAddrBits-1:16]);
  assign w_data = w_head.data;
  assign w_lanes = w_head.strb & lanes(aw_q.addr[2:0], aw_q.size);
  assign w_last = aw_q.left == '0;
  assign w_beat = aw_active_q && w_head_valid && (!w_last || !b_valid_q);
  assign buf_hit = buf_valid_q && buf_packet_q == aw_q.addr[PacketOff+:PacketIdxBits];
  assign w_bank_want = w_beat && w_region == RegionDmem;
  assign w_pm_want = w_beat && w_region == RegionPmem && !buf_read_q && !buf_fill_q;
  assign w_done = w_beat && (w_region == RegionNone || w_bank_gnt || (w_pm_gnt && buf_hit));

  always_comb begin
    buf_merged = buf_data_q;
    for (int b = 0; b < 8; b++) begin
      if (w_lanes[b]) buf_merged[64*aw_q.addr[PacketOff-1:3]+8*b+:8] = w_data[8*b+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_active_q <= 1'b0;
      decerr_q    <= 1'b0;
      b_valid_q   <= 1'b0;
      buf_valid_q <= 1'b0;
      buf_read_q  <= 1'b0;
      buf_fill_q  <= 1'b0;
    end else begin
      if (axi_req_i.b_ready) b_valid_q <= 1'b0;
      if (aw_take) begin
        aw_active_q <= 1'b1;
        decerr_q    <= 1'b0;
      end
      if (w_done) begin
        if (w_region == RegionNone) decerr_q <= 1'b1;
        if (w_last) begin
          aw_active_q <= 1'b0;
          b_valid_q   <= 1'b1;
        end
      end
      // Take the packet two cycles after its read grant
      buf_read_q <= w_pm_gnt && !buf_hit;
      buf_fill_q <= buf_read_q;
      if (w_pm_gnt && !buf_hit) buf_valid_q <= 1'b0;
      if (buf_fill_q) buf_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_q.id    <= aw_head.id;
      aw_q.addr  <= aw_head.addr;
      aw_q.left  <= aw_head.len;
      aw_q.len   <= aw_head.len;
      aw_q.size  <= aw_head.size;
      aw_q.burst <= aw_head.burst;
    end else if (w_done) begin
      aw_q.addr <= next_addr(aw_q.addr, aw_q.len, aw_q.size, aw_q.burst);
      aw_q.left <= aw_q.left - 8'd1;
    end
    if (w_done && w_last) begin
      b_id_q   <= aw_q.id;
      b_resp_q <= (decerr_q || w_region == RegionNone) ? AxiDecErr : AxiOkay;
    end
    if (w_pm_gnt && !buf_hit) buf_packet_q <= aw_q.addr[PacketOff+:PacketIdxBits];
    if (buf_fill_q) buf_data_q <= pm_rdata_i;
    else if (w_pm_gnt && buf_hit) buf_data_q <= buf_merged;
  end

  // Issue read beats while the return queue has room for them
  assign r_region = decode(ar_q.addr[HostAddrBits-1:16]);
  assign r_room = 3'(rq_count_q) + 3'(tag1_valid_q) + 3'(tag2_valid_q) < 3'(ReadDepth);
  assign r_bank_want = ar_active_q && r_room && r_region == RegionDmem;
  assign r_pm_want = ar_active_q && r_room && r_region == RegionPmem;
  assign r_issue = ar_active_q && r_room && (r_region == RegionNone || r_bank_gnt || r_pm_gnt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_active_q  <= 1'b0;
      tag1_valid_q <= 1'b0;
      tag2_valid_q <= 1'b0;
    end else begin
      if (ar_take) ar_active_q <= 1'b1;
      if (r_issue && ar_q.left == '0) ar_active_q <= 1'b0;
      tag1_valid_q <= r_issue;
      tag2_valid_q <= tag1_valid_q;
    end
  end

  // Step the burst or load a new one. A load never meets a step, because a load needs an idle
  // port, and two plain ifs keep x out of the equivalence check's reference where an else-if
  // would not.
  always_ff @(posedge clk_i) begin
    if (r_issue) begin
      ar_q.addr <= next_addr(ar_q.addr, ar_q.len, ar_q.size, ar_q.burst);
      ar_q.left <= ar_q.left - 8'd1;
    end
    if (ar_take) begin
      ar_q.id    <= ar_head.id;
      ar_q.addr  <= ar_head.addr;
      ar_q.left  <= ar_head.len;
      ar_q.len   <= ar_head.len;
      ar_q.size  <= ar_head.size;
      ar_q.burst <= ar_head.burst;
    end
    tag1_q.region <= r_region;
    tag1_q.word   <= ar_q.addr[LineOff-1:3];
    tag1_q.id     <= ar_q.id;
    tag1_q.last   <= ar_q.left == '0;
    tag2_q        <= tag1_q;
  end

  // Every read beat takes two cycles, so program memory, bank and error beats stay in order
  always_comb begin
    r_beat.id   = tag2_q.id;
    r_beat.last = tag2_q.last;
    r_beat.resp = AxiOkay;
    r_beat.data = '0;
    case (tag2_q.region)
      RegionPmem: r_beat.data = pm_rdata_i[64*tag2_q.word[PacketOff-4:0]+:64];
      RegionDmem: r_beat.data = bank_rdata_i[64*tag2_q.word+:64];
      default: r_beat.resp = AxiDecErr;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= '0;
      rq_wr_q    <= '0;
      rq_rd_q    <= '0;
      rq_count_q <= '0;
    end else begin
      if (tag2_valid_q) begin
        rq_valid_q[rq_wr_q] <= 1'b1;
        rq_wr_q <= rq_wr_q + 2'd1;
      end
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        rq_valid_q[rq_rd_q] <= 1'b0;
        rq_rd_q <= rq_rd_q + 2'd1;
      end
      rq_count_q <= rq_count_q + 3'(tag2_valid_q) - 3'(axi_rsp_o.r_valid && axi_req_i.r_ready);
    end
  end

  for (genvar e = 0; e < ReadDepth; e++) begin : g_rq
    always_ff @(posedge clk_i) begin
      if (tag2_valid_q && rq_wr_q == 2'(e)) rq_q[e] <= r_beat;
    end
  end

  // Share the ports between the engines, holding a request until it is granted
  always_comb begin
    bank_to_write = w_bank_want && (!r_bank_want || bank_prio_q);
    if (bank_lock_q) bank_to_write = bank_owner_q;
    pm_to_write = w_pm_want && (!r_pm_want || pm_prio_q);
    if (pm_lock_q) pm_to_write = pm_owner_q;
  end

  assign w_bank_gnt = bank_gnt_i && bank_to_write;
  assign r_bank_gnt = bank_gnt_i && !bank_to_write;
  assign w_pm_gnt   = pm_gnt_i && pm_to_write;
  assign r_pm_gnt   = pm_gnt_i && !pm_to_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_lock_q  <= 1'b0;
      bank_owner_q <= 1'b0;
      bank_prio_q  <= 1'b0;
      pm_lock_q    <= 1'b0;
      pm_owner_q   <= 1'b0;
      pm_prio_q    <= 1'b0;
    end else begin
      bank_lock_q  <= bank_req_o.valid && !bank_gnt_i;
      bank_owner_q <= bank_to_write;
      if (bank_gnt_i) bank_prio_q <= !bank_to_write;
      pm_lock_q  <= pm_req_o.valid && !pm_gnt_i;
      pm_owner_q <= pm_to_write;
      if (pm_gnt_i) pm_prio_q <= !pm_to_write;
    end
  end

  always_comb begin
    bank_req_o.valid = bank_to_write ? w_bank_want : r_bank_want;
    bank_req_o.write = bank_to_write;
    bank_req_o.line = bank_to_write ? aw_q.addr[LineOff+:LineBits] : ar_q.addr[LineOff+:LineBits];
    bank_wdata_o = {LineWords{w_data}};
    bank_mask_o = '0;
    bank_mask_o[8*aw_q.addr[LineOff-1:3]+:8] = w_lanes;
    pm_req_o.valid = pm_to_write ? w_pm_want : r_pm_want;
    pm_req_o.write = pm_to_write && buf_hit;
    pm_req_o.packet = pm_to_write ? aw_q.addr[PacketOff+:PacketIdxBits] :
        ar_q.addr[PacketOff+:PacketIdxBits];
    pm_wdata_o = buf_merged;
  end

  // Subordinate responses
  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.b_valid  = b_valid_q;
    axi_rsp_o.b.id     = b_id_q;
    axi_rsp_o.b.resp   = b_resp_q;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r_valid  = rq_valid_q[rq_rd_q];
    axi_rsp_o.r.id     = rq_q[rq_rd_q].id;
    axi_rsp_o.r.data   = rq_q[rq_rd_q].data;
    axi_rsp_o.r.resp   = rq_q[rq_rd_q].resp;
    axi_rsp_o.r.last   = rq_q[rq_rd_q].last;
  end

`ifndef SYNTHESIS
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b
  ));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r
  ));
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ));
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ));
  a_bank_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_req_o.valid && !bank_gnt_i |=> bank_req_o.valid && $stable(
      bank_req_o
  ));
  a_pm_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pm_req_o.valid && !pm_gnt_i |=> pm_req_o.valid && $stable(
      pm_req_o
  ));
  a_rvalid_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_rvalid_i |-> tag2_valid_q && tag2_q.region == RegionDmem);
  a_bank_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag2_valid_q && tag2_q.region == RegionDmem |-> bank_rvalid_i);
  a_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rq_count_q <= 3'(ReadDepth));
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_active_q && w_head_valid |-> w_head.last == w_last);

  // Check from the edge after one that saw reset low. Reset can be low from time 0
  // with no falling edge, and the flops then take their reset values at the first
  // edge, after this assertion has sampled them.
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !enable_q |-> !axi_rsp_o.aw_ready &&
      !axi_rsp_o.w_ready && !axi_rsp_o.ar_ready && !axi_rsp_o.b_valid && !axi_rsp_o.r_valid);
`endif

endmodule
