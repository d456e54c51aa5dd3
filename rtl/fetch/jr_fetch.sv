// Source fetch and the four-slot source store
module jr_fetch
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

  // AXI4 read address and data
  output logic                                        o_ar_valid,
  input  logic                                        i_ar_ready,
  output logic [AXI_ADDR_W-1:0]                       o_ar_addr,
  output logic [AXI_LEN_W-1:0]                        o_ar_len,
  input  logic                                        i_r_valid,
  output logic                                        o_r_ready,
  input  logic [AXI_DATA_W-1:0]                       i_r_data,
  input  logic [1:0]                                  i_r_resp,
  input  logic                                        i_r_last,

  // CTU descriptors to the rough decision
  output logic                                        o_desc_valid,
  input  logic                                        i_desc_ready,
  output jr_ctu_desc_t                                o_desc,
  input  logic                                        i_slot_release,

  // Store read ports, one cycle latency
  input  logic                                        i_rmd_rd_en,
  input  logic [SRC_SLOT_W-1:0]                       i_rmd_rd_slot,
  input  logic [SRC_ADDR_W-1:0]                       i_rmd_rd_addr,
  output logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0]  o_rmd_rd_data,
  input  logic                                        i_s2_rd_en,
  input  logic [SRC_SLOT_W-1:0]                       i_s2_rd_slot,
  input  logic [SRC_ADDR_W-1:0]                       i_s2_rd_addr,
  output logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0]  o_s2_rd_data,
  input  logic                                        i_lf_rd_en,
  input  logic [SRC_SLOT_W-1:0]                       i_lf_rd_slot,
  input  logic [SRC_ADDR_W-1:0]                       i_lf_rd_addr,
  output logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0]  o_lf_rd_data,

  output logic                                        o_err_read,
  output logic                                        o_idle
);
endmodule
