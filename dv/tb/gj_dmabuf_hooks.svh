// DMA stream case services

  gj_dmabuf_tests_pkg::gj_dmabuf_watch dmabuf_watch;

  // Feed the watch at the falling edge, when the cycle's handshakes and bank writes are settled
  always @(negedge clk) begin
    if (dmabuf_watch != null) begin
      if (!rst_n) begin
        dmabuf_watch.in_reset();
      end else begin
        for (int b = 0; b < NumBanks; b++)
        if (u_dut.u_lsu.trace_memw[b].valid)
          dmabuf_watch.bank_write(u_dut.u_lsu.trace_memw[b].source, u_dut.u_lsu.trace_memw[b].line,
                                  64'(u_dut.u_lsu.trace_mask[b]), 512'(u_dut.u_lsu.trace_wdata[b]));
        if (dma_req.ar_valid && dma_rsp.ar_ready)
          dmabuf_watch.ar_taken(dma_req.ar.id, dma_req.ar.addr, dma_req.ar.len);
        if (dma_rsp.r_valid && dma_req.r_ready)
          dmabuf_watch.r_taken(dma_rsp.r.id, dma_rsp.r.resp, dma_rsp.r.last);
        if (dma_req.aw_valid && dma_rsp.aw_ready)
          dmabuf_watch.aw_taken(dma_req.aw.id, dma_req.aw.addr, dma_req.aw.len);
        if (dma_req.w_valid && dma_rsp.w_ready)
          dmabuf_watch.w_taken(gj_dmabuf_tests_pkg::bus_data_t'(dma_req.w.data),
                               gj_dmabuf_tests_pkg::bus_strb_t'(dma_req.w.strb), dma_req.w.last);
        if (dma_rsp.b_valid && dma_req.b_ready) dmabuf_watch.b_taken(dma_rsp.b.id);
        if (apb_req.psel && apb_req.penable && apb_rsp.pready)
          dmabuf_watch.apb_access(16'(apb_req.paddr), apb_req.pwrite, apb_req.pwdata,
                                  apb_rsp.prdata);
        dmabuf_watch.end_cycle(MaxThreads'(events));
      end
    end
  end

  class tb_dmabuf_probe extends gj_dmabuf_tests_pkg::gj_dmabuf_probe;
    virtual function void attach(gj_dmabuf_tests_pkg::gj_dmabuf_watch watch);
      dmabuf_watch = watch;
    endfunction

    virtual function void mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                     logic [39:0] lo, logic [39:0] hi);
      set_mem_errors(enable, reads, writes, resp, lo, hi);
    endfunction

    virtual function void memory_pace(int unsigned latency_min, int unsigned latency_max,
                                      int unsigned ready_pct);
      u_mem.aw_ready_pct = ready_pct;
      u_mem.w_ready_pct  = ready_pct;
      u_mem.ar_ready_pct = ready_pct;
      u_mem.r_valid_pct  = ready_pct;
      u_mem.b_valid_pct  = ready_pct;
      u_mem.latency_min  = latency_min;
      u_mem.latency_max  = latency_max;
    endfunction

    virtual function bit replay_empty(int unsigned thread);
      return u_dut.u_lsu.replay_empty_o[thread];
    endfunction

    virtual function int unsigned wait_causes(string what, int unsigned short_count,
                                              int unsigned mid_count, int unsigned long_count,
                                              output int unsigned longest);
      longest = u_wait_mon.wait_longest;
      return u_wait_mon.report(what, short_count, mid_count, long_count);
    endfunction
  endclass
