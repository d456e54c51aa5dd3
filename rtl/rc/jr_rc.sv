// Rate control: CTU and QG QPs, bit allowance
module jr_rc
  import jr_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  jr_cfg_t                       i_cfg,
  input  logic                          i_frame_start,
  input  logic                          i_abort,

  input  logic                          i_desc_valid,
  output logic                          o_desc_ready,
  input  jr_ctu_desc_t                  i_desc,
  input  logic [31:0]                   i_satd_ctu,
  input  logic [QG_PER_CTU-1:0][23:0]   i_satd_qg,

  output logic                          o_desc_valid,
  input  logic                          i_desc_ready,
  output jr_ctu_desc_t                  o_desc,
  output jr_qp_set_t                    o_qp_set,

  input  logic                          i_fb_valid,
  input  jr_fb_t                        i_fb,

  output logic [31:0]                   o_qp_sum,
  output logic                          o_idle
);
endmodule
