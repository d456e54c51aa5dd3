// Boundary rows and columns of the 4x4 blocks of one CTU, for intra references.
// Each 4x4 block leaves its bottom row in the row store and its right column in
// the column store, one bank per block column (rows) or block row (columns), so a
// TU's whole top row or left column is one read of every bank. Cb uses banks 0
// to 7 and Cr banks 8 to 15. The last line of the CTU is not kept here. With
// LEVELS above 1 the store holds luma only, one set of 16 words per level, and
// the level is the top of the word address.
module jr_pred_edge_store
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter  int BIT_DEPTH = 10,
    parameter  bit FORWARD   = 1'b0,
    parameter  int LEVELS    = 1,
    localparam int LEVEL_W   = (LEVELS > 1) ? $clog2(LEVELS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_wr_en,
    input logic [LEVEL_W-1:0]                i_wr_level,
    input logic [        1:0]                i_wr_comp,
    input logic [        3:0]                i_wr_bx,
    input logic [        3:0]                i_wr_by,
    input logic [       15:0][BIT_DEPTH-1:0] i_wr_blk,

    input  logic                               i_rd_en,
    input  logic [ LEVEL_W-1:0]                i_rd_level,
    input  logic [         1:0]                i_rd_comp,
    input  logic [         3:0]                i_rd_bx,
    input  logic [         3:0]                i_rd_by,
    output logic [  REF_SIDE:0][BIT_DEPTH-1:0] o_top,
    output logic [REF_SIDE-1:0][BIT_DEPTH-1:0] o_left
);

  localparam int WORD_W = 4 * BIT_DEPTH;
  localparam int DEPTH = (LEVELS > 1) ? LEVELS * 16 : NB_WORDS;
  localparam int ADDR_W = $clog2(DEPTH);

  // Word of a block row or column index, with the level above it
  function automatic logic [ADDR_W-1:0] word(input logic [LEVEL_W-1:0] level,
                                             input logic [1:0] comp, input logic [3:0] index);
    if (LEVELS > 1) return ADDR_W'({level, index});
    return ADDR_W'(nb_word(comp, index));
  endfunction

  logic [3:0] wr_last;
  logic [3:0] wr_row_bank;
  logic [3:0] wr_col_bank;
  logic wr_row_en;
  logic wr_col_en;
  logic rd_en;
  logic [WORD_W-1:0] wr_row_data;
  logic [WORD_W-1:0] wr_col_data;
  logic [ADDR_W-1:0] wr_row_addr;
  logic [ADDR_W-1:0] wr_col_addr;
  logic [ADDR_W-1:0] rd_row_addr;
  logic [ADDR_W-1:0] rd_col_addr;
  logic [NB_BANKS-1:0][3:0][BIT_DEPTH-1:0] row_q;
  logic [NB_BANKS-1:0][3:0][BIT_DEPTH-1:0] col_q;
  logic [1:0] rd_comp_r;
  logic [3:0] rd_bx_r;
  logic [3:0] rd_by_r;
  logic [NB_BANKS-1:0][3:0][BIT_DEPTH-1:0] row_data;
  logic [NB_BANKS-1:0][3:0][BIT_DEPTH-1:0] col_data;

  // Write side
  // Both ports are held off while i_rst_n is low. The callers' enables come from
  // flops with a synchronous reset, so in the first reset cycle they are still
  // unknown and could reach a word past the end of the RAM.
  always_comb begin
    wr_last = (i_wr_comp == COMP_Y) ? 4'd15 : 4'd7;
    wr_row_en = i_rst_n && i_wr_en && (i_wr_by != wr_last);
    wr_col_en = i_rst_n && i_wr_en && (i_wr_bx != wr_last);
    rd_en = i_rst_n && i_rd_en;
    wr_row_bank = (i_wr_comp == COMP_CR) ? {1'b1, i_wr_bx[2:0]} : i_wr_bx;
    wr_col_bank = (i_wr_comp == COMP_CR) ? {1'b1, i_wr_by[2:0]} : i_wr_by;
    wr_row_data = {i_wr_blk[15], i_wr_blk[14], i_wr_blk[13], i_wr_blk[12]};
    wr_col_data = {i_wr_blk[15], i_wr_blk[11], i_wr_blk[7], i_wr_blk[3]};
    wr_row_addr = word(i_wr_level, i_wr_comp, i_wr_by);
    wr_col_addr = word(i_wr_level, i_wr_comp, i_wr_bx);
    rd_row_addr = word(i_rd_level, i_rd_comp, (i_rd_by == '0) ? '0 : i_rd_by - 4'd1);
    rd_col_addr = word(i_rd_level, i_rd_comp, (i_rd_bx == '0) ? '0 : i_rd_bx - 4'd1);
  end

  for (genvar bank = 0; bank < NB_BANKS; bank++) begin : g_bank
    jr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_row (
        .i_clk    (i_clk),
        .i_wr_en  (wr_row_en && (wr_row_bank == 4'(bank))),
        .i_wr_addr(wr_row_addr),
        .i_wr_data(wr_row_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_row_addr),
        .o_rd_data(row_q[bank])
    );

    jr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_col (
        .i_clk    (i_clk),
        .i_wr_en  (wr_col_en && (wr_col_bank == 4'(bank))),
        .i_wr_addr(wr_col_addr),
        .i_wr_data(wr_col_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_col_addr),
        .o_rd_data(col_q[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_comp_r <= '0;
      rd_bx_r   <= '0;
      rd_by_r   <= '0;
    end else if (i_rd_en) begin
      rd_comp_r <= i_rd_comp;
      rd_bx_r   <= i_rd_bx;
      rd_by_r   <= i_rd_by;
    end
  end

  // Write forwarding. With FORWARD set, a read returns a block written in
  // its own cycle or in the cycle after it, which the RAM would miss. This
  // lets jr_recon report a block done before it is written.
  if (FORWARD) begin : g_forward
    logic [ADDR_W-1:0] rd_row_addr_r;
    logic [ADDR_W-1:0] rd_col_addr_r;
    logic row_held_r;
    logic col_held_r;
    logic [3:0] row_held_bank_r;
    logic [3:0] col_held_bank_r;
    logic [WORD_W-1:0] row_held_data_r;
    logic [WORD_W-1:0] col_held_data_r;
    logic row_now;
    logic col_now;

    // Write in the cycle of the read
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_held_r <= 1'b0;
        col_held_r <= 1'b0;
      end else begin
        row_held_r <= i_rd_en && wr_row_en && (wr_row_addr == rd_row_addr);
        col_held_r <= i_rd_en && wr_col_en && (wr_col_addr == rd_col_addr);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_addr_r   <= rd_row_addr;
        rd_col_addr_r   <= rd_col_addr;
        row_held_bank_r <= wr_row_bank;
        col_held_bank_r <= wr_col_bank;
        row_held_data_r <= wr_row_data;
        col_held_data_r <= wr_col_data;
      end
    end

    // Write in the cycle after the read, ahead of the held one
    assign row_now = wr_row_en && (wr_row_addr == rd_row_addr_r);
    assign col_now = wr_col_en && (wr_col_addr == rd_col_addr_r);

    always_comb begin
      for (int bank = 0; bank < NB_BANKS; bank++) begin
        row_data[bank] = row_q[bank];
        col_data[bank] = col_q[bank];
        if (row_now && wr_row_bank == 4'(bank)) begin
          row_data[bank] = wr_row_data;
        end else if (row_held_r && row_held_bank_r == 4'(bank)) begin
          row_data[bank] = row_held_data_r;
        end
        if (col_now && wr_col_bank == 4'(bank)) begin
          col_data[bank] = wr_col_data;
        end else if (col_held_r && col_held_bank_r == 4'(bank)) begin
          col_data[bank] = col_held_data_r;
        end
      end
    end
  end else begin : g_direct
    assign row_data = row_q;
    assign col_data = col_q;
  end

  // Only the last row and column of a block are kept
  logic unused_inner;
  assign unused_inner = ^{i_wr_blk[11:8], i_wr_blk[6:4], i_wr_blk[2:0]};

  if (LEVELS == 1) begin : g_one_level
    logic unused_level;
    assign unused_level = ^{i_wr_level, i_rd_level};
  end

  // Rotate the banks to the TU origin
  always_comb begin
    logic [3:0] bank;
    logic [3:0] base;
    logic [3:0] mask;
    base = (rd_comp_r == COMP_CR) ? 4'd8 : 4'd0;
    mask = (rd_comp_r == COMP_Y) ? 4'd15 : 4'd7;
    bank = base | ((rd_bx_r - 4'd1) & mask);
    o_top[0] = row_data[bank][3];
    for (int i = 0; i < REF_SIDE; i++) begin
      bank = base | ((rd_bx_r + 4'(i / 4)) & mask);
      o_top[i+1] = row_data[bank][i%4];
      bank = base | ((rd_by_r + 4'(i / 4)) & mask);
      o_left[i] = col_data[bank][i%4];
    end
  end

`ifndef SYNTHESIS
  if (LEVELS > 1) begin : g_luma_only
    a_luma_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_en -> i_wr_comp == COMP_Y) && (i_rd_en -> i_rd_comp == COMP_Y))
    else $error("jr_pred_edge_store: chroma access to a store of several levels");
  end
`endif

endmodule
