// Parameter sets, slice headers, emulation prevention and the stream ring
module jr_nal
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  jr_cfg_t                       i_cfg,
  input  logic                          i_frame_start,
  input  logic                          i_abort,

  input  logic                          i_tok_valid,
  output logic                          o_tok_ready,
  input  jr_tok_t                       i_tok,
  output logic [31:0]                   o_seg_bytes,

  // Stream writes
  output logic                          o_aw_valid,
  input  logic                          i_aw_ready,
  output jr_aw_t                        o_aw,
  output logic                          o_w_valid,
  input  logic                          i_w_ready,
  output jr_w_t                         o_w,
  input  logic                          i_b_valid,
  output logic                          o_b_ready,
  input  logic [1:0]                    i_b_resp,

  // Stream ring
  input  logic [AXI_ADDR_W-1:0]         i_ring_base,
  input  logic [AXI_ADDR_W-1:0]         i_ring_size,
  input  logic [AXI_ADDR_W-1:0]         i_ring_rptr,
  output logic [AXI_ADDR_W-1:0]         o_ring_wptr,

  // Frame result
  output logic [31:0]                   o_frame_bytes,
  output logic [31:0]                   o_frame_offset,
  output logic                          o_oversize_seg,
  output logic                          o_err_write,
  output logic                          o_idle
);
endmodule
