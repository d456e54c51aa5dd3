// Residual, forward transform and quantization
module jr_xfm
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  jr_cfg_t                           i_cfg,

  input  logic                              i_blk_valid,
  input  jr_blk_cmd_t                       i_blk_cmd,
  input  logic [15:0][BIT_DEPTH-1:0]        i_blk_pred,
  input  logic [15:0][BIT_DEPTH-1:0]        i_blk_src,

  output logic                              o_cg_valid,
  output jr_blk_cmd_t                       o_cg_cmd,
  output logic [15:0][COEF_W-1:0]           o_cg_lvl,

  output logic                              o_idle
);
endmodule
