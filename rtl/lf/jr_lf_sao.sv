// SAO parameters of each CTU: statistics walk, decision and the merge neighbours
//
// When the job sets an SAO flag, the loop filter starts us once the CTU's
// window is deblocked. We walk the window into the statistics, decide, and
// hold the parameters for the coder. The left CTU's parameters stay in
// registers and the CTU row above's in the SAO parameter line. With both
// flags clear every CTU gets all-off parameters as soon as it is accepted.
module jr_lf_sao
  import jr_pkg::*;
  import jr_lf_pkg::*;
  import jr_lambda_pkg::*;
#(
    parameter  int BIT_DEPTH     = 10,
    parameter  int MAX_PIC_WIDTH = 4096,
    localparam int BLK_W         = 16 * BIT_DEPTH
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_abort,
    input logic    i_frame_start,
    input jr_cfg_t i_cfg,

    // CTU
    input  logic                         i_accept,
    input  jr_ctu_desc_t                 i_desc,
    input  logic                         i_first_col,
    input  logic                         i_first_row,
    input  logic         [PIC_DIM_W-1:0] i_rem_w,
    input  logic         [PIC_DIM_W-1:0] i_rem_h,
    input  logic                         i_start,
    input  logic         [     QP_W-1:0] i_qp,
    output logic                         o_on,
    output logic                         o_walk_done,
    output logic                         o_busy,

    // Work buffer and source store reads
    output logic [                 1:0]                o_rd_en,
    output logic [                 1:0][  WORK_AW-1:0] o_rd_addr,
    input  logic [                 1:0][    BLK_W-1:0] i_rd_data,
    output logic                                       o_src_rd_en,
    output logic [      SRC_ADDR_W-1:0]                o_src_rd_addr,
    input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] i_src_rd_data,

    // Parameters of this CTB and its left, upper and upper-left neighbours,
    // for the write-back once the decision is made
    output jr_sao_t [3:0] o_apply,

    // Parameters to the coder
    output logic    o_sao_valid,
    input  logic    i_sao_ready,
    output jr_sao_t o_sao
);

  localparam int LINE_DEPTH = 1 << $clog2(MAX_PIC_WIDTH / CTB_SIZE);
  localparam int LINE_AW = $clog2(LINE_DEPTH);

  typedef enum logic [1:0] {
    SAO_IDLE,
    SAO_WALK,
    SAO_SETTLE,
    SAO_DECIDE
  } sao_state_e;

  sao_state_e state_r;
  logic luma_on_r;
  logic chroma_on_r;
  logic ten_bit_r;
  logic [CTU_COORD_W:0] ctb_cols_r;
  logic [LINE_AW-1:0] ctu_x_r;
  logic left_avail_r;
  logic up_avail_r;
  logic up_load_r;
  jr_sao_t left_r;
  jr_sao_t up_r;
  jr_sao_t left_apply_r;
  jr_sao_t up_left_r;
  jr_sao_t line_rdata;
  logic [SAO_LAMBDA_W-1:0] lambda_r;
  logic sao_valid_r;
  jr_sao_t sao_r;

  logic walk_done;
  logic group_valid;
  logic [1:0] group_comp;
  logic [5:0][9:0][BIT_DEPTH-1:0] group_dbk;
  logic [3:0][7:0][BIT_DEPTH-1:0] group_src;
  logic [3:0] group_row_in;
  logic [7:0] group_col_in;
  logic [3:0] group_up_ok;
  logic [3:0] group_down_ok;
  logic [7:0] group_left_ok;
  logic [7:0] group_right_ok;
  logic stat_busy;
  logic [2:0][SAO_ENTRY_W-1:0] rd_entry;
  logic [2:0][SAO_COUNT_W-1:0] rd_count;
  logic [2:0][SAO_SUM_W-1:0] rd_sum;
  logic decide_start;
  logic decide_done;
  jr_sao_t decision;
  jr_sao_t decision_raw;
  logic minimal_r;

  // Frame settings
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      luma_on_r   <= i_cfg.sao_luma;
      chroma_on_r <= i_cfg.sao_chroma;
      ten_bit_r   <= (BIT_DEPTH > 8) && i_cfg.fmt_p010;
      ctb_cols_r  <= (CTU_COORD_W + 1)'((i_cfg.pic_w + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
    end
  end

  assign o_on = luma_on_r || chroma_on_r;

  // Merge neighbours, as the syntax allows them
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      minimal_r <= i_desc.minimal;
      ctu_x_r <= LINE_AW'(i_desc.x);
      left_avail_r <= i_desc.x != '0 && i_desc.addr != i_desc.slice_addr;
      up_avail_r <= i_desc.y != '0 &&
          (CTU_ADDR_W + 1)'(i_desc.addr) >= (CTU_ADDR_W + 1)'(i_desc.slice_addr) + (CTU_ADDR_W + 1)'(ctb_cols_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_load_r <= 1'b0;
    end else begin
      up_load_r <= i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      up_left_r <= up_r;
    end
    if (up_load_r) begin
      up_r <= line_rdata;
    end
    if (decide_done) begin
      left_r <= decision;
      left_apply_r <= left_r;
    end
  end

  assign o_apply = {up_left_r, up_r, left_apply_r, left_r};

  jr_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(jr_sao_t))
  ) u_line (
      .i_clk    (i_clk),
      .i_wr_en  (decide_done),
      .i_wr_addr(ctu_x_r),
      .i_wr_data(decision),
      .i_rd_en  (i_accept),
      .i_rd_addr(LINE_AW'(i_desc.x)),
      .o_rd_data(line_rdata)
  );

  // Lambda at the QpY of the CTU's first CU
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      lambda_r <= SAO_LAMBDA_W'(lambda_q8(LAMBDA_QP_W'(i_qp))) << (ten_bit_r ? 4 : 0);
    end
  end

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SAO_IDLE;
    end else if (i_abort) begin
      state_r <= SAO_IDLE;
    end else begin
      case (state_r)
        SAO_IDLE: begin
          if (i_start) state_r <= SAO_WALK;
        end
        SAO_WALK: begin
          if (walk_done) state_r <= SAO_SETTLE;
        end
        SAO_SETTLE: begin
          if (!stat_busy && !group_valid) state_r <= SAO_DECIDE;
        end
        default: begin
          if (decide_done) state_r <= SAO_IDLE;
        end
      endcase
    end
  end

  assign decide_start = state_r == SAO_SETTLE && !stat_busy && !group_valid;
  assign o_walk_done = walk_done;
  assign o_busy = state_r != SAO_IDLE;

  jr_lf_sao_walk #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_start      (i_start),
      .i_luma_on    (luma_on_r),
      .i_chroma_on  (chroma_on_r),
      .i_first_col  (i_first_col),
      .i_first_row  (i_first_row),
      .i_rem_w      (i_rem_w),
      .i_rem_h      (i_rem_h),
      .o_done       (walk_done),
      .o_rd_en      (o_rd_en),
      .o_rd_addr    (o_rd_addr),
      .i_rd_data    (i_rd_data),
      .o_src_rd_en  (o_src_rd_en),
      .o_src_rd_addr(o_src_rd_addr),
      .i_src_rd_data(i_src_rd_data),
      .o_valid      (group_valid),
      .o_comp       (group_comp),
      .o_dbk        (group_dbk),
      .o_src        (group_src),
      .o_row_in     (group_row_in),
      .o_col_in     (group_col_in),
      .o_up_ok      (group_up_ok),
      .o_down_ok    (group_down_ok),
      .o_left_ok    (group_left_ok),
      .o_right_ok   (group_right_ok)
  );

  jr_lf_sao_stat #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_stat (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (i_start),
      .i_ten_bit (ten_bit_r),
      .i_valid   (group_valid),
      .i_comp    (group_comp),
      .i_dbk     (group_dbk),
      .i_src     (group_src),
      .i_row_in  (group_row_in),
      .i_col_in  (group_col_in),
      .i_up_ok   (group_up_ok),
      .i_down_ok (group_down_ok),
      .i_left_ok (group_left_ok),
      .i_right_ok(group_right_ok),
      .o_busy    (stat_busy),
      .i_rd_entry(rd_entry),
      .o_rd_count(rd_count),
      .o_rd_sum  (rd_sum)
  );

  jr_lf_sao_dec u_dec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_start     (decide_start),
      .i_luma_on   (luma_on_r),
      .i_chroma_on (chroma_on_r),
      .i_ten_bit   (ten_bit_r),
      .i_lambda    (lambda_r),
      .i_left_avail(left_avail_r),
      .i_up_avail  (up_avail_r),
      .i_left      (left_r),
      .i_up        (up_r),
      .o_done      (decide_done),
      .o_sao       (decision_raw),
      .o_rd_entry  (rd_entry),
      .i_rd_count  (rd_count),
      .i_rd_sum    (rd_sum)
  );

  // A CTU that stage 2 coded minimally was bounded with SAO off, so its decision is overridden
  assign decision = minimal_r ? '0 : decision_raw;

  // Parameters to the coder, one set per CTU in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sao_valid_r <= 1'b0;
    end else if (i_abort) begin
      sao_valid_r <= 1'b0;
    end else if ((i_accept && !o_on) || decide_done) begin
      sao_valid_r <= 1'b1;
    end else if (i_sao_ready) begin
      sao_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept && !o_on) begin
      sao_r <= '0;
    end else if (decide_done) begin
      sao_r <= decision;
    end
  end

  assign o_sao_valid = sao_valid_r;
  assign o_sao = sao_r;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SAO_IDLE && o_on);
  a_one_set_per_ctu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_done |-> !sao_valid_r);
  a_sao_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_sao_valid && !i_sao_ready && !i_abort |=> o_sao_valid && $stable(
      o_sao
  ));
`endif
endmodule
