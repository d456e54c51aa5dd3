// Stage-2 control: fine decision, reconstruction schedule and syntax records
module jr_rdo
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096,
  parameter int RDO_CAND = 3
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  jr_cfg_t                           i_cfg,
  input  logic                              i_frame_start,
  input  logic                              i_abort,

  // CTU in from rate control
  input  logic                              i_desc_valid,
  output logic                              o_desc_ready,
  input  jr_ctu_desc_t                      i_desc,
  input  jr_qp_set_t                        i_qp_set,

  // Rough candidates
  output logic                              o_cand_rd_en,
  output logic                              o_cand_rd_slot,
  output logic [PU_IDX_W-1:0]               o_cand_rd_pu,
  input  logic [RDO_CAND-1:0][MODE_W-1:0]   i_cand_rd_modes,
  output logic                              o_cand_release,

  // Coder feedback, lag 3
  input  logic                              i_fb_valid,
  input  jr_fb_t                            i_fb,
  input  jr_ctx_set_t                       i_fb_ctx,

  // CTU context and block commands to the datapath
  output logic                              o_ctu_start,
  output jr_ctu_desc_t                      o_ctu,
  output logic                              o_cmd_valid,
  output jr_blk_cmd_t                       o_cmd,

  // Quantized levels from jr_xfm
  input  logic                              i_cg_valid,
  input  jr_blk_cmd_t                       i_cg_cmd,
  input  logic [15:0][COEF_W-1:0]           i_cg_lvl,

  // Results from jr_recon
  input  logic                              i_tu_done_valid,
  input  jr_blk_cmd_t                       i_tu_done_cmd,
  input  logic [31:0]                       i_tu_sse,
  input  logic                              i_blk_done_valid,
  input  jr_blk_cmd_t                       i_blk_done_cmd,

  // Reconstruction control to jr_recon
  output logic                              o_keep_valid,
  output logic                              o_keep,
  output logic                              o_cu_valid,
  output jr_rec_cu_t                        o_cu,
  output logic                              o_commit,
  output logic                              o_rollback,

  // Coefficient ring writes
  output logic                              o_ring_wr_en,
  output logic [RING_AW-1:0]                o_ring_wr_addr,
  output logic [RING_W-1:0]                 o_ring_wr_data,
  output logic                              o_ring_commit,
  output logic [RING_AW:0]                  o_ring_commit_ptr,
  input  logic [RING_AW:0]                  i_ring_rd_ptr,

  // CTU out to the loop filter
  output logic                              o_desc_valid,
  input  logic                              i_desc_ready,
  output jr_ctu_desc_t                      o_desc,
  input  logic                              i_recon_release,

  output logic                              o_idle
);
endmodule
