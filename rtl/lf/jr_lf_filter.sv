// Deblocking filter of the loop filter window
//
// jr_lf_seq walks the window's edge segments one a cycle and names the two
// work buffer blocks of each. We read both in the next cycle, turn them into
// four lines across the edge, filter them in jr_lf_edge and hand the two
// blocks back for writing to the same places.
module jr_lf_filter
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter  int BIT_DEPTH     = 10,
    parameter  int MAX_PIC_WIDTH = 4096,
    localparam int BLK_W         = 16 * BIT_DEPTH,
    localparam int QLINE_IDX_W   = $clog2(MAX_PIC_WIDTH / CTB_SIZE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame
    input logic              i_ten_bit,
    input logic signed [3:0] i_beta_offset,
    input logic signed [3:0] i_tc_offset,
    input logic signed [4:0] i_cb_qp_offset,
    input logic signed [4:0] i_cr_qp_offset,

    // CTU
    input  logic                             i_accept,
    input  logic [QLINE_IDX_W-1:0]           i_accept_x,
    input  logic [QLINE_IDX_W-1:0]           i_ctu_x,
    input  logic                             i_restart,
    input  logic                             i_run,
    input  logic                             i_capture,
    input  logic                             i_first_col,
    input  logic                             i_first_row,
    input  logic                             i_last_col,
    input  logic [  PIC_DIM_W-1:0]           i_rem_w,
    input  logic [  PIC_DIM_W-1:0]           i_rem_h,
    input  logic [           63:0][QP_W-1:0] i_qpy_map,
    input  logic [          255:0][     1:0] i_edge_map,
    output logic                             o_last,
    output logic                             o_busy,

    // Work buffer: both blocks of a segment are read, then written
    output logic                              o_rd_en,
    output logic                              o_rd_p_bank,
    output logic [WORK_AW-1:0]                o_rd_p_addr,
    output logic [WORK_AW-1:0]                o_rd_q_addr,
    input  logic [        1:0][    BLK_W-1:0] i_rd_data,
    output logic                              o_wr_en,
    output logic                              o_wr_p_bank,
    output logic [WORK_AW-1:0]                o_wr_p_addr,
    output logic [WORK_AW-1:0]                o_wr_q_addr,
    output logic [       15:0][BIT_DEPTH-1:0] o_wr_p_blk,
    output logic [       15:0][BIT_DEPTH-1:0] o_wr_q_blk
);

  localparam int EDGE_TAG_W = 2 + 2 * WORK_AW;

  typedef logic [15:0][BIT_DEPTH-1:0] blk_t;

  logic seg_vertical;
  logic seg_chroma;
  logic seg_cr;
  logic [QP_W-1:0] seg_qp_p;
  logic [QP_W-1:0] seg_qp_q;
  logic s1_valid_r;
  logic s1_vertical_r;
  logic s1_chroma_r;
  logic s1_comp_r;
  logic s1_p_bank_r;
  logic [WORK_AW-1:0] s1_p_addr_r;
  logic [WORK_AW-1:0] s1_q_addr_r;
  logic [QP_W-1:0] s1_qp_p_r;
  logic [QP_W-1:0] s1_qp_q_r;
  blk_t s1_p_blk;
  blk_t s1_q_blk;
  logic [3:0][7:0][BIT_DEPTH-1:0] edge_in;
  logic [3:0][7:0][BIT_DEPTH-1:0] edge_out;
  logic [EDGE_TAG_W-1:0] edge_out_tag;

  // Edge segments of the window
  jr_lf_seq #(
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_seq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_accept   (i_accept),
      .i_accept_x (i_accept_x),
      .i_ctu_x    (i_ctu_x),
      .i_restart  (i_restart),
      .i_run      (i_run),
      .i_capture  (i_capture),
      .i_first_col(i_first_col),
      .i_first_row(i_first_row),
      .i_last_col (i_last_col),
      .i_rem_w    (i_rem_w),
      .i_rem_h    (i_rem_h),
      .i_qpy_map  (i_qpy_map),
      .i_edge_map (i_edge_map),
      .o_enable   (o_rd_en),
      .o_last     (o_last),
      .o_vertical (seg_vertical),
      .o_chroma   (seg_chroma),
      .o_cr       (seg_cr),
      .o_p_bank   (o_rd_p_bank),
      .o_p_addr   (o_rd_p_addr),
      .o_q_addr   (o_rd_q_addr),
      .o_qp_p     (seg_qp_p),
      .o_qp_q     (seg_qp_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= o_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_en) begin
      s1_vertical_r <= seg_vertical;
      s1_chroma_r <= seg_chroma;
      s1_comp_r <= seg_cr;
      s1_p_bank_r <= o_rd_p_bank;
      s1_p_addr_r <= o_rd_p_addr;
      s1_q_addr_r <= o_rd_q_addr;
      s1_qp_p_r <= seg_qp_p;
      s1_qp_q_r <= seg_qp_q;
    end
  end

  assign o_busy   = s1_valid_r;

  // Edge lines across the segment, p3 to q3
  assign s1_p_blk = blk_t'(i_rd_data[s1_p_bank_r]);
  assign s1_q_blk = blk_t'(i_rd_data[!s1_p_bank_r]);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 4; i++) begin
        if (s1_vertical_r) begin
          edge_in[k][i]   = s1_p_blk[k*4+i];
          edge_in[k][4+i] = s1_q_blk[k*4+i];
        end else begin
          edge_in[k][i]   = s1_p_blk[i*4+k];
          edge_in[k][4+i] = s1_q_blk[i*4+k];
        end
      end
    end
  end

  jr_lf_edge #(
      .BIT_DEPTH(BIT_DEPTH),
      .TAG_W    (EDGE_TAG_W)
  ) u_edge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (s1_valid_r),
      .i_chroma     (s1_chroma_r),
      .i_qp_p       (s1_qp_p_r),
      .i_qp_q       (s1_qp_q_r),
      .i_qp_offset  (s1_comp_r ? i_cr_qp_offset : i_cb_qp_offset),
      .i_beta_offset(i_beta_offset),
      .i_tc_offset  (i_tc_offset),
      .i_ten_bit    (i_ten_bit),
      .i_line       (edge_in),
      .i_tag        ({s1_vertical_r, s1_p_bank_r, s1_p_addr_r, s1_q_addr_r}),
      .o_valid      (o_wr_en),
      .o_line       (edge_out),
      .o_tag        (edge_out_tag)
  );

  // Filtered blocks back in their own layout
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 4; i++) begin
        if (edge_out_tag[EDGE_TAG_W-1]) begin
          o_wr_p_blk[k*4+i] = edge_out[k][i];
          o_wr_q_blk[k*4+i] = edge_out[k][4+i];
        end else begin
          o_wr_p_blk[i*4+k] = edge_out[k][i];
          o_wr_q_blk[i*4+k] = edge_out[k][4+i];
        end
      end
    end
  end

  assign o_wr_p_bank = edge_out_tag[EDGE_TAG_W-2];
  assign o_wr_p_addr = edge_out_tag[2*WORK_AW-1:WORK_AW];
  assign o_wr_q_addr = edge_out_tag[WORK_AW-1:0];

`ifndef SYNTHESIS
  a_no_segment_while_filtering_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> !o_rd_en);
`endif
endmodule
