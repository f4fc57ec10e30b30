// Flip-flop register file

module gj_regfile #(
    parameter  int unsigned Threads    = 4,
    parameter  int unsigned Entries    = 32,
    parameter  int unsigned FirstEntry = 0,
    parameter  int unsigned Width      = 32,
    parameter  int unsigned Ports      = 1,
    parameter  int unsigned IndexBits  = $clog2(Entries),
    parameter  int unsigned ThreadBits = 2,
    localparam int unsigned TidBits    = (Threads > 1) ? $clog2(Threads) : 1,
    localparam int unsigned EntryBits  = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic [     Ports-1:0]                            we_i,
    input  logic [     Ports-1:0][ThreadBits-1:0]            thread_i,
    input  logic [     Ports-1:0][ IndexBits-1:0]            index_i,
    input  logic [     Ports-1:0][     Width-1:0]            data_i,
    output logic [   Threads-1:0][   Entries-1:0][Width-1:0] regs_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The thread field and the index may be wider than the build needs
    input  logic [ThreadBits-1:0]                            read_thread_i,
    input  logic [ IndexBits-1:0]                            read_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [     Width-1:0]                            read_data_o
);

  logic [Threads-1:0][Entries-1:FirstEntry][Width-1:0] regs_q;
  logic [Threads-1:0][Entries-1:FirstEntry]            write_en;
  logic [Threads-1:0][Entries-1:FirstEntry][Width-1:0] write_data;
  logic [Threads-1:0][Entries-1:FirstEntry][Ports-1:0] hit;
  logic [  Width-1:0]                                  read_data_q;

  // Decode the write ports, which are one-hot per entry
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int r = FirstEntry; r < Entries; r++) begin
        write_en[t][r]   = 1'b0;
        write_data[t][r] = '0;
        for (int p = 0; p < Ports; p++) begin
          hit[t][r][p] = we_i[p] && thread_i[p] == ThreadBits'(t) && index_i[p] == IndexBits'(r);
          if (hit[t][r][p]) begin
            write_en[t][r]   = 1'b1;
            write_data[t][r] = write_data[t][r] | data_i[p];
          end
        end
      end
    end
  end

  // Write every entry
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Threads; t++) begin
      for (int r = FirstEntry; r < Entries; r++) begin
        if (write_en[t][r]) begin
          regs_q[t][r] <= write_data[t][r];
        end
      end
    end
  end

  // Entries below FirstEntry read as zero
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    for (genvar r = 0; r < Entries; r++) begin : g_entry
      if (r < FirstEntry) begin : g_zero
        assign regs_o[t][r] = '0;
      end else begin : g_reg
        assign regs_o[t][r] = regs_q[t][r];
      end
    end
  end

  // Registered read of one entry
  always_ff @(posedge clk_i) begin
    read_data_q <= regs_o[read_thread_i[TidBits-1:0]][read_index_i[EntryBits-1:0]];
  end

  assign read_data_o = read_data_q;

`ifndef SYNTHESIS
  for (genvar t = 0; t < Threads; t++) begin : g_check
    for (genvar r = FirstEntry; r < Entries; r++) begin : g_entry
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit[t][r]))
      else $error("two writes to entry %0d of thread %0d in one cycle", r, t);
    end
  end
`endif

endmodule
