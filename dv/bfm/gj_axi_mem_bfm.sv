// AXI4 memory model for the DMA manager port

module gj_axi_mem_bfm
  import gj_pkg::*;
#(
    parameter int unsigned DataBits = 512,
    parameter int unsigned IdBits = DmaIdBits,
    parameter int unsigned AddrBits = DmaAddrBits,
    parameter type req_t = gj_dma_req_large_t,
    parameter type rsp_t = gj_dma_rsp_large_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,
    output rsp_t rsp_o
);

  localparam int unsigned DataBytes = DataBits / 8;
  localparam int unsigned MaxSize = $clog2(DataBytes);

  typedef logic [AddrBits-1:0] addr_t;

  typedef struct {
    logic [IdBits-1:0] id;
    addr_t             addr;
    int unsigned       len;
    int unsigned       size;
    logic [1:0]        burst;
    int unsigned       beat;
    longint unsigned   due;
    logic [1:0]        resp;
  } burst_t;

  // Knobs, set by the testbench
  int unsigned                  aw_ready_pct = 70;
  int unsigned                  w_ready_pct = 70;
  int unsigned                  ar_ready_pct = 70;
  int unsigned                  r_valid_pct = 80;
  int unsigned                  b_valid_pct = 80;
  int unsigned                  latency_min = 20;
  int unsigned                  latency_max = 200;
  bit                           error_en = 1'b0;
  addr_t                        error_lo = '0;
  addr_t                        error_hi = '0;
  logic            [       1:0] error_resp = AxiSlvErr;
  int unsigned                  max_reads = 64;
  int unsigned                  max_writes = 64;
  bit                           error_reads = 1'b1;
  bit                           error_writes = 1'b1;
  bit                           log_en = 1'b0;

  // Statistics
  longint unsigned              cycles = 0;
  longint unsigned              read_beats = 0;
  longint unsigned              write_beats = 0;
  longint unsigned              read_bursts = 0;
  longint unsigned              write_bursts = 0;
  longint unsigned              error_bursts = 0;
  int unsigned                  protocol_errors = 0;

  // Burst log: address handshakes, completions and error responses taken, with their cycle
  logic            [IdBits-1:0] ar_ids                 [     $];
  addr_t                        ar_addrs               [     $];
  int unsigned                  ar_lens                [     $];
  longint unsigned              ar_cycles              [     $];
  logic            [IdBits-1:0] aw_ids                 [     $];
  addr_t                        aw_addrs               [     $];
  int unsigned                  aw_lens                [     $];
  longint unsigned              aw_cycles              [     $];
  logic            [IdBits-1:0] done_ids               [     $];
  addr_t                        done_addrs             [     $];
  addr_t                        error_addrs            [     $];
  bit                           done_writes            [     $];
  longint unsigned              done_cycles            [     $];
  logic            [IdBits-1:0] error_ids              [     $];
  bit                           error_writes_seen      [     $];
  logic            [       1:0] error_resps            [     $];
  longint unsigned              error_cycles           [     $];

  byte unsigned                 mem                    [addr_t];

  burst_t                       aw_queue               [     $];
  burst_t                       b_queue                [     $];
  burst_t                       ar_list                [     $];
  int                           r_active;
  int                           b_active;
  rsp_t                         rsp_q;

  assign rsp_o = rsp_q;

  // Backing store, unwritten bytes read as a fixed function of the address
  function automatic byte unsigned fill_byte(addr_t addr);
    logic [31:0] h;
    h = addr[31:0] * 32'h9e37_79b1;
    return h[31:24] ^ addr[7:0];
  endfunction

  function automatic byte unsigned peek(addr_t addr);
    if (mem.exists(addr)) return mem[addr];
    return fill_byte(addr);
  endfunction

  function automatic void poke(addr_t addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic bit in_error(addr_t addr, int unsigned bytes);
    if (!error_en) return 1'b0;
    return (addr + bytes - 1 >= error_lo) && (addr <= error_hi);
  endfunction

  function automatic bit read_error(addr_t addr, int unsigned bytes);
    return error_reads && in_error(addr, bytes);
  endfunction

  function automatic bit write_error(addr_t addr, int unsigned bytes);
    return error_writes && in_error(addr, bytes);
  endfunction

  function automatic void clear_log();
    ar_ids.delete();
    ar_addrs.delete();
    ar_lens.delete();
    ar_cycles.delete();
    aw_ids.delete();
    aw_addrs.delete();
    aw_lens.delete();
    aw_cycles.delete();
    done_ids.delete();
    done_addrs.delete();
    error_addrs.delete();
    done_writes.delete();
    done_cycles.delete();
    error_ids.delete();
    error_writes_seen.delete();
    error_resps.delete();
    error_cycles.delete();
  endfunction

  // Bursts of one ID taken on AR or AW and not yet answered
  function automatic int unsigned outstanding(logic [IdBits-1:0] id);
    int unsigned count = 0;
    foreach (aw_queue[i]) if (aw_queue[i].id == id) count++;
    foreach (b_queue[i]) if (b_queue[i].id == id) count++;
    foreach (ar_list[i]) if (ar_list[i].id == id) count++;
    return count;
  endfunction

  function automatic int unsigned random_latency();
    return $urandom_range(latency_max, latency_min);
  endfunction

  // Address of beat n of a burst, per the AXI4 rules for FIXED, INCR and WRAP
  function automatic addr_t beat_addr(burst_t b, int unsigned n);
    addr_t       start;
    addr_t       aligned;
    addr_t       wrap_bytes;
    addr_t       wrap_base;
    addr_t       offset;
    int unsigned bytes;
    bytes   = 1 << b.size;
    start   = b.addr;
    aligned = (start >> b.size) << b.size;
    case (b.burst)
      AxiFixed: return start;
      AxiWrap: begin
        wrap_bytes = addr_t'(bytes * (b.len + 1));
        wrap_base  = (start / wrap_bytes) * wrap_bytes;
        offset     = (start - wrap_base + addr_t'(n * bytes)) % wrap_bytes;
        return wrap_base + offset;
      end
      default: begin
        if (n == 0) return start;
        return aligned + addr_t'(n * bytes);
      end
    endcase
  endfunction

  // Bytes of beat n up to the end of its aligned lane, fewer than the size for an unaligned start
  function automatic int unsigned beat_bytes(burst_t b, int unsigned n);
    addr_t at = beat_addr(b, n);
    return (1 << b.size) - int'(at % (1 << b.size));
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("axi_mem: %s", what);
  endfunction

  // Check an address request against the AXI4 burst rules
  function automatic void check_ax(burst_t b, string channel);
    addr_t last;
    if (b.size > MaxSize)
      protocol_error($sformatf("%s size %0d wider than the bus", channel, b.size));
    if (b.burst == 2'b11) protocol_error($sformatf("%s reserved burst type", channel));
    if (b.burst == AxiWrap) begin
      if (!(b.len inside {1, 3, 7, 15}))
        protocol_error($sformatf("%s WRAP length %0d", channel, b.len + 1));
      if (b.addr % (1 << b.size) != 0) protocol_error($sformatf("%s unaligned WRAP", channel));
    end
    if (b.burst == AxiFixed && b.len > 15)
      protocol_error($sformatf("%s FIXED length %0d", channel, b.len + 1));
    if (b.burst == AxiIncr) begin
      last = beat_addr(b, b.len) + beat_bytes(b, b.len) - 1;
      if ((last >> 12) != (b.addr >> 12))
        protocol_error($sformatf("%s INCR burst at %h crosses 4 KiB", channel, b.addr));
    end
  endfunction

  // Write one beat into memory under its strobes
  function automatic void write_beat(burst_t b, logic [DataBits-1:0] data,
                                     logic [DataBytes-1:0] strb);
    addr_t       addr;
    addr_t       lane_base;
    int unsigned bytes;
    int unsigned first;
    addr = beat_addr(b, b.beat);
    bytes = 1 << b.size;
    lane_base = (addr / DataBytes) * DataBytes;
    first = int'(addr - lane_base);
    for (int unsigned i = 0; i < DataBytes; i++) begin
      if (strb[i] && (i < first - first % bytes || i >= first - first % bytes + bytes))
        protocol_error($sformatf("write strobe on byte lane %0d outside the beat at %h", i, addr));
      if (strb[i] && !write_error(lane_base + i, 1)) mem[lane_base+i] = data[8*i+:8];
    end
  endfunction

  function automatic logic [DataBits-1:0] read_beat(burst_t b);
    logic  [DataBits-1:0] data;
    addr_t                lane_base;
    lane_base = (beat_addr(b, b.beat) / DataBytes) * DataBytes;
    for (int unsigned i = 0; i < DataBytes; i++) data[8*i+:8] = peek(lane_base + i);
    return data;
  endfunction

  // Pick the oldest due read burst that is the oldest of its ID
  function automatic int pick_read(longint unsigned now);
    for (int i = 0; i < ar_list.size(); i++) begin
      bit blocked = 1'b0;
      for (int j = 0; j < i; j++) if (ar_list[j].id == ar_list[i].id) blocked = 1'b1;
      if (!blocked && ar_list[i].due <= now) return i;
    end
    return -1;
  endfunction

  // Pick a random due write response among those that are the oldest of their ID
  function automatic int pick_write(longint unsigned now);
    int found[$];
    for (int i = 0; i < b_queue.size(); i++) begin
      bit blocked = 1'b0;
      for (int j = 0; j < i; j++) if (b_queue[j].id == b_queue[i].id) blocked = 1'b1;
      if (!blocked && b_queue[i].due <= now) found.push_back(i);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1, 0)];
  endfunction

  // Channel behaviour
  always @(posedge clk_i or negedge rst_ni) begin
    burst_t b;
    if (!rst_ni) begin
      rsp_q <= '0;
      aw_queue.delete();
      b_queue.delete();
      ar_list.delete();
      r_active = -1;
      b_active = -1;
    end else begin
      cycles++;

      // Take write addresses
      if (req_i.aw_valid && rsp_q.aw_ready) begin
        b = '{
            id: req_i.aw.id,
            addr: req_i.aw.addr,
            len: req_i.aw.len,
            size: req_i.aw.size,
            burst: req_i.aw.burst,
            beat: 0,
            due: 0,
            resp: AxiOkay
        };
        check_ax(b, "AW");
        aw_queue.push_back(b);
        if (log_en) begin
          aw_ids.push_back(b.id);
          aw_addrs.push_back(b.addr);
          aw_lens.push_back(b.len);
          aw_cycles.push_back(cycles);
        end
      end

      // Take write data, in address order
      if (req_i.w_valid && rsp_q.w_ready) begin
        if (aw_queue.size() == 0) begin
          protocol_error("W beat without a write address");
        end else begin
          write_beat(aw_queue[0], req_i.w.data, req_i.w.strb);
          if (write_error(
                  beat_addr(
                      aw_queue[0], aw_queue[0].beat
                  ),
                  beat_bytes(
                      aw_queue[0], aw_queue[0].beat)
              ))
            aw_queue[0].resp = error_resp;
          write_beats++;
          if (req_i.w.last != (aw_queue[0].beat == aw_queue[0].len))
            protocol_error(
                $sformatf(
                "WLAST %0d on beat %0d of %0d", req_i.w.last, aw_queue[0].beat, aw_queue[0].len + 1
                ));
          if (aw_queue[0].beat == aw_queue[0].len) begin
            b = aw_queue.pop_front();
            b.due = cycles + random_latency();
            if (b.resp != AxiOkay) error_bursts++;
            b_queue.push_back(b);
            write_bursts++;
          end else begin
            aw_queue[0].beat++;
          end
        end
      end

      // Retire write responses
      if (rsp_q.b_valid && req_i.b_ready) begin
        if (log_en) begin
          done_addrs.push_back(b_queue[b_active].addr);
          done_ids.push_back(rsp_q.b.id);
          done_writes.push_back(1'b1);
          done_cycles.push_back(cycles);
        end
        if (log_en && rsp_q.b.resp != AxiOkay) begin
          error_addrs.push_back(b_queue[b_active].addr);
          error_ids.push_back(rsp_q.b.id);
          error_writes_seen.push_back(1'b1);
          error_resps.push_back(rsp_q.b.resp);
          error_cycles.push_back(cycles);
        end
        b_queue.delete(b_active);
        b_active = -1;
        rsp_q.b_valid <= 1'b0;
      end

      // Take read addresses
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        b = '{
            id: req_i.ar.id,
            addr: req_i.ar.addr,
            len: req_i.ar.len,
            size: req_i.ar.size,
            burst: req_i.ar.burst,
            beat: 0,
            due: cycles + random_latency(),
            resp: AxiOkay
        };
        check_ax(b, "AR");
        ar_list.push_back(b);
        if (log_en) begin
          ar_ids.push_back(b.id);
          ar_addrs.push_back(b.addr);
          ar_lens.push_back(b.len);
          ar_cycles.push_back(cycles);
        end
      end

      // Retire a read beat
      if (rsp_q.r_valid && req_i.r_ready) begin
        read_beats++;
        if (log_en && rsp_q.r.resp != AxiOkay) begin
          error_addrs.push_back(ar_list[r_active].addr);
          error_ids.push_back(rsp_q.r.id);
          error_writes_seen.push_back(1'b0);
          error_resps.push_back(rsp_q.r.resp);
          error_cycles.push_back(cycles);
        end
        if (log_en && rsp_q.r.last) begin
          done_addrs.push_back(ar_list[r_active].addr);
          done_ids.push_back(rsp_q.r.id);
          done_writes.push_back(1'b0);
          done_cycles.push_back(cycles);
        end
        rsp_q.r_valid <= 1'b0;
        if (ar_list[r_active].beat == ar_list[r_active].len) begin
          if (ar_list[r_active].resp != AxiOkay) error_bursts++;
          ar_list.delete(r_active);
          read_bursts++;
          r_active = -1;
        end else begin
          ar_list[r_active].beat++;
        end
      end

      // Offer a write response unless one is still waiting
      if (!(rsp_q.b_valid && !req_i.b_ready) && $urandom_range(99) < b_valid_pct) begin
        b_active = pick_write(cycles);
        if (b_active >= 0) begin
          rsp_q.b_valid <= 1'b1;
          rsp_q.b.id    <= b_queue[b_active].id;
          rsp_q.b.resp  <= b_queue[b_active].resp;
        end
      end

      // Offer a read beat unless one is still waiting
      if (!(rsp_q.r_valid && !req_i.r_ready)) begin
        if (r_active < 0) r_active = pick_read(cycles);
        if (r_active >= 0 && $urandom_range(99) < r_valid_pct) begin
          b = ar_list[r_active];
          if (read_error(beat_addr(b, b.beat), beat_bytes(b, b.beat)))
            ar_list[r_active].resp = error_resp;
          rsp_q.r_valid <= 1'b1;
          rsp_q.r.id <= b.id;
          rsp_q.r.data <= read_beat(b);
          rsp_q.r.resp <= read_error(
              beat_addr(b, b.beat), beat_bytes(b, b.beat)
          ) ? error_resp : AxiOkay;
          rsp_q.r.last <= (b.beat == b.len);
        end
      end

      // Random backpressure on the address and data channels
      rsp_q.aw_ready <= ($urandom_range(
          99
      ) < aw_ready_pct) && (aw_queue.size() + b_queue.size() < max_writes);
      rsp_q.w_ready <= ($urandom_range(99) < w_ready_pct) && (aw_queue.size() > 0);
      rsp_q.ar_ready <= ($urandom_range(99) < ar_ready_pct) && (ar_list.size() < max_reads);
    end
  end

`ifndef SYNTHESIS
  // Manager side handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else $error("axi_mem: AW changed before AWREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else $error("axi_mem: W changed before WREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else $error("axi_mem: AR changed before ARREADY");

  // Subordinate side handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.b_valid && !req_i.b_ready |=> rsp_o.b_valid && $stable(
      rsp_o.b
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.r_valid && !req_i.r_ready |=> rsp_o.r_valid && $stable(
      rsp_o.r
  ));

  // Nothing valid leaves the manager with unknown control
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.aw_valid, req_i.w_valid, req_i.ar_valid, req_i.b_ready, req_i.r_ready}
  ));
`endif

endmodule
