// Fetch and align

module gj_fetch
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  gj_redirect_t  [Cfg.threads-1:0]                 redirect_i,
    input  logic          [Cfg.threads-1:0]                 run_i,
    input  gj_region_t    [Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output gj_fe_bundle_t [Cfg.threads-1:0]                 bundle_o,
    input  logic          [Cfg.threads-1:0]                 bundle_ready_i,
    input  gj_pm_req_t                                      pm_req_i,
    input  logic          [ PacketBits-1:0]                 pm_wdata_i,
    output logic                                            pm_gnt_o,
    output logic          [ PacketBits-1:0]                 pm_rdata_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned PacketAddrBits = $clog2(PmemPackets);
  localparam int unsigned QueueDepth = 4;

  logic                                          alive_q;
  logic                                          host_take;
  logic                                          host_q;
  logic                                          host_we_q;
  logic                                          host_sel_q;
  logic [PacketAddrBits-1:0]                     host_packet_q;
  logic [    PacketBits-1:0]                     host_wdata_q;
  logic [       Threads-1:0]                     fetch_req;
  logic [       Threads-1:0]                     fetch_urgent;
  logic [       Threads-1:0][PacketAddrBits-1:0] fetch_packet;
  logic [       Threads-1:0]                     arb_req;
  logic [       Threads-1:0]                     arb_gnt;
  logic [       Threads-1:0]                     fetch_gnt;
  logic                                          ram_req;
  logic                                          ram_we;
  logic [PacketAddrBits-1:0]                     ram_addr;
  logic [PacketAddrBits-1:0]                     thread_addr;
  logic [    PacketBits-1:0]                     ram_rdata;

  // Accept nothing until reset has been released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Host first, then redirected threads, then the rest in turn
  assign host_take = alive_q && pm_req_i.valid;
  assign pm_gnt_o  = host_take;
  assign arb_req   = (|(fetch_req & fetch_urgent)) ? (fetch_req & fetch_urgent) : fetch_req;

  // Present a granted host access to the memory in the next cycle. The address, data and select
  // have no reset, so a reset drops the write enable while they hold until the next edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q    <= 1'b0;
      host_we_q <= 1'b0;
    end else begin
      host_q    <= host_take;
      host_we_q <= host_take && pm_req_i.write;
    end
  end

  always_ff @(posedge clk_i) begin
    host_sel_q <= host_take;
    if (host_take) begin
      host_packet_q <= pm_req_i.packet;
      host_wdata_q  <= pm_wdata_i;
    end
  end

  gj_rr_arb #(
      .N(Threads)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .gnt_o    (arb_gnt),
      .advance_i(!host_q && alive_q)
  );

  assign fetch_gnt = (host_q || !alive_q) ? '0 : arb_gnt;

  always_comb begin
    thread_addr = '0;
    for (int t = 0; t < Threads; t++) begin
      if (arb_gnt[t]) begin
        thread_addr = fetch_packet[t];
      end
    end
  end

  // Program memory
  assign ram_req  = host_q || (|fetch_gnt);
  assign ram_we   = host_we_q;
  assign ram_addr = host_sel_q ? host_packet_q : thread_addr;

  gj_ram_1rw #(
      .Depth    (PmemPackets),
      .Width    (PacketBits),
      .ByteWrite(1'b0)
  ) u_pmem (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .be_i   (1'b1),
      .wdata_i(host_wdata_q),
      .rdata_o(ram_rdata)
  );

  assign pm_rdata_o = ram_rdata;

  // Per-thread queue, align and loop buffer
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    gj_fetch_thread #(
        .QueueDepth(QueueDepth),
        .LineBytes (vec_bytes(Cfg))
    ) u_thread (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .redirect_i    (redirect_i[t]),
        .run_i         (run_i[t]),
        .regions_i     (regions_i[t]),
        .fetch_req_o   (fetch_req[t]),
        .fetch_urgent_o(fetch_urgent[t]),
        .fetch_packet_o(fetch_packet[t]),
        .fetch_gnt_i   (fetch_gnt[t]),
        .packet_i      (ram_rdata),
        .bundle_o      (bundle_o[t]),
        .bundle_ready_i(bundle_ready_i[t])
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fetch_gnt))
  else $error("gj_fetch: more than one packet request in a cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_q |-> fetch_gnt == '0)
  else $error("gj_fetch: thread fetch during a host access");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pm_gnt_o |=> ram_req && ram_we == $past(pm_req_i.write) && ram_addr == $past(pm_req_i.packet)
        && (!ram_we || host_wdata_q == $past(pm_wdata_i)))
  else $error("gj_fetch: host lost a granted cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) alive_q && pm_req_i.valid |-> pm_gnt_o)
  else $error("gj_fetch: host request not granted");

  // Check the write address and data over the whole write cycle. Both edges are sampled, so each
  // rising edge compares the second half of the ending cycle with its first half.
  assert property (@(clk_i) disable iff (!rst_ni)
    !clk_i && ram_we |-> $stable(ram_addr) && $stable(host_wdata_q))
  else $error("gj_fetch: program memory write address or data moved within the cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_we |-> host_sel_q && ram_addr == host_packet_q)
  else $error("gj_fetch: program memory write not addressed from the host registers");
`endif

endmodule
