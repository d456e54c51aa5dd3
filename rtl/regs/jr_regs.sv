// APB4 register block, job queue and frame sequencing
module jr_regs
  import jr_pkg::*;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096,
  parameter int RDO_CAND = 3
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,

  // APB4 slave
  input  logic                         i_psel,
  input  logic                         i_penable,
  input  logic                         i_pwrite,
  input  logic [APB_ADDR_W-1:0]        i_paddr,
  input  logic [APB_DATA_W-1:0]        i_pwdata,
  input  logic [APB_DATA_W/8-1:0]      i_pstrb,
  input  logic [2:0]                   i_pprot,
  output logic [APB_DATA_W-1:0]        o_prdata,
  output logic                         o_pready,
  output logic                         o_pslverr,
  output logic                         o_irq,

  // Frame sequencing
  output jr_cfg_t                      o_cfg,
  output logic                         o_frame_start,
  output logic                         o_frame_active,
  output logic                         o_abort,
  input  logic                         i_frame_idle,
  output logic [NUM_UNITS-1:0]         o_unit_en,

  // Frame result
  input  logic [31:0]                  i_frame_bytes,
  input  logic [31:0]                  i_qp_sum,
  input  logic                         i_err_read,
  input  logic                         i_err_write,
  input  logic                         i_oversize_seg,
  input  logic [31:0]                  i_frame_offset,

  // Stream ring
  output logic [AXI_ADDR_W-1:0]        o_ring_base,
  output logic [AXI_ADDR_W-1:0]        o_ring_size,
  output logic [AXI_ADDR_W-1:0]        o_ring_rptr,
  input  logic [AXI_ADDR_W-1:0]        i_ring_wptr
);
endmodule
