// Interrupt sources

module gj_irq_bfm
  import gj_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    output logic [NumIrqs-1:0] irq_o
);

  int unsigned               pulses = 0;
  bit                        random_en = 1'b0;
  int unsigned               random_per_mille = 2;
  logic        [NumIrqs-1:0] random_lines = '1;

  initial irq_o = '0;

  // Raise one line for a number of cycles
  task automatic pulse(input int unsigned line, input int unsigned cycles = 1);
    @(posedge clk_i);
    irq_o[line] <= 1'b1;
    repeat (cycles) @(posedge clk_i);
    irq_o[line] <= 1'b0;
    pulses++;
  endtask

  // Random doorbells on the enabled lines
  always @(posedge clk_i) begin
    if (random_en && rst_ni) begin
      for (int unsigned line = 0; line < NumIrqs; line++) begin
        if (random_lines[line] && !irq_o[line] && $urandom_range(999) < random_per_mille) begin
          irq_o[line] <= 1'b1;
          pulses++;
        end else if (irq_o[line] && $urandom_range(3) == 0) begin
          irq_o[line] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !$isunknown(irq_o));
`endif

endmodule
