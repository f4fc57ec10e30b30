// Synchronous FIFO

module gj_fifo #(
    parameter  type         T         = logic                           [31:0],
    parameter  int unsigned Depth     = 4,
    localparam int unsigned PtrBits   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 push_i,
    input  T                     data_i,
    output logic                 full_o,
    input  logic                 pop_i,
    output T                     data_o,
    output logic                 empty_o,
    output logic [CountBits-1:0] count_o
);

  localparam logic [PtrBits-1:0] LastEntry = PtrBits'(Depth - 1);

  T     [    Depth-1:0] entries_q;
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 do_push;
  logic                 do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  // Pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LastEntry) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LastEntry) ? '0 : read_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage, one enable per entry
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (do_push && write_ptr_q == PtrBits'(i)) begin
        entries_q[i] <= data_i;
      end
    end
  end

  assign data_o  = entries_q[read_ptr_q];
  assign full_o  = (count_q == CountBits'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("gj_fifo: push while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("gj_fifo: pop while empty");
  // Always true when Depth + 1 is a power of two, kept for the other depths
  /* verilator lint_off CMPCONST */
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth));
  /* verilator lint_on CMPCONST */
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i, flush_i}));
`endif

endmodule
