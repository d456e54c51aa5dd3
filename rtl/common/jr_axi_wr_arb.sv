// Write arbiter: recon and stream writers onto one AXI4 write channel
module jr_axi_wr_arb
  import jr_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,

  // Writer 0: recon
  input  logic                          i_aw0_valid,
  output logic                          o_aw0_ready,
  input  jr_aw_t                        i_aw0,
  input  logic                          i_w0_valid,
  output logic                          o_w0_ready,
  input  jr_w_t                         i_w0,
  output logic                          o_b0_valid,
  input  logic                          i_b0_ready,
  output logic [1:0]                    o_b0_resp,

  // Writer 1: stream
  input  logic                          i_aw1_valid,
  output logic                          o_aw1_ready,
  input  jr_aw_t                        i_aw1,
  input  logic                          i_w1_valid,
  output logic                          o_w1_ready,
  input  jr_w_t                         i_w1,
  output logic                          o_b1_valid,
  input  logic                          i_b1_ready,
  output logic [1:0]                    o_b1_resp,

  // AXI4 write channels
  output logic [AXI_ID_W-1:0]           o_awid,
  output logic [AXI_ADDR_W-1:0]         o_awaddr,
  output logic [AXI_LEN_W-1:0]          o_awlen,
  output logic                          o_awvalid,
  input  logic                          i_awready,
  output logic [AXI_DATA_W-1:0]         o_wdata,
  output logic [AXI_STRB_W-1:0]         o_wstrb,
  output logic                          o_wlast,
  output logic                          o_wvalid,
  input  logic                          i_wready,
  input  logic [AXI_ID_W-1:0]           i_bid,
  input  logic [1:0]                    i_bresp,
  input  logic                          i_bvalid,
  output logic                          o_bready,

  output logic                          o_idle
);
endmodule
