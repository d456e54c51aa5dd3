// Dequantization and inverse transform
module jr_itx
  import jr_pkg::*;
  import jr_xfm_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  jr_cfg_t                   i_cfg,

  input  logic                      i_valid,
  input  jr_blk_cmd_t               i_cmd,
  input  logic [15:0][COEF_W-1:0]   i_lvl,

  output logic                      o_valid,
  output jr_blk_cmd_t               o_cmd,
  output logic signed [15:0][15:0]  o_resid,

  output logic                      o_idle
);
  assign o_valid = 1'b0;
  assign o_cmd = '0;
  assign o_resid = '0;
  assign o_idle = 1'b1;
endmodule
