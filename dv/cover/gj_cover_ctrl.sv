// Cover points of the register port and debug access

module gj_cover_ctrl (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [15:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic        pready_i,
    input logic        pslverr_i,
    input logic [ 4:0] dbg_index_i,
    input logic        dbg_pred_i,
    input logic        dbg_scalar_we_i,
    input logic        dbg_agu_we_i
);

  logic access_done, thread_block, debug_start;

  assign access_done = psel_i && penable_i && pready_i;
  assign thread_block = paddr_i[15:12] == 4'h1;
  assign debug_start = access_done && pwrite_i && thread_block
                    && paddr_i[9:0] == 10'h068 && pwdata_i[1:0] != 2'b00;

  // Debug register access
  debug_write_scalar: cover property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_scalar_we_i && !dbg_pred_i);
  debug_write_predicate: cover property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_scalar_we_i && dbg_pred_i);
  debug_write_address: cover property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_agu_we_i && !dbg_index_i[3]);
  debug_write_modifier: cover property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_agu_we_i && dbg_index_i[3]);
  debug_read_started: cover property (@(posedge clk_i) disable iff (!rst_ni)
    debug_start && pwdata_i[0] && !pslverr_i);
  debug_start_refused: cover property (@(posedge clk_i) disable iff (!rst_ni)
    debug_start && pslverr_i);

  // Reset of the register port in mid-access and the first cycle after it
  reset_in_access: cover property (@(posedge clk_i) rst_ni && psel_i ##1 !rst_ni);
  access_after_reset: cover property (@(posedge clk_i)
    !rst_ni ##1 rst_ni && psel_i);

endmodule

bind gj_ctrl gj_cover_ctrl u_cover_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (apb_req_i.psel),
    .penable_i      (apb_req_i.penable),
    .pwrite_i       (apb_req_i.pwrite),
    .paddr_i        (apb_req_i.paddr),
    .pwdata_i       (apb_req_i.pwdata),
    .pready_i       (apb_rsp_o.pready),
    .pslverr_i      (apb_rsp_o.pslverr),
    .dbg_index_i    (dbg_index_o),
    .dbg_pred_i     (dbg_pred_o),
    .dbg_scalar_we_i(dbg_scalar_we_o),
    .dbg_agu_we_i   (dbg_agu_we_o)
);
