// Bundle extraction from a two-packet window

module gj_fetch_align
  import gj_pkg::*;
(
    input  logic [          1:0][PacketOps-1:0][31:0] window_i,
    input  logic [          1:0]                      present_i,
    input  logic                                      head_last_i,
    input  logic [          2:0]                      offset_i,
    output logic                                      complete_o,
    output logic                                      overrun_o,
    output logic [          3:0]                      num_ops_o,
    output logic [PacketOps-1:0]                      last_o,
    output logic [PacketOps-1:0][         31:0]       ops_o
);

  localparam int unsigned WindowWords = 2 * PacketOps;
  localparam int unsigned StopBit = 31;

  logic [WindowWords-1:0][31:0] words;
  logic [  PacketOps-1:0][31:0] selected;
  logic [  PacketOps-1:0]       available;
  logic [  PacketOps-1:0]       beyond;

  assign words = window_i;

  // Rotate the window to the bundle start
  for (genvar k = 0; k < PacketOps; k++) begin : g_word
    logic [3:0] index;

    assign index = {1'b0, offset_i} + 4'(k);
    assign selected[k] = words[index];
    assign beyond[k] = index[3] && head_last_i;
    assign available[k] = index[3] ? (present_i[1] && !head_last_i) : present_i[0];
  end

  // Scan for the first stop bit
  always_comb begin
    logic done;

    done       = 1'b0;
    complete_o = 1'b0;
    overrun_o  = 1'b0;
    num_ops_o  = 4'd0;
    last_o     = '0;
    for (int k = 0; k < PacketOps; k++) begin
      if (!done) begin
        if (beyond[k]) begin
          overrun_o = 1'b1;
          done      = 1'b1;
        end else if (!available[k]) begin
          done = 1'b1;
        end else if (selected[k][StopBit] || k == PacketOps - 1) begin
          complete_o = 1'b1;
          num_ops_o  = 4'(k + 1);
          last_o[k]  = 1'b1;
          done       = 1'b1;
        end
      end
    end
  end

  // Clear the words past the bundle
  for (genvar k = 0; k < PacketOps; k++) begin : g_op
    assign ops_o[k] = (4'(k) < num_ops_o) ? selected[k] : '0;
  end

endmodule
