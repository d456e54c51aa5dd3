// Line buffers of the CTU row above: the four deblocking lines, one 4x4 block
// a word, and the two SAO lines beside them
module jr_lf_line
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter  int BIT_DEPTH     = 10,
    parameter  int MAX_PIC_WIDTH = 4096,
    localparam int BLK_W         = 16 * BIT_DEPTH,
    localparam int LINE_AW       = $clog2(MAX_PIC_WIDTH / 2)
) (
    input logic i_clk,
    input logic i_sao_on,

    // Load: window row 0, luma blocks 0 to 16, then Cb and Cr blocks 0 to 8
    input  logic                                i_load,
    input  logic [          8:0]                i_load_index,
    input  logic [PIC_DIM_W-1:0]                i_x0,
    input  logic                                i_first_col,
    input  logic                                i_first_row,
    output logic                                o_read,
    output logic [    BLK_W-1:0]                o_blk,
    output logic [          7:0][BIT_DEPTH-1:0] o_sao,

    // Store of the CTB's bottom block row for the CTU below
    input logic                              i_store,
    input logic [LINE_AW-1:0]                i_store_addr,
    input logic [  BLK_W-1:0]                i_store_blk,
    input logic [        7:0][BIT_DEPTH-1:0] i_store_sao
);

  // Rounded up to a power of two, so no address passes the end
  localparam int LINE_DEPTH = 1 << LINE_AW;
  localparam logic [LINE_AW-1:0] LINE_BASE_CB = LINE_AW'(MAX_PIC_WIDTH / 4);
  localparam logic [LINE_AW-1:0] LINE_BASE_CR = LINE_AW'(MAX_PIC_WIDTH / 4 + MAX_PIC_WIDTH / 8);

  logic line_en;
  logic [LINE_AW-1:0] line_addr;

  always_comb begin
    line_en   = 1'b0;
    line_addr = '0;
    if (i_load) begin
      if (i_load_index < 9'(WIN_LUMA)) begin
        line_addr = LINE_AW'(i_x0 >> 2) + LINE_AW'(i_load_index) - LINE_AW'(1);
        line_en   = !i_first_row && !(i_first_col && i_load_index == '0);
      end else if (i_load_index < 9'(WIN_LUMA + WIN_CHROMA)) begin
        line_addr = LINE_BASE_CB + LINE_AW'(i_x0 >> 3) + LINE_AW'(i_load_index - 9'(WIN_LUMA)) -
            LINE_AW'(1);
        line_en = !i_first_row && !(i_first_col && i_load_index == 9'(WIN_LUMA));
      end else begin
        line_addr = LINE_BASE_CR + LINE_AW'(i_x0 >> 3) +
            LINE_AW'(i_load_index - 9'(WIN_LUMA + WIN_CHROMA)) - LINE_AW'(1);
        line_en = !i_first_row && !(i_first_col && i_load_index == 9'(WIN_LUMA + WIN_CHROMA));
      end
    end else if (i_store) begin
      line_en   = 1'b1;
      line_addr = i_store_addr;
    end
  end

  assign o_read = line_en && !i_store;

  jr_ram_sp #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(BLK_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_en   (line_en),
      .i_we   (i_store),
      .i_addr (line_addr),
      .i_wdata(i_store_blk),
      .o_rdata(o_blk)
  );

  // The SAO lines are only kept while a slice SAO flag is set
  jr_ram_sp #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(8 * BIT_DEPTH)
  ) u_sao_line (
      .i_clk  (i_clk),
      .i_en   (line_en && i_sao_on),
      .i_we   (i_store),
      .i_addr (line_addr),
      .i_wdata(i_store_sao),
      .o_rdata(o_sao)
  );

`ifndef SYNTHESIS
  a_load_or_store :
  assert property (@(posedge i_clk) !(i_load && i_store));
`endif
endmodule
