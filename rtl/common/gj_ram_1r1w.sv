// Two-port RAM, one read and one write

module gj_ram_1r1w #(
    parameter int unsigned Depth    = 32,
    parameter int unsigned Width    = 256,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i
);

`ifdef GJ_ASAP7_MACROS
  if (Depth == 32) begin : g_fakeregfile_32x46
    // Slice the width into 46-bit register-file macros
    localparam int unsigned MacroBits = 46;
    localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
    localparam int unsigned PaddedBits = Columns * MacroBits;

    logic [PaddedBits-1:0] padded_wdata;
    logic [PaddedBits-1:0] padded_rdata;
    logic [     Width-1:0] rdata_q;
    logic                  read_q;

    assign padded_wdata = PaddedBits'(wdata_i);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(padded_rdata[MacroBits*c+:MacroBits]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (padded_wdata[MacroBits*c+:MacroBits]),
          .wmask_in ({MacroBits{1'b1}})
      );
    end

    // Keep read data across idle cycles
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= padded_rdata[Width-1:0];
      end
    end

    assign rdata_o = read_q ? padded_rdata[Width-1:0] : rdata_q;
  end else begin : g_no_macro
    $fatal(1, "gj_ram_1r1w: no ASAP7 macro for %0d x %0d", Depth, Width);
  end
`else
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  // A read of the address being written returns the old data
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}));
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));

  if (Depth != 2 ** AddrBits) begin : g_depth_check
    assert property (@(posedge clk_i) re_i |-> raddr_i < AddrBits'(Depth));
    assert property (@(posedge clk_i) we_i |-> waddr_i < AddrBits'(Depth));
  end
`endif

endmodule
