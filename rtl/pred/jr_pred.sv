// Intra prediction for stage 2, one 4x4 block per cycle
module jr_pred
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  jr_cfg_t                                     i_cfg,
  input  logic                                        i_frame_start,

  input  logic                                        i_ctu_start,
  input  jr_ctu_desc_t                                i_ctu,
  input  logic                                        i_cmd_valid,
  input  jr_blk_cmd_t                                 i_cmd,

  // Source store, stage-2 port
  output logic                                        o_src_rd_en,
  output logic [SRC_SLOT_W-1:0]                       o_src_rd_slot,
  output logic [SRC_ADDR_W-1:0]                       o_src_rd_addr,
  input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0]  i_src_rd_data,

  // Neighbour samples from jr_recon, one cycle latency
  output logic                                        o_nb_rd_en,
  output logic [1:0]                                  o_nb_rd_comp,
  output logic                                        o_nb_rd_col,
  output logic signed [7:0]                           o_nb_rd_x,
  output logic signed [7:0]                           o_nb_rd_y,
  input  logic [15:0][BIT_DEPTH-1:0]                  i_nb_rd_data,

  // Prediction and source block out
  output logic                                        o_blk_valid,
  output jr_blk_cmd_t                                 o_blk_cmd,
  output logic [15:0][BIT_DEPTH-1:0]                  o_blk_pred,
  output logic [15:0][BIT_DEPTH-1:0]                  o_blk_src,

  output logic                                        o_idle
);
endmodule
