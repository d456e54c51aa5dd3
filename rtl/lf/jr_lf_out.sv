// Write-back sequencing of the loop filter window, with SAO applied
//
// We walk the finished part of the window one block row at a time, luma
// first, then Cb and Cr interleaved, staging each block in jr_lf_wb and then
// sending its rows as bursts. With SAO on, the written window moves one sample
// further up and left, because edge offset needs final neighbours on every
// side. Each written 4x4 block is then assembled from the block just read, the
// previous one and the last two rows of the block row above, and filtered on
// its way into staging.
module jr_lf_out
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_frame_start,

    // Frame and CTU
    input logic                  i_p010,
    input logic [ PIC_DIM_W-1:0] i_pic_w,
    input logic [ PIC_DIM_W-1:0] i_pic_h,
    input logic [ PIC_DIM_W-1:0] i_pic_w8,
    input logic [ PIC_DIM_W-1:0] i_pic_h8,
    input logic [AXI_ADDR_W-1:0] i_luma_base,
    input logic [AXI_ADDR_W-1:0] i_chroma_base,
    input logic [          15:0] i_stride,
    input logic [ PIC_DIM_W-1:0] i_x0,
    input logic [ PIC_DIM_W-1:0] i_y0,
    input logic                  i_first_col,
    input logic                  i_first_row,
    input logic                  i_last_col,
    input logic                  i_last_row,

    // SAO parameters of this CTB and of its left, upper and upper-left ones
    input logic          i_sao_on,
    input logic          i_ten_bit,
    input jr_sao_t [3:0] i_params,

    // Last two rows of the block row above the window (line buffer load), and
    // the same rows of the CTB's bottom block row for the CTU below
    input  logic                                i_line_valid,
    input  logic [          1:0]                i_line_comp,
    input  logic [BLK_IDX_W-1:0]                i_line_bx,
    input  logic [          7:0][BIT_DEPTH-1:0] i_line_data,
    input  logic [          1:0]                i_store_comp,
    input  logic [BLK_IDX_W-1:0]                i_store_bx,
    output logic [          7:0][BIT_DEPTH-1:0] o_store_data,

    // Control
    input  logic i_setup,
    input  logic i_run,
    input  logic i_aborting,
    output logic o_done,
    output logic o_rows_ready,

    // Work buffer reads, data one cycle later
    output logic                                o_rd_en,
    output logic [          1:0]                o_rd_comp,
    output logic [BLK_IDX_W-1:0]                o_rd_bx,
    output logic [BLK_IDX_W-1:0]                o_rd_by,
    input  logic                                i_blk_valid,
    input  logic [         15:0][BIT_DEPTH-1:0] i_blk,

    // AXI4 write channels
    output logic         o_aw_valid,
    input  logic         i_aw_ready,
    output jr_aw_t       o_aw,
    output logic         o_w_valid,
    input  logic         i_w_ready,
    output jr_w_t        o_w,
    input  logic         i_b_valid,
    output logic         o_b_ready,
    input  logic   [1:0] i_b_resp,

    output logic o_err_write,
    output logic o_idle
);

  // Left CTU's columns: one RAM word per block row and component, holding the
  // two columns of the block row's four rows. With SAO the walk reaches one
  // block row past the window.
  localparam int LEFT_LUMA_WORDS = WIN_LUMA + 1;
  localparam int LEFT_CHROMA_WORDS = WIN_CHROMA + 1;
  localparam int LEFT_DEPTH = LEFT_LUMA_WORDS + 2 * LEFT_CHROMA_WORDS;
  localparam int LEFT_ADDR_W = $clog2(LEFT_DEPTH);
  localparam int PARAM_CUR = 0;
  localparam int PARAM_LEFT = 1;
  localparam int PARAM_UP = 2;
  localparam int PARAM_UP_LEFT = 3;

  typedef enum logic [1:0] {
    WB_FILL,
    WB_WAIT,
    WB_ROWS,
    WB_EMIT
  } wb_state_e;

  typedef logic [15:0][BIT_DEPTH-1:0] blk_t;
  typedef logic [7:0][BIT_DEPTH-1:0] pair_rows_t;
  typedef logic [3:0][1:0][BIT_DEPTH-1:0] left_word_t;

  logic [1:0] setup_r;
  wb_state_e wb_state_r;
  logic wb_chroma_r;
  logic [BLK_IDX_W-1:0] wb_by_r;
  logic [BLK_IDX_W-1:0] wb_bx_r;
  logic wb_cr_r;
  logic [1:0] wb_wait_r;
  logic [AXI_ADDR_W-1:0] wb_addr_r;
  logic [PIC_DIM_W-1:0] wb_row_r;
  logic [PIC_DIM_W-1:0] luma_y_start;
  logic [PIC_DIM_W-1:0] chroma_y_start;
  logic [PIC_DIM_W-1:0] luma_y_end_r;
  logic [PIC_DIM_W-1:0] chroma_y_end_r;
  logic [BLK_IDX_W-1:0] luma_bx_end_r;
  logic [BLK_IDX_W-1:0] chroma_bx_end_r;
  logic [BLK_IDX_W-1:0] luma_by_end_r;
  logic [BLK_IDX_W-1:0] chroma_by_end_r;
  logic [7:0] luma_bytes_r;
  logic [7:0] chroma_bytes_r;
  logic [PIC_DIM_W+15:0] luma_offset_r;
  logic [PIC_DIM_W+15:0] chroma_offset_r;
  logic [PIC_DIM_W+15:0] product_r;
  logic [AXI_ADDR_W-1:0] above_rows;
  logic [6:0] luma_q_start_r;
  logic [6:0] luma_q_end_r;
  logic [6:0] chroma_q_start_r;
  logic [6:0] chroma_q_end_r;
  logic [BLK_IDX_W-1:0] wb_blk_pos_r;
  logic [1:0] wb_blk_comp_r;
  logic wb_rows_valid;
  logic wb_rows_ready;
  logic [3:0] wb_rows_en;
  logic [BLK_IDX_W-1:0] wb_bx_start;
  logic [BLK_IDX_W-1:0] wb_by_start;
  logic wb_fill_last;
  logic wb_plane_last;
  logic fill_step;

  // SAO stage
  logic fill_valid_r;
  logic fill_real_r;
  logic [1:0] fill_comp_r;
  logic [BLK_IDX_W-1:0] fill_bx_r;
  logic [BLK_IDX_W-1:0] fill_by_r;
  pair_rows_t line_r[3][WIN_LUMA];
  pair_rows_t prev_line_r[3];
  blk_t prev_blk_r[3];
  logic [1:0][1:0][BIT_DEPTH-1:0] left_top_r[3];
  logic [1:0][1:0][BIT_DEPTH-1:0] carry_r[3];
  logic left_rd_en;
  logic left_wr_en;
  logic [LEFT_ADDR_W-1:0] left_addr;
  left_word_t left_wr_data;
  left_word_t left_rd_data;
  pair_rows_t comp_above;
  pair_rows_t comp_prev_line;
  blk_t comp_prev_blk;
  logic [1:0][1:0][BIT_DEPTH-1:0] comp_left_top;
  logic [1:0][1:0][BIT_DEPTH-1:0] comp_carry;
  logic left_last_column;
  logic [5:0][5:0][BIT_DEPTH-1:0] hood;
  blk_t apply_blk;
  logic apply_valid_r;
  logic apply_emit_r;
  logic [1:0] apply_comp_r;
  logic [BLK_IDX_W-1:0] apply_pos_r;
  blk_t apply_blk_r;
  logic stage_valid;
  logic [BLK_IDX_W-1:0] stage_pos;
  logic [1:0] stage_comp;
  blk_t stage_blk;

  // Setup steps after the CTU's first load cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else begin
      setup_r <= {setup_r[0], i_setup};
    end
  end

  // Window of the CTU
  assign luma_y_start   = i_first_row ? '0 : i_y0 - PIC_DIM_W'(4) - PIC_DIM_W'(i_sao_on);
  assign chroma_y_start = i_first_row ? '0 : (i_y0 >> 1) - PIC_DIM_W'(4) - PIC_DIM_W'(i_sao_on);

  always_ff @(posedge i_clk) begin
    logic [PIC_DIM_W-1:0] shift;
    logic [PIC_DIM_W-1:0] x_start;
    logic [PIC_DIM_W-1:0] x_end;
    logic [PIC_DIM_W-1:0] xc_start;
    logic [PIC_DIM_W-1:0] xc_end;
    logic [PIC_DIM_W-1:0] y_end;
    logic [PIC_DIM_W-1:0] yc_end;
    shift = PIC_DIM_W'(i_sao_on);
    if (i_setup) begin
      x_start = i_first_col ? '0 : i_x0 - PIC_DIM_W'(4) - shift;
      x_end = i_last_col ? i_pic_w - PIC_DIM_W'(1) : i_x0 + PIC_DIM_W'(59) - shift;
      xc_start = i_first_col ? '0 : (i_x0 >> 1) - PIC_DIM_W'(4) - shift;
      xc_end = i_last_col ? (i_pic_w >> 1) - PIC_DIM_W'(1) : (i_x0 >> 1) + PIC_DIM_W'(27) - shift;
      y_end = i_last_row ? i_pic_h - PIC_DIM_W'(1) : i_y0 + PIC_DIM_W'(59) - shift;
      yc_end = i_last_row ? (i_pic_h >> 1) - PIC_DIM_W'(1) : (i_y0 >> 1) + PIC_DIM_W'(27) - shift;
      luma_bx_end_r <= BLK_IDX_W'((x_end + PIC_DIM_W'(4) + shift - i_x0) >> 2);
      chroma_bx_end_r <= BLK_IDX_W'((xc_end + PIC_DIM_W'(4) + shift - (i_x0 >> 1)) >> 2);
      luma_bytes_r <= 8'(x_end - x_start + PIC_DIM_W'(1)) << i_p010;
      chroma_bytes_r <= 8'(xc_end - xc_start + PIC_DIM_W'(1)) << (2'(i_p010) + 2'd1);
      luma_y_end_r <= y_end;
      chroma_y_end_r <= yc_end;
      luma_offset_r <= (PIC_DIM_W + 16)'(x_start) << i_p010;
      chroma_offset_r <= (PIC_DIM_W + 16)'(xc_start) << (2'(i_p010) + 2'd1);
      luma_q_start_r <= i_first_row ? 7'd5 : 7'd0;
      chroma_q_start_r <= i_first_row ? 7'd5 : 7'd0;
    end else if (setup_r[0]) begin
      luma_by_end_r <= BLK_IDX_W'((luma_y_end_r + PIC_DIM_W'(4) + shift - i_y0) >> 2);
      chroma_by_end_r <= BLK_IDX_W'((chroma_y_end_r + PIC_DIM_W'(4) + shift - (i_y0 >> 1)) >> 2);
      luma_q_end_r <= 7'(luma_y_end_r + PIC_DIM_W'(5) - i_y0);
      chroma_q_end_r <= 7'(chroma_y_end_r + PIC_DIM_W'(5) - (i_y0 >> 1));
      luma_offset_r <= luma_offset_r + product_r;
    end else if (setup_r[1]) begin
      chroma_offset_r <= chroma_offset_r + product_r;
    end
  end

  // Row offsets of the window
  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      product_r <= luma_y_start * i_stride;
    end else if (setup_r[0]) begin
      product_r <= chroma_y_start * i_stride;
    end
  end

  // With SAO in the first CTU row the walk starts five rows above the
  // picture, in rows that are never written
  assign above_rows = (i_sao_on && i_first_row) ? AXI_ADDR_W'(i_stride) * AXI_ADDR_W'(5) : '0;

  // Block rows
  assign wb_bx_start = (i_first_col && !i_sao_on) ? BLK_IDX_W'(1) : '0;
  assign wb_by_start = (i_first_row && !i_sao_on) ? BLK_IDX_W'(1) : '0;
  assign wb_fill_last = (wb_bx_r == (wb_chroma_r ? chroma_bx_end_r : luma_bx_end_r)) &&
      (!wb_chroma_r || wb_cr_r);
  assign wb_plane_last = wb_by_r == (wb_chroma_r ? chroma_by_end_r : luma_by_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_state_r <= WB_FILL;
      wb_chroma_r <= 1'b0;
      wb_cr_r <= 1'b0;
      wb_bx_r <= '0;
      wb_by_r <= '0;
      wb_wait_r <= '0;
    end else if (!i_run) begin
      wb_state_r <= WB_FILL;
      wb_chroma_r <= 1'b0;
      wb_cr_r <= 1'b0;
      wb_bx_r <= wb_bx_start;
      wb_by_r <= wb_by_start;
    end else begin
      case (wb_state_r)
        WB_FILL: begin
          wb_cr_r <= wb_chroma_r && !wb_cr_r;
          if (!wb_chroma_r || wb_cr_r) begin
            wb_bx_r <= wb_bx_r + 1'b1;
          end
          if (wb_fill_last) begin
            wb_state_r <= WB_WAIT;
            wb_wait_r  <= '0;
          end
        end
        // The SAO stage adds a cycle before the last block is staged
        WB_WAIT: begin
          wb_wait_r <= wb_wait_r + 2'd1;
          if (wb_wait_r == (i_sao_on ? 2'd2 : 2'd1)) begin
            wb_state_r <= WB_ROWS;
          end
        end
        WB_ROWS: begin
          if (wb_rows_ready) begin
            wb_state_r <= WB_EMIT;
          end
        end
        default: begin
          if (wb_rows_ready) begin
            wb_state_r <= WB_FILL;
            wb_bx_r <= wb_bx_start;
            wb_by_r <= wb_by_r + 1'b1;
            if (wb_plane_last) begin
              wb_chroma_r <= 1'b1;
              wb_by_r <= wb_by_start;
            end
          end
        end
      endcase
    end
  end

  assign o_done = i_run && wb_state_r == WB_EMIT && wb_rows_ready && wb_plane_last && wb_chroma_r;

  // With SAO the walk also visits one block past the window at the last
  // column and row, which only the flush of the filter needs
  assign fill_step = i_run && wb_state_r == WB_FILL;
  assign o_rd_en = fill_step && (!i_sao_on ||
      (wb_bx_r <= (wb_chroma_r ? BLK_IDX_W'(WIN_CHROMA - 1) : BLK_IDX_W'(WIN_LUMA - 1)) &&
       wb_by_r <= (wb_chroma_r ? BLK_IDX_W'(WIN_CHROMA - 1) : BLK_IDX_W'(WIN_LUMA - 1))));
  assign o_rd_comp = !wb_chroma_r ? COMP_Y : (wb_cr_r ? COMP_CR : COMP_CB);
  assign o_rd_bx = wb_bx_r;
  assign o_rd_by = wb_by_r;

  // Row address of the block row being written
  always_ff @(posedge i_clk) begin
    if (!i_run) begin
      wb_addr_r <= i_luma_base + AXI_ADDR_W'(luma_offset_r) - above_rows;
      wb_row_r  <= luma_y_start;
    end else if (wb_state_r == WB_EMIT && wb_rows_ready) begin
      if (wb_plane_last && !wb_chroma_r) begin
        wb_addr_r <= i_chroma_base + AXI_ADDR_W'(chroma_offset_r) - above_rows;
        wb_row_r  <= chroma_y_start;
      end else begin
        wb_addr_r <= wb_addr_r + (AXI_ADDR_W'(i_stride) << 2);
        wb_row_r  <= wb_row_r + PIC_DIM_W'(4);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      logic [6:0] q;
      q = 7'({wb_by_r, 2'b00}) + 7'(r);
      if (i_sao_on) begin
        wb_rows_en[r] = wb_chroma_r ? (q >= chroma_q_start_r && q <= chroma_q_end_r) :
            (q >= luma_q_start_r && q <= luma_q_end_r);
      end else begin
        wb_rows_en[r] = (wb_row_r + PIC_DIM_W'(r)) <= (wb_chroma_r ? chroma_y_end_r : luma_y_end_r);
      end
    end
  end

  assign wb_rows_valid = i_run && (wb_state_r == WB_ROWS);
  assign o_rows_ready  = wb_rows_ready;

  always_ff @(posedge i_clk) begin
    if (o_rd_en) begin
      wb_blk_pos_r  <= wb_bx_r - wb_bx_start;
      wb_blk_comp_r <= o_rd_comp;
    end
  end

  // SAO: the block read, or nothing past the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= fill_step && i_sao_on;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_step) begin
      fill_real_r <= o_rd_en;
      fill_comp_r <= o_rd_comp;
      fill_bx_r   <= wb_bx_r;
      fill_by_r   <= wb_by_r;
    end
  end

  // Left CTU's columns. The word of a block row is read as the walk starts
  // the row, so it arrives with the row's first block, and written at the
  // CTB's last block column: window column 15 in luma, 7 in chroma.
  assign left_rd_en = fill_step && i_sao_on && (wb_bx_r == '0);
  assign left_last_column = fill_bx_r == ((fill_comp_r == COMP_Y) ? BLK_IDX_W'(15) : BLK_IDX_W'(7));
  assign left_wr_en = fill_valid_r && left_last_column;

  always_comb begin
    logic [1:0] comp;
    logic [BLK_IDX_W-1:0] by;
    comp = left_wr_en ? fill_comp_r : o_rd_comp;
    by   = left_wr_en ? fill_by_r : wb_by_r;
    case (comp)
      COMP_CB: left_addr = LEFT_ADDR_W'(LEFT_LUMA_WORDS) + LEFT_ADDR_W'(by);
      COMP_CR: left_addr = LEFT_ADDR_W'(LEFT_LUMA_WORDS + LEFT_CHROMA_WORDS) + LEFT_ADDR_W'(by);
      default: left_addr = LEFT_ADDR_W'(by);
    endcase
    for (int r = 0; r < 4; r++) begin
      left_wr_data[r] = {i_blk[r*4+3], i_blk[r*4+2]};
    end
  end

  jr_ram_sp #(
      .DEPTH(LEFT_DEPTH),
      .WIDTH($bits(left_word_t))
  ) u_left (
      .i_clk  (i_clk),
      .i_en   (left_rd_en || left_wr_en),
      .i_we   (left_wr_en),
      .i_addr (left_addr),
      .i_wdata(left_wr_data),
      .o_rdata(left_rd_data)
  );

  // State of the block's component
  always_comb begin
    comp_above = '0;
    comp_prev_line = '0;
    comp_prev_blk = '0;
    comp_left_top = '0;
    comp_carry = '0;
    if (fill_comp_r <= COMP_CR) begin
      if (fill_bx_r <= BLK_IDX_W'(WIN_LUMA - 1)) begin
        comp_above = line_r[fill_comp_r][fill_bx_r];
      end
      comp_prev_line = prev_line_r[fill_comp_r];
      comp_prev_blk = prev_blk_r[fill_comp_r];
      comp_left_top = left_top_r[fill_comp_r];
      comp_carry = carry_r[fill_comp_r];
    end
  end

  // Neighbourhood of the written block: window rows 4j-2 to 4j+3 and columns
  // 4i-2 to 4i+3 for block i of block row j. Its two left columns come from
  // the previous block, or at i = 0 from the left CTU's columns. Rows 4j-2
  // and 4j-1 of those were overwritten in block row j-1, so they are carried
  // over from its read.
  always_comb begin
    blk_t current;
    pair_rows_t above;
    logic [5:0][1:0][BIT_DEPTH-1:0] left;
    current = fill_real_r ? blk_t'(i_blk) : '0;
    above   = comp_above;
    for (int r = 0; r < 6; r++) begin
      if (fill_bx_r == '0) begin
        if (r < 2) begin
          left[r] = (fill_by_r == '0) ? comp_left_top[r] : comp_carry[r];
        end else begin
          left[r] = left_rd_data[r-2];
        end
      end else if (r < 2) begin
        left[r] = {comp_prev_line[r*4+3], comp_prev_line[r*4+2]};
      end else begin
        left[r] = {comp_prev_blk[(r-2)*4+3], comp_prev_blk[(r-2)*4+2]};
      end
    end
    for (int r = 0; r < 6; r++) begin
      hood[r][0] = left[r][0];
      hood[r][1] = left[r][1];
      for (int c = 0; c < 4; c++) begin
        hood[r][c+2] = (r < 2) ? above[r*4+c] : current[(r-2)*4+c];
      end
    end
  end

  // Neighbour state for the next block and the next block row
  always_ff @(posedge i_clk) begin
    if (fill_valid_r) begin
      prev_blk_r[fill_comp_r]  <= blk_t'(fill_real_r ? i_blk : '0);
      prev_line_r[fill_comp_r] <= comp_above;
      if (fill_bx_r <= BLK_IDX_W'(WIN_LUMA - 1)) begin
        line_r[fill_comp_r][fill_bx_r] <= fill_real_r ? pair_rows_t'(i_blk[15:8]) : '0;
      end
      if (fill_bx_r == '0) begin
        carry_r[fill_comp_r] <= left_rd_data[3:2];
      end
    end else if (i_line_valid) begin
      line_r[i_line_comp][i_line_bx] <= i_line_data;
    end
  end

  // The left columns of the two rows above the window, from the line store
  always_ff @(posedge i_clk) begin
    if (left_wr_en && fill_by_r == '0) begin
      for (int r = 0; r < 2; r++) begin
        left_top_r[fill_comp_r][r] <= {comp_above[r*4+3], comp_above[r*4+2]};
      end
    end
  end

  always_comb begin
    o_store_data = '0;
    if (i_store_comp <= COMP_CR) begin
      if (i_store_bx <= BLK_IDX_W'(WIN_LUMA - 1)) begin
        o_store_data = line_r[i_store_comp][i_store_bx];
      end
    end
  end

  // Filter
  function automatic logic [BIT_DEPTH-1:0] sao_sample(input logic [2:0][2:0][BIT_DEPTH-1:0] near,
                                                      input jr_sao_t params, input logic [1:0] comp,
                                                      input logic [3:0] open, input logic ten_bit);
    logic [1:0] sao_type;
    logic [1:0] eo_class;
    logic [4:0] band_pos;
    logic [3:0][5:0] offsets;
    logic [BIT_DEPTH-1:0] sample;
    logic [BIT_DEPTH-1:0] first;
    logic [BIT_DEPTH-1:0] second;
    logic usable;
    logic [4:0] band;
    logic [2:0] index;
    logic signed [BIT_DEPTH+1:0] value;
    logic signed [BIT_DEPTH+1:0] max;
    sample   = near[1][1];
    sao_type = (comp == COMP_Y) ? params.type_luma : params.type_chroma;
    eo_class = (comp == COMP_Y) ? params.eo_luma : params.eo_chroma;
    band_pos = '0;
    offsets  = '0;
    if (comp <= COMP_CR) begin
      band_pos = params.band_pos[comp];
      offsets  = params.offset[comp];
    end
    max   = ten_bit ? (BIT_DEPTH + 2)'(1023) : (BIT_DEPTH + 2)'(255);
    value = (BIT_DEPTH + 2)'(sample);
    case (eo_class)
      2'd0: begin
        first  = near[1][0];
        second = near[1][2];
        usable = open[0] && open[1];
      end
      2'd1: begin
        first  = near[0][1];
        second = near[2][1];
        usable = open[2] && open[3];
      end
      2'd2: begin
        first  = near[0][0];
        second = near[2][2];
        usable = &open;
      end
      default: begin
        first  = near[0][2];
        second = near[2][0];
        usable = &open;
      end
    endcase
    if (sao_type == 2'd1) begin
      band = ten_bit ? 5'(sample >> (BIT_DEPTH - 5)) : 5'(sample >> 3);
      band = band - band_pos;
      if (band < 5'd4) value = value + (BIT_DEPTH + 2)'($signed(offsets[band[1:0]]));
    end else if (sao_type == 2'd2 && usable) begin
      index = 3'd2;
      if (sample < first) index = index - 3'd1;
      if (sample > first) index = index + 3'd1;
      if (sample < second) index = index - 3'd1;
      if (sample > second) index = index + 3'd1;
      case (index)
        3'd0: value = value + (BIT_DEPTH + 2)'($signed(offsets[0]));
        3'd1: value = value + (BIT_DEPTH + 2)'($signed(offsets[1]));
        3'd3: value = value + (BIT_DEPTH + 2)'($signed(offsets[2]));
        3'd4: value = value + (BIT_DEPTH + 2)'($signed(offsets[3]));
        default: ;
      endcase
    end
    if (value < 0) value = '0;
    if (value > max) value = max;
    return BIT_DEPTH'(value);
  endfunction

  always_comb begin
    logic [PIC_DIM_W-1:0] width;
    logic [PIC_DIM_W-1:0] height;
    logic [PIC_DIM_W-1:0] x0;
    logic [PIC_DIM_W-1:0] y0;
    width = (fill_comp_r == COMP_Y) ? i_pic_w8 : i_pic_w8 >> 1;
    height = (fill_comp_r == COMP_Y) ? i_pic_h8 : i_pic_h8 >> 1;
    x0 = (fill_comp_r == COMP_Y) ? i_x0 : i_x0 >> 1;
    y0 = (fill_comp_r == COMP_Y) ? i_y0 : i_y0 >> 1;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        logic [2:0][2:0][BIT_DEPTH-1:0] near;
        logic [6:0] column;
        logic [6:0] row;
        logic [PIC_DIM_W-1:0] x;
        logic [PIC_DIM_W-1:0] y;
        logic [3:0] open;
        int which;
        for (int dr = 0; dr < 3; dr++) begin
          for (int dc = 0; dc < 3; dc++) begin
            near[dr][dc] = hood[r+dr][c+dc];
          end
        end
        // Window column and row plus one, so that they stay unsigned
        column = 7'({fill_bx_r, 2'b00}) + 7'(c);
        row = 7'({fill_by_r, 2'b00}) + 7'(r);
        x = x0 + PIC_DIM_W'(column) - PIC_DIM_W'(5);
        y = y0 + PIC_DIM_W'(row) - PIC_DIM_W'(5);
        open[0] = x != '0;
        open[1] = x + PIC_DIM_W'(1) < width;
        open[2] = y != '0;
        open[3] = y + PIC_DIM_W'(1) < height;
        which = (row < 7'd5) ? ((column < 7'd5) ? PARAM_UP_LEFT : PARAM_UP) :
            ((column < 7'd5) ? PARAM_LEFT : PARAM_CUR);
        apply_blk[r*4+c] = sao_sample(near, i_params[which], fill_comp_r, open, i_ten_bit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_valid_r <= 1'b0;
    end else begin
      apply_valid_r <= fill_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_valid_r) begin
      apply_emit_r <= !(i_first_col && fill_bx_r == '0);
      apply_comp_r <= fill_comp_r;
      apply_pos_r  <= fill_bx_r - BLK_IDX_W'(i_first_col);
      apply_blk_r  <= apply_blk;
    end
  end

  // Staging input, straight from the work buffer without SAO
  assign stage_valid = i_sao_on ? (apply_valid_r && apply_emit_r) : i_blk_valid;
  assign stage_pos   = i_sao_on ? apply_pos_r : wb_blk_pos_r;
  assign stage_comp  = i_sao_on ? apply_comp_r : wb_blk_comp_r;
  assign stage_blk   = i_sao_on ? apply_blk_r : blk_t'(i_blk);

  jr_lf_wb #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_wb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_start(i_frame_start),
      .i_p010       (i_p010),
      .i_blk_valid  (stage_valid),
      .i_blk_pos    (stage_pos),
      .i_blk_comp   (stage_comp),
      .i_blk        (stage_blk),
      .i_rows_valid (wb_rows_valid),
      .o_rows_ready (wb_rows_ready),
      .i_rows_en    (wb_rows_en),
      .i_rows_addr  (wb_addr_r),
      .i_rows_stride(i_stride),
      .i_rows_bytes (wb_chroma_r ? chroma_bytes_r : luma_bytes_r),
      .i_rows_skip  ((i_sao_on && i_first_col) ? (wb_chroma_r ? 2'd2 : 2'd1) : 2'd0),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw         (o_aw),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w          (o_w),
      .i_b_valid    (i_b_valid),
      .o_b_ready    (o_b_ready),
      .i_b_resp     (i_b_resp),
      .o_err_write  (o_err_write),
      .o_idle       (o_idle)
  );

`ifndef SYNTHESIS
  a_read_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> i_run);
  a_setup_not_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_setup |-> !i_run);
  a_line_load_outside_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_valid |-> !fill_valid_r);
  // A read issued in the last write cycle before an abort returns in the first abort cycle,
  // where the block valid is already off
  a_real_block_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fill_valid_r && fill_real_r && !i_aborting |-> i_blk_valid);
  a_left_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(left_rd_en && left_wr_en));
`endif
endmodule
