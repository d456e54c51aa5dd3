// APB4 signals between the host model and the block
interface jr_tb_apb_if (
    input logic i_clk,
    input logic i_rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  a_no_wait_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) psel && penable |-> pready)
  else $error("apb: PREADY low in an access phase");

  a_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) psel && penable |-> !$isunknown(
      {pslverr, prdata}
  ))
  else $error("apb: response unknown in an access phase");

endinterface
