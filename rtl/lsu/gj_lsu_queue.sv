// LSU replay queue

module gj_lsu_queue #(
    parameter type         elem_t = logic,
    parameter int unsigned Depth  = 64,
    parameter bit          Again  = 1'b1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic  [1:0]                   new_push_i,
    input  elem_t [1:0]                   new_elem_i,
    input  logic                          again_i,
    input  logic                          pop_i,
    output logic                          head_valid_o,
    output elem_t                         head_o,
    output logic  [$clog2(Depth+1)-1:0]   count_o
);

  // Appends to the ring: the two staged new accesses, then the head that goes again
  localparam int unsigned Ports = Again ? 3 : 2;

  // The ring has room for the places written past the tail in every cycle
  localparam int unsigned Ring = Depth + Ports - 1;
  localparam int unsigned PtrBits = $clog2(Ring);
  localparam int unsigned CountBits = $clog2(Depth + 1);

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;

  // Step a pointer around the ring
  function automatic ptr_t ptr_add(input ptr_t ptr, input int unsigned step);
    logic [PtrBits:0] sum;
    sum = {1'b0, ptr} + (PtrBits + 1)'(step);
    return sum >= (PtrBits + 1)'(Ring) ? ptr_t'(sum - (PtrBits + 1)'(Ring)) : ptr_t'(sum);
  endfunction

  elem_t  [Ring-1:0] body_q;
  ptr_t              read_q;
  ptr_t              write_q;
  count_t            count_q;
  logic              head_valid_q;
  elem_t             head_q;
  logic   [1:0]      stage_q;
  elem_t  [1:0]      stage_elem_q;

  // Pad the ring to every index a pointer can hold, so that no read passes its end
  elem_t [2**PtrBits-1:0] body_pad;

  assign body_pad = ($bits(elem_t) * 2 ** PtrBits)'(body_q);

  // Ring appends, from registers and the head's wait flag only
  // New accesses wait a cycle in the stage, so that the grants and the kill of EX2 reach no ring
  // pointer. A new access that finds the queue empty goes straight to the head instead.
  logic   [Ports-1:0] push;
  elem_t  [Ports-1:0] push_elem;

  always_comb begin
    push         = '0;
    push_elem    = '0;
    push[1:0]    = stage_q;
    push_elem[0] = stage_elem_q[0];
    push_elem[1] = stage_elem_q[1];
    if (Again) begin
      push[Ports-1]      = again_i;
      push_elem[Ports-1] = head_q;
    end
  end

  // Pack the appends in port order
  elem_t  [Ports-1:0] packed_elem;
  count_t             pushed;

  always_comb begin
    packed_elem = push_elem;
    pushed      = '0;
    for (int k = 0; k < Ports; k++) begin
      if (push[k]) begin
        packed_elem[pushed] = push_elem[k];
        pushed = pushed + 1'b1;
      end
    end
  end

  // Step the pointers from the registered tail with every count of two bits
  // The steps cover four counts for either port count, so that no read passes their end.
  localparam int unsigned StepBits = 2;

  ptr_t [2**StepBits-1:0] write_step;

  always_comb begin
    for (int k = 0; k < 2 ** StepBits; k++) write_step[k] = ptr_add(write_q, k);
  end

  // Refill the head from the body, then from the ring appends, then from a new access
  // A ring append that refills an empty body is written to the body as well and read past at once.
  logic take;
  logic refill;
  logic direct;

  assign take   = !head_valid_q || pop_i;
  assign refill = take && (count_q != '0 || pushed != '0);
  assign direct = take && count_q == '0 && pushed == '0 && |new_push_i;

  // Stage the new accesses the head does not take
  logic  [1:0] stage_next;
  elem_t [1:0] stage_elem_next;

  always_comb begin
    stage_next      = new_push_i;
    stage_elem_next = new_elem_i;
    if (direct) begin
      if (new_push_i[0]) stage_next[0] = 1'b0;
      else stage_next[1] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= '0;
      write_q      <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      stage_q      <= '0;
    end else begin
      write_q <= write_step[pushed[StepBits-1:0]];
      count_q <= count_q + pushed - count_t'(refill);
      stage_q <= stage_next;
      if (take) head_valid_q <= refill || direct;
      if (refill) begin
        read_q <= ptr_add(read_q, 1);
        head_q <= count_q != '0 ? body_pad[read_q] : packed_elem[0];
      end else if (direct) begin
        head_q <= new_push_i[0] ? new_elem_i[0] : new_elem_i[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_elem_q <= stage_elem_next;
    for (int k = 0; k < Ports; k++) body_q[write_step[k]] <= packed_elem[k];
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;
  assign count_o      = count_q + count_t'(stage_q[0]) + count_t'(stage_q[1]);

`ifndef SYNTHESIS
  // The queue never holds more than Depth entries, head and stage included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(stage_q[0]) + 32'(stage_q[1]) + 32'(head_valid_q) <= Depth)
  else $error("replay queue overflow: %0d held, %0d staged", count_q, stage_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q)
  else $error("replay queue popped while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid_q |-> count_q == '0)
  else $error("replay queue holds entries behind an empty head");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid_q |-> stage_q == '0)
  else $error("replay queue stages entries behind an empty head");

  // Every count of appends fits the two bits that step the tail
  initial assert (Ports < 2 ** StepBits)
  else $error("replay queue: %0d ring ports need more than %0d step bits", Ports, StepBits);

  if (!Again) begin : g_no_again
    assert property (@(posedge clk_i) disable iff (!rst_ni) !again_i)
    else $error("replay queue without a re-append port asked to append its head again");
  end
`endif

endmodule
