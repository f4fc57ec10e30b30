// Flip-flop register file

module gj_regfile #(
    parameter  int unsigned Threads    = 4,
    parameter  int unsigned Entries    = 32,
    parameter  int unsigned FirstEntry = 0,
    parameter  int unsigned Width      = 32,
    parameter  int unsigned Ports      = 1,
    parameter  int unsigned IndexBits  = $clog2(Entries),
    parameter  int unsigned ThreadBits = 2,
    // Ports whose write the kill of their thread drops
    parameter  logic [Ports-1:0] KillPorts = '0,
    localparam int unsigned TidBits    = (Threads > 1) ? $clog2(Threads) : 1,
    localparam int unsigned EntryBits  = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic [     Ports-1:0]                            we_i,
    input  logic [     Ports-1:0][ThreadBits-1:0]            thread_i,
    input  logic [     Ports-1:0][ IndexBits-1:0]            index_i,
    input  logic [     Ports-1:0][     Width-1:0]            data_i,
    // Commit kill of each thread, for the ports in KillPorts
    input  logic [   Threads-1:0]                            kill_i = '0,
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
  logic [Threads-1:0][Entries-1:FirstEntry][Ports-1:0] live;
  logic [Threads-1:0][                      Ports-1:0] port_live;
  logic [  Width-1:0]                                  read_data_q;

  // Apply the kill to each port's thread line before the index decode. The kill arrives late,
  // and this keeps its load to one gate per killable port and thread.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int p = 0; p < Ports; p++) begin
        port_live[t][p] = we_i[p] && thread_i[p] == ThreadBits'(t) && !(KillPorts[p] && kill_i[t]);
      end
    end
  end

  // Decode the write ports, which are one-hot per entry once the kill is applied
  // The data are chosen without the kill. Data of a port that cannot be killed win, because
  // a killable write meets another write only when it is killed.
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      for (int r = FirstEntry; r < Entries; r++) begin
        logic             fixed_hit;
        logic [Width-1:0] fixed_data;
        logic [Width-1:0] killable_data;
        fixed_hit     = 1'b0;
        fixed_data    = '0;
        killable_data = '0;
        for (int p = 0; p < Ports; p++) begin
          hit[t][r][p]  = we_i[p] && thread_i[p] == ThreadBits'(t) && index_i[p] == IndexBits'(r);
          live[t][r][p] = port_live[t][p] && index_i[p] == IndexBits'(r);
          if (hit[t][r][p] && KillPorts[p]) killable_data = killable_data | data_i[p];
          if (hit[t][r][p] && !KillPorts[p]) begin
            fixed_hit  = 1'b1;
            fixed_data = fixed_data | data_i[p];
          end
        end
        write_en[t][r]   = |live[t][r];
        write_data[t][r] = fixed_hit ? fixed_data : killable_data;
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
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(live[t][r]))
      else $error("two writes to entry %0d of thread %0d in one cycle", r, t);
    end
  end
`endif

endmodule
