// Dequantization, inverse transform, reconstruction and the recon buffers
module jr_recon
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  jr_cfg_t                           i_cfg,
  input  logic                              i_frame_start,

  input  logic                              i_ctu_start,
  input  jr_ctu_desc_t                      i_ctu,

  // Prediction and source blocks from jr_pred
  input  logic                              i_blk_valid,
  input  jr_blk_cmd_t                       i_blk_cmd,
  input  logic [15:0][BIT_DEPTH-1:0]        i_blk_pred,
  input  logic [15:0][BIT_DEPTH-1:0]        i_blk_src,

  // Levels from jr_xfm
  input  logic                              i_cg_valid,
  input  jr_blk_cmd_t                       i_cg_cmd,
  input  logic [15:0][COEF_W-1:0]           i_cg_lvl,

  // Control from jr_rdo
  input  logic                              i_keep_valid,
  input  logic                              i_keep,
  input  logic                              i_cu_valid,
  input  jr_rec_cu_t                        i_cu,
  input  logic                              i_commit,
  input  logic                              i_rollback,

  // Results to jr_rdo
  output logic                              o_tu_done_valid,
  output jr_blk_cmd_t                       o_tu_done_cmd,
  output logic [31:0]                       o_tu_sse,
  output logic                              o_blk_done_valid,
  output jr_blk_cmd_t                       o_blk_done_cmd,

  // Neighbour samples for jr_pred
  input  logic                              i_nb_rd_en,
  input  logic [1:0]                        i_nb_rd_comp,
  input  logic                              i_nb_rd_col,
  input  logic signed [7:0]                 i_nb_rd_x,
  input  logic signed [7:0]                 i_nb_rd_y,
  output logic [15:0][BIT_DEPTH-1:0]        o_nb_rd_data,

  // Recon CTU buffer read by jr_lf, one cycle latency
  input  logic                              i_lf_rd_en,
  input  logic                              i_lf_rd_slot,
  input  logic [REC_ADDR_W-1:0]             i_lf_rd_addr,
  output logic [15:0][BIT_DEPTH-1:0]        o_lf_rd_data,
  output logic [63:0][QP_W-1:0]             o_lf_qpy_map,
  output logic [255:0][1:0]                 o_lf_edge_map,

  output logic                              o_idle
);
endmodule
