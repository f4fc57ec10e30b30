// Vector units as wired in the top

module tb_vector_dut
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  gj_op_t   [   NumSlots-1:0]              rd_op_i,
    input  logic     [    Threads-1:0]              kill_i,
    input  logic     [   NumSlots-1:0]              ex1_guard_i,
    input  logic     [   NumSlots-1:0][       31:0] ex1_sa_i,
    input  logic     [   NumSlots-1:0][       31:0] ex1_sb_i,
    output logic     [   NumSlots-1:0][VecBits-1:0] ex1_va_o,
    output logic     [   NumSlots-1:0][VecBits-1:0] ex1_vb_o,
    input  gj_lane_t [ReturnLanes-1:0]              lane_i,
    input  gj_lane_t [ReturnLanes-1:0]              lane_next_i,
    input  logic     [ReturnLanes-1:0][VecBits-1:0] lane_data_i,
    input  gj_crw_t                                 crw_i,
    output gj_vwb_t  [            1:0]              mac_wb_o,
    output logic     [            1:0][VecBits-1:0] mac_wdata_o,
    output gj_vwb_t  [            1:0]              alu_wb_o,
    output logic     [            1:0][VecBits-1:0] alu_wdata_o,
    output gj_swb_t                                 v2_swb_o,
    output logic     [    Threads-1:0]              sat_o,
    output logic     [    Threads-1:0][       61:0] gold_o,
    input  logic     [ ThreadBits-1:0]              dbg_thread_i,
    input  logic     [            4:0]              dbg_index_i,
    input  logic     [            5:0]              dbg_word_i,
    input  logic                                    dbg_vector_we_i,
    input  logic                                    dbg_acc_we_i,
    input  logic     [           31:0]              dbg_wdata_i,
    output logic     [           31:0]              dbg_vector_rdata_o,
    output logic     [           31:0]              dbg_acc_rdata_o
);

  gj_vwb_t [1:0] alu_bypass;
  gj_vwb_t [1:0] alu_wb_next;
  gj_vwb_t [1:0] mac_wb_next;

  gj_vrf #(
      .Cfg(Cfg)
  ) u_vrf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_op_i      (rd_op_i),
      .ex1_va_o     (ex1_va_o),
      .ex1_vb_o     (ex1_vb_o),
      .mac_wb_i     (mac_wb_o),
      .mac_wb_next_i(mac_wb_next),
      .mac_wdata_i  (mac_wdata_o),
      .alu_wb_i     (alu_wb_o),
      .alu_bypass_i (alu_bypass),
      .alu_wb_next_i(alu_wb_next),
      .alu_wdata_i  (alu_wdata_o),
      .lane_i       (lane_i),
      .lane_next_i  (lane_next_i),
      .lane_data_i  (lane_data_i),
      .dbg_thread_i (dbg_thread_i),
      .dbg_index_i  (dbg_index_i),
      .dbg_word_i   (dbg_word_i),
      .dbg_we_i     (dbg_vector_we_i),
      .dbg_wdata_i  (dbg_wdata_i),
      .dbg_rdata_o  (dbg_vector_rdata_o)
  );

  gj_vmac #(
      .Cfg(Cfg)
  ) u_vmac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_op_i     (rd_op_i),
      .kill_i      (kill_i),
      .ex1_guard_i (ex1_guard_i),
      .ex1_sb_i    (ex1_sb_i),
      .ex1_va_i    (ex1_va_o),
      .ex1_vb_i    (ex1_vb_o),
      .wb_o        (mac_wb_o),
      .wb_next_o   (mac_wb_next),
      .wdata_o     (mac_wdata_o),
      .crw_i       (crw_i),
      .sat_o       (sat_o),
      .dbg_thread_i(dbg_thread_i),
      .dbg_index_i (dbg_index_i),
      .dbg_word_i  (dbg_word_i),
      .dbg_we_i    (dbg_acc_we_i),
      .dbg_wdata_i (dbg_wdata_i),
      .dbg_rdata_o (dbg_acc_rdata_o)
  );

  gj_valu #(
      .Cfg(Cfg)
  ) u_valu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_op_i    (rd_op_i),
      .kill_i     (kill_i),
      .ex1_guard_i(ex1_guard_i),
      .ex1_sa_i   (ex1_sa_i),
      .ex1_va_i   (ex1_va_o),
      .ex1_vb_i   (ex1_vb_o),
      .wb_o       (alu_wb_o),
      .wb_bypass_o(alu_bypass),
      .wb_next_o  (alu_wb_next),
      .wdata_o    (alu_wdata_o),
      .swb_o      (v2_swb_o),
      .crw_i      (crw_i),
      .gold_o     (gold_o)
  );

endmodule
