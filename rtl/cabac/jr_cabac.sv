// Coefficient ring, binarization and arithmetic coding
module jr_cabac
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  jr_cfg_t                       i_cfg,
  input  logic                          i_frame_start,
  input  logic                          i_abort,

  // Coefficient ring, written by stage 2
  input  logic                          i_ring_wr_en,
  input  logic [RING_AW-1:0]            i_ring_wr_addr,
  input  logic [RING_W-1:0]             i_ring_wr_data,
  input  logic                          i_ring_commit,
  input  logic [RING_AW:0]              i_ring_commit_ptr,
  output logic [RING_AW:0]              o_ring_rd_ptr,

  // SAO parameters
  input  logic                          i_sao_valid,
  output logic                          o_sao_ready,
  input  jr_sao_t                       i_sao,

  // Feedback after each CTU
  output logic                          o_fb_valid,
  output jr_fb_t                        o_fb,
  output jr_ctx_set_t                   o_fb_ctx,

  // Tokens to the NAL packer
  output logic                          o_tok_valid,
  input  logic                          i_tok_ready,
  output jr_tok_t                       o_tok,
  input  logic [31:0]                   i_seg_bytes,

  output logic                          o_idle
);
endmodule
