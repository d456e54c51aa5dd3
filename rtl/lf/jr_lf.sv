// Deblocking, SAO and recon write-back
module jr_lf
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  jr_cfg_t                                     i_cfg,
  input  logic                                        i_frame_start,
  input  logic                                        i_abort,

  input  logic                                        i_desc_valid,
  output logic                                        o_desc_ready,
  input  jr_ctu_desc_t                                i_desc,

  // Recon CTU buffer
  output logic                                        o_rec_rd_en,
  output logic                                        o_rec_rd_slot,
  output logic [REC_ADDR_W-1:0]                       o_rec_rd_addr,
  input  logic [15:0][BIT_DEPTH-1:0]                  i_rec_rd_data,
  input  logic [63:0][QP_W-1:0]                       i_qpy_map,
  input  logic [255:0][1:0]                           i_edge_map,
  output logic                                        o_recon_release,

  // Source store, for SAO statistics
  output logic                                        o_src_rd_en,
  output logic [SRC_SLOT_W-1:0]                       o_src_rd_slot,
  output logic [SRC_ADDR_W-1:0]                       o_src_rd_addr,
  input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0]  i_src_rd_data,
  output logic                                        o_slot_release,

  // SAO parameters to the coder
  output logic                                        o_sao_valid,
  input  logic                                        i_sao_ready,
  output jr_sao_t                                     o_sao,

  // Recon writes
  output logic                                        o_aw_valid,
  input  logic                                        i_aw_ready,
  output jr_aw_t                                      o_aw,
  output logic                                        o_w_valid,
  input  logic                                        i_w_ready,
  output jr_w_t                                       o_w,
  input  logic                                        i_b_valid,
  output logic                                        o_b_ready,
  input  logic [1:0]                                  i_b_resp,

  output logic                                        o_err_write,
  output logic                                        o_idle
);
endmodule
