// LSU replay queue

module gj_lsu_queue #(
    parameter type         elem_t = logic,
    parameter int unsigned Depth  = 64,
    parameter int unsigned Ports  = 3
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic  [Ports-1:0]             push_i,
    input  elem_t [Ports-1:0]             push_elem_i,
    input  logic                          pop_i,
    output logic                          head_valid_o,
    output elem_t                         head_o,
    output logic  [$clog2(Depth+1)-1:0]   count_o
);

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

  // Pad the ring to every index a pointer can hold, so that no read passes its end
  elem_t [2**PtrBits-1:0] body_pad;

  assign body_pad = ($bits(elem_t) * 2 ** PtrBits)'(body_q);

  // Pack the appends in port order
  // The places past the tail are written in every cycle, and only the tail and the count wait
  // for the append enables, which carry the kill and the grants.
  elem_t  [Ports-1:0] packed_elem;
  count_t             pushed;

  always_comb begin
    packed_elem = push_elem_i;
    pushed      = '0;
    for (int k = 0; k < Ports; k++) begin
      if (push_i[k]) begin
        packed_elem[pushed] = push_elem_i[k];
        pushed = pushed + 1'b1;
      end
    end
  end

  // Refill the head from the body, or from this cycle's first append when the body is empty
  // The first append is written to the body as well and read past at once.
  logic take;
  logic refill;

  assign take   = !head_valid_q || pop_i;
  assign refill = take && (count_q != '0 || pushed != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= '0;
      write_q      <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else begin
      write_q <= ptr_add(write_q, int'(pushed));
      count_q <= count_q + pushed - count_t'(refill);
      if (take) head_valid_q <= refill;
      if (refill) begin
        read_q <= ptr_add(read_q, 1);
        head_q <= count_q != '0 ? body_pad[read_q] : packed_elem[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Ports; k++) body_q[ptr_add(write_q, k)] <= packed_elem[k];
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;
  assign count_o      = count_q;

`ifndef SYNTHESIS
  // The queue never holds more than Depth entries, head included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(pushed) + 32'(head_valid_q && !pop_i) <= Depth)
  else $error("replay queue overflow: %0d held, %0d appended", count_q, pushed);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q)
  else $error("replay queue popped while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_valid_q |-> count_q == '0)
  else $error("replay queue holds entries behind an empty head");
`endif

endmodule
