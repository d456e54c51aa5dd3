// Rough mode decision, nine lanes over four batches
module jr_rmd
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096,
  parameter int RDO_CAND = 3
) (
  input  logic                                        i_clk,
  input  logic                                        i_rst_n,
  input  jr_cfg_t                                     i_cfg,
  input  logic                                        i_frame_start,
  input  logic                                        i_abort,

  input  logic                                        i_desc_valid,
  output logic                                        o_desc_ready,
  input  jr_ctu_desc_t                                i_desc,

  output logic                                        o_src_rd_en,
  output logic [SRC_SLOT_W-1:0]                       o_src_rd_slot,
  output logic [SRC_ADDR_W-1:0]                       o_src_rd_addr,
  input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0]  i_src_rd_data,

  output logic                                        o_desc_valid,
  input  logic                                        i_desc_ready,
  output jr_ctu_desc_t                                o_desc,
  output logic [31:0]                                 o_satd_ctu,
  output logic [QG_PER_CTU-1:0][23:0]                 o_satd_qg,

  // Candidate lists, read by stage 2 with one cycle latency
  input  logic                                        i_cand_rd_en,
  input  logic                                        i_cand_rd_slot,
  input  logic [PU_IDX_W-1:0]                         i_cand_rd_pu,
  output logic [RDO_CAND-1:0][MODE_W-1:0]             o_cand_rd_modes,
  input  logic                                        i_cand_release,

  output logic                                        o_idle
);
endmodule
