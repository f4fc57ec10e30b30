// Single-port RAM

module gj_ram_1rw #(
    parameter  int unsigned Depth     = 512,
    parameter  int unsigned Width     = 64,
    parameter  bit          ByteWrite = 1'b0,
    localparam int unsigned AddrBits  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned MaskBits  = ByteWrite ? Width / 8 : 1
) (
    input  logic                clk_i,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    // The mask is ignored without ByteWrite
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [MaskBits-1:0] be_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

`ifdef GJ_ASAP7_MACROS
  if (ByteWrite && Depth == 512) begin : g_fakeram_512x8
    // Build each byte lane from one byte-wide macro
    logic [MaskBits-1:0][7:0] lane_rdata;

    for (genvar b = 0; b < MaskBits; b++) begin : g_lane
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i && (!we_i || be_i[b])),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[8*b+:8]),
          .rd_out (lane_rdata[b])
      );
    end

    // Keep read data across writes and idle cycles
    logic [Width-1:0] rdata_q;
    logic             read_q;

    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= lane_rdata;
      end
    end

    assign rdata_o = read_q ? lane_rdata : rdata_q;
  end else if (!ByteWrite && Depth % 256 == 0 && Width % 256 == 0) begin : g_fakeram7_256x256
    // Tile 256 x 256 macros in rows of depth and columns of width
    localparam int unsigned Rows = Depth / 256;
    localparam int unsigned Columns = Width / 256;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

    logic [   Rows-1:0][Width-1:0] row_rdata;
    logic [RowBits-1:0]            row_sel;
    logic [RowBits-1:0]            row_q;
    logic [  Width-1:0]            rdata_q;
    logic                          read_q;

    if (Rows > 1) begin : g_row_sel
      assign row_sel = addr_i[AddrBits-1-:RowBits];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && row_sel == RowBits'(r)),
            .we_in  (we_i),
            .addr_in(addr_i[7:0]),
            .wd_in  (wdata_i[256*c+:256]),
            .rd_out (row_rdata[r][256*c+:256])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        row_q <= row_sel;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        rdata_q <= row_rdata[row_q];
      end
    end

    assign rdata_o = read_q ? row_rdata[row_q] : rdata_q;
  end else begin : g_no_macro
    $fatal(1, "gj_ram_1rw: no ASAP7 macro for %0d x %0d", Depth, Width);
  end
`else
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] bit_enable;

  // Expand the byte mask to bits
  if (ByteWrite) begin : g_byte_mask
    for (genvar b = 0; b < MaskBits; b++) begin : g_lane
      assign bit_enable[8*b+:8] = {8{be_i[b]}};
    end
  end else begin : g_full_mask
    assign bit_enable = '1;
  end

  // Write under the bit mask
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem[addr_i] <= (mem[addr_i] & ~bit_enable) | (wdata_i & bit_enable);
    end
  end

  // Read data appears the next cycle and holds until the next read
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= mem[addr_i];
    end
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !$isunknown(req_i));
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
  if (Depth != 2 ** AddrBits) begin : g_depth_check
    assert property (@(posedge clk_i) req_i |-> addr_i < AddrBits'(Depth))
    else $error("gj_ram_1rw: address %0d past depth %0d", addr_i, Depth);
  end

  initial begin
    assert (!ByteWrite || Width % 8 == 0)
    else $fatal(1, "gj_ram_1rw: byte writes need a width in whole bytes");
  end
`endif

endmodule
