// Write-back sequencing of the loop filter window
//
// We walk the finished part of the window one block row at a time, luma
// first, then Cb and Cr interleaved. Each block of the row is read from the
// work buffer into the staging rows of jr_lf_wb, and the row addresses then
// go out as bursts. The window geometry is computed in the first three cycles
// of the CTU's load, one multiply per plane.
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
    input logic [AXI_ADDR_W-1:0] i_luma_base,
    input logic [AXI_ADDR_W-1:0] i_chroma_base,
    input logic [          15:0] i_stride,
    input logic [ PIC_DIM_W-1:0] i_x0,
    input logic [ PIC_DIM_W-1:0] i_y0,
    input logic                  i_first_col,
    input logic                  i_first_row,
    input logic                  i_last_col,
    input logic                  i_last_row,

    // Control
    input  logic i_setup,
    input  logic i_run,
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

  typedef enum logic [1:0] {
    WB_FILL,
    WB_WAIT,
    WB_ROWS,
    WB_EMIT
  } wb_state_e;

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
  logic [BLK_IDX_W-1:0] wb_blk_pos_r;
  logic [1:0] wb_blk_comp_r;
  logic wb_rows_valid;
  logic wb_rows_ready;
  logic [3:0] wb_rows_en;
  logic [BLK_IDX_W-1:0] wb_bx_start;
  logic [BLK_IDX_W-1:0] wb_by_start;
  logic wb_fill_last;
  logic wb_plane_last;

  // Setup steps after the CTU's first load cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else begin
      setup_r <= {setup_r[0], i_setup};
    end
  end

  // Window of the CTU
  assign luma_y_start   = i_first_row ? '0 : i_y0 - PIC_DIM_W'(4);
  assign chroma_y_start = i_first_row ? '0 : (i_y0 >> 1) - PIC_DIM_W'(4);

  always_ff @(posedge i_clk) begin
    logic [PIC_DIM_W-1:0] x_start;
    logic [PIC_DIM_W-1:0] x_end;
    logic [PIC_DIM_W-1:0] xc_start;
    logic [PIC_DIM_W-1:0] xc_end;
    if (i_setup) begin
      x_start = i_first_col ? '0 : i_x0 - PIC_DIM_W'(4);
      x_end = i_last_col ? i_pic_w - PIC_DIM_W'(1) : i_x0 + PIC_DIM_W'(59);
      xc_start = i_first_col ? '0 : (i_x0 >> 1) - PIC_DIM_W'(4);
      xc_end = i_last_col ? (i_pic_w >> 1) - PIC_DIM_W'(1) : (i_x0 >> 1) + PIC_DIM_W'(27);
      luma_bx_end_r <= BLK_IDX_W'((x_end + PIC_DIM_W'(4) - i_x0) >> 2);
      chroma_bx_end_r <= BLK_IDX_W'((xc_end + PIC_DIM_W'(4) - (i_x0 >> 1)) >> 2);
      luma_bytes_r <= 8'(x_end - x_start + PIC_DIM_W'(1)) << i_p010;
      chroma_bytes_r <= 8'(xc_end - xc_start + PIC_DIM_W'(1)) << (2'(i_p010) + 2'd1);
      luma_y_end_r <= i_last_row ? i_pic_h - PIC_DIM_W'(1) : i_y0 + PIC_DIM_W'(59);
      chroma_y_end_r <= i_last_row ? (i_pic_h >> 1) - PIC_DIM_W'(1) : (i_y0 >> 1) + PIC_DIM_W'(27);
      luma_offset_r <= (PIC_DIM_W + 16)'(x_start) << i_p010;
      chroma_offset_r <= (PIC_DIM_W + 16)'(xc_start) << (2'(i_p010) + 2'd1);
    end else if (setup_r[0]) begin
      luma_by_end_r   <= BLK_IDX_W'((luma_y_end_r + PIC_DIM_W'(4) - i_y0) >> 2);
      chroma_by_end_r <= BLK_IDX_W'((chroma_y_end_r + PIC_DIM_W'(4) - (i_y0 >> 1)) >> 2);
      luma_offset_r   <= luma_offset_r + product_r;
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

  // Block rows
  assign wb_bx_start = i_first_col ? BLK_IDX_W'(1) : '0;
  assign wb_by_start = i_first_row ? BLK_IDX_W'(1) : '0;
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
        WB_WAIT: begin
          wb_wait_r <= wb_wait_r + 2'd1;
          if (wb_wait_r == 2'd1) begin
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

  assign o_rd_en = i_run && wb_state_r == WB_FILL;
  assign o_rd_comp = !wb_chroma_r ? COMP_Y : (wb_cr_r ? COMP_CR : COMP_CB);
  assign o_rd_bx = wb_bx_r;
  assign o_rd_by = wb_by_r;

  // Row address of the block row being written
  always_ff @(posedge i_clk) begin
    if (!i_run) begin
      wb_addr_r <= i_luma_base + AXI_ADDR_W'(luma_offset_r);
      wb_row_r  <= luma_y_start;
    end else if (wb_state_r == WB_EMIT && wb_rows_ready) begin
      if (wb_plane_last && !wb_chroma_r) begin
        wb_addr_r <= i_chroma_base + AXI_ADDR_W'(chroma_offset_r);
        wb_row_r  <= chroma_y_start;
      end else begin
        wb_addr_r <= wb_addr_r + (AXI_ADDR_W'(i_stride) << 2);
        wb_row_r  <= wb_row_r + PIC_DIM_W'(4);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      wb_rows_en[r] = (wb_row_r + PIC_DIM_W'(r)) <= (wb_chroma_r ? chroma_y_end_r : luma_y_end_r);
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

  jr_lf_wb #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_wb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_start(i_frame_start),
      .i_p010       (i_p010),
      .i_blk_valid  (i_blk_valid),
      .i_blk_pos    (wb_blk_pos_r),
      .i_blk_comp   (wb_blk_comp_r),
      .i_blk        (i_blk),
      .i_rows_valid (wb_rows_valid),
      .o_rows_ready (wb_rows_ready),
      .i_rows_en    (wb_rows_en),
      .i_rows_addr  (wb_addr_r),
      .i_rows_stride(i_stride),
      .i_rows_bytes (wb_chroma_r ? chroma_bytes_r : luma_bytes_r),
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
`endif
endmodule
