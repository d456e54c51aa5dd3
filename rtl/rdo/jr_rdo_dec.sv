// Fine decision pass: the issue side walks the PUs and CUs and sends their candidates
// through the datapath, jr_rate estimates each TU's residual rate, and the scoring
// side takes the rate and SSE of every evaluation in issue order and decides the
// partition, the luma modes and the chroma modes.
module jr_rdo_dec
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rdo_dec_pkg::*;
  import jr_pred_pkg::jr_sd_best_t;
#(
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTU setup
    input logic                                     i_start,
    input jr_ctx_set_t                              i_ctx,
    input logic                                     i_sdh_en,
    input logic                                     i_ts_en,
    input logic                                     i_bd10,
    input logic        [           3:0]             i_lim8_x,
    input logic        [           3:0]             i_lim8_y,
    input logic        [           1:0]             i_qg_depth,
    input logic        [QG_PER_CTU-1:0][  QP_W-1:0] i_qg_qp,
    input work_plan_t                               i_plan,
    input logic                                     i_left_avail,
    input logic                                     i_above_avail,
    input logic        [          15:0][MODE_W-1:0] i_left_modes,
    input logic        [           7:0][       1:0] i_left_depth,
    input logic        [           7:0][       1:0] i_above_depth,

    // Rough candidates
    output logic                            o_cand_rd_en,
    output logic [PU_IDX_W-1:0]             o_cand_rd_pu,
    input  logic [RDO_CAND-1:0][MODE_W-1:0] i_cand_rd_modes,

    // Decision-pass commands and their results
    output logic                           o_cmd_valid,
    output jr_blk_cmd_t                    o_cmd,
    input  logic                           i_cg_valid,
    input  jr_blk_cmd_t                    i_cg_cmd,
    input  logic        [15:0][COEF_W-1:0] i_cg_lvl,
    input  logic                           i_tu_done_valid,
    input  jr_blk_cmd_t                    i_tu_done_cmd,
    input  logic        [31:0]             i_tu_sse,

    // Decision
    output logic                           o_done,
    output logic [        3:0]             o_quad_ready,
    output logic                           o_win64,
    output logic                           o_mid_tu,
    input  logic                           i_walk_busy,
    output logic [       20:0]             o_split,
    output logic [       63:0]             o_nxn,
    output logic [      255:0][MODE_W-1:0] o_map4,
    output logic [       63:0][MODE_W-1:0] o_map8,
    output logic [       15:0][MODE_W-1:0] o_map16,
    output logic [        3:0][MODE_W-1:0] o_map32,
    output logic [ MODE_W-1:0]             o_mode64,
    output logic [       63:0][       2:0] o_chroma_pm,
    output logic [REUSE_W-1:0]             o_reuse_blocks,

    // Same-depth references
    output logic        o_sd_best_valid,
    output jr_sd_best_t o_sd_best,
    input  logic        i_sd_done
);

  logic                          eval_push;
  logic                          eval_full;
  logic  [EVAL_COUNT_W-1:0]      eval_count;
  eval_t                         eval_in;
  logic                          luma_wait;
  logic                          chroma_wait;
  logic                          chroma_walk_end;
  logic                          chroma_all;
  logic  [             1:0]      chroma_q;
  logic                          luma_done;
  logic                          chroma_done;
  logic  [             3:0][9:0] quad_pending;
  logic  [    RDO_CAND-1:0]      keep64;

  jr_rdo_issue #(
      .RDO_CAND(RDO_CAND)
  ) u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_lim8_x         (i_lim8_x),
      .i_lim8_y         (i_lim8_y),
      .i_qg_depth       (i_qg_depth),
      .i_qg_qp          (i_qg_qp),
      .i_plan           (i_plan),
      .i_left_avail     (i_left_avail),
      .i_left_modes     (i_left_modes),
      .o_cand_rd_en     (o_cand_rd_en),
      .o_cand_rd_pu     (o_cand_rd_pu),
      .i_cand_rd_modes  (i_cand_rd_modes),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd),
      .i_walk_busy      (i_walk_busy),
      .o_mid_tu         (o_mid_tu),
      .o_eval_push      (eval_push),
      .o_eval_in        (eval_in),
      .i_eval_full      (eval_full),
      .i_eval_count     (eval_count),
      .o_luma_wait      (luma_wait),
      .o_chroma_wait    (chroma_wait),
      .o_chroma_walk_end(chroma_walk_end),
      .o_chroma_all     (chroma_all),
      .o_chroma_q       (chroma_q),
      .o_reuse_blocks   (o_reuse_blocks),
      .o_keep64         (keep64),
      .i_sd_done        (i_sd_done),
      .i_luma_done      (luma_done),
      .i_chroma_done    (chroma_done),
      .i_quad_pending   (quad_pending),
      .i_split          (o_split),
      .i_nxn            (o_nxn),
      .i_map4           (o_map4),
      .i_map8           (o_map8),
      .i_map16          (o_map16),
      .i_map32          (o_map32),
      .i_mode64         (o_mode64)
  );

  // Results: rate and SSE of each evaluation, in issue order

  logic              rate_valid;
  logic              rate_recon;
  logic              rate_cbf;
  logic [RATE_W-1:0] rate_bits;

  jr_rate u_rate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (i_ctx),
      .i_sdh_en  (i_sdh_en),
      .i_ts_en   (i_ts_en),
      .i_cg_valid(i_cg_valid),
      .i_cg_cmd  (i_cg_cmd),
      .i_cg_lvl  (i_cg_lvl),
      .o_valid   (rate_valid),
      .o_tag     (),
      .o_recon   (rate_recon),
      .o_cbf     (rate_cbf),
      .o_bits    (rate_bits)
  );

  eval_t            eval_head;
  logic             eval_empty;
  logic  [RATE_W:0] rate_head;
  logic             rate_empty;
  logic             rate_full;
  logic  [    31:0] sse_head;
  logic             sse_empty;
  logic             sse_full;
  logic             take;

  // Evaluation queue
  // The scorer's stage A starts at the queue head, so we hold the head in a register
  // of its own and keep the evaluations behind it in a FIFO. That takes the 64-way
  // read multiplexer off stage A. The queue has the same count, and gives the same
  // head in every cycle, as a single FIFO of EVAL_DEPTH entries. The FIFO is never
  // more than EVAL_DEPTH - 1 full, but a depth below a power of two would add a
  // range guard to its read.
  eval_t                    eval_head_r;
  eval_t                    eval_rest_head;
  logic [EVAL_COUNT_W-1:0]  eval_count_r;
  logic                     eval_in_push;
  logic                     eval_out_pop;
  logic                     eval_head_load;
  logic                     eval_rest_push;
  logic                     eval_rest_pop;
  logic                     eval_rest_empty;
  logic [EVAL_COUNT_W-1:0]  eval_rest_count;

  assign eval_full  = eval_count_r == EVAL_COUNT_W'(EVAL_DEPTH);
  assign eval_empty = eval_count_r == '0;
  assign eval_count = eval_count_r;
  assign eval_head  = eval_head_r;

  assign eval_in_push = eval_push && !eval_full;
  assign eval_out_pop = take && !eval_empty;

  // A new evaluation goes straight to the head when nothing stays in front of it
  assign eval_head_load = eval_in_push &&
      (eval_empty || (eval_out_pop && eval_count_r == EVAL_COUNT_W'(1)));
  assign eval_rest_push = eval_in_push && !eval_head_load;
  assign eval_rest_pop = eval_out_pop && !eval_rest_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eval_count_r <= '0;
    end else if (eval_in_push != eval_out_pop) begin
      eval_count_r <= eval_in_push ? eval_count_r + 1'b1 : eval_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eval_head_load) begin
      eval_head_r <= eval_in;
    end else if (eval_rest_pop) begin
      eval_head_r <= eval_rest_head;
    end
  end

  jr_fifo #(
      .DEPTH(EVAL_DEPTH),
      .WIDTH($bits(eval_t))
  ) u_eval_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (eval_rest_push),
      .i_data (eval_in),
      .o_full (),
      .i_pop  (eval_rest_pop),
      .o_data (eval_rest_head),
      .o_empty(eval_rest_empty),
      .o_count(eval_rest_count)
  );

  jr_fifo #(
      .DEPTH(RES_DEPTH),
      .WIDTH(RATE_W + 1)
  ) u_rate_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rate_valid && !rate_recon),
      .i_data ({rate_cbf, rate_bits}),
      .o_full (rate_full),
      .i_pop  (take),
      .o_data (rate_head),
      .o_empty(rate_empty),
      .o_count()
  );

  jr_fifo #(
      .DEPTH(RES_DEPTH),
      .WIDTH(32)
  ) u_sse_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_tu_done_valid && !i_tu_done_cmd.recon),
      .i_data (i_tu_sse),
      .o_full (sse_full),
      .i_pop  (take),
      .o_data (sse_head),
      .o_empty(sse_empty),
      .o_count()
  );

  jr_rdo_score #(
      .RDO_CAND(RDO_CAND)
  ) u_score (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_ctx            (i_ctx),
      .i_bd10           (i_bd10),
      .i_lim8_x         (i_lim8_x),
      .i_lim8_y         (i_lim8_y),
      .i_qp0            (i_qg_qp[0]),
      .i_left_avail     (i_left_avail),
      .i_above_avail    (i_above_avail),
      .i_left_modes     (i_left_modes),
      .i_left_depth     (i_left_depth),
      .i_above_depth    (i_above_depth),
      .i_issue          (eval_push),
      .i_issue_chroma   (eval_in.chroma),
      .i_issue_quad     (eval_in.quad),
      .i_keep64         (keep64),
      .i_luma_wait      (luma_wait),
      .i_chroma_wait    (chroma_wait),
      .i_chroma_walk_end(chroma_walk_end),
      .i_chroma_all     (chroma_all),
      .i_chroma_q       (chroma_q),
      .i_eval_head      (eval_head),
      .i_eval_empty     (eval_empty),
      .i_rate_head      (rate_head),
      .i_rate_empty     (rate_empty),
      .i_sse_head       (sse_head),
      .i_sse_empty      (sse_empty),
      .o_take           (take),
      .o_sd_best_valid  (o_sd_best_valid),
      .o_sd_best        (o_sd_best),
      .o_luma_done      (luma_done),
      .o_chroma_done    (chroma_done),
      .o_quad_pending   (quad_pending),
      .o_done           (o_done),
      .o_quad_ready     (o_quad_ready),
      .o_win64          (o_win64),
      .o_split          (o_split),
      .o_nxn            (o_nxn),
      .o_map4           (o_map4),
      .o_map8           (o_map8),
      .o_map16          (o_map16),
      .o_map32          (o_map32),
      .o_mode64         (o_mode64),
      .o_chroma_pm      (o_chroma_pm)
  );

`ifndef SYNTHESIS
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rate_full && rate_valid && !rate_recon) && !(sse_full && i_tu_done_valid && !i_tu_done_cmd.recon))
  else $error("jr_rdo_dec: result queue overflow");
  a_eval_rest_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eval_rest_count == (eval_empty ? '0 : eval_count_r - 1'b1))
  else $error("jr_rdo_dec: evaluation queue count differs from its FIFO");
  a_eval_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eval_push |-> !eval_full)
  else $error("jr_rdo_dec: evaluation queue overflow");
`endif
endmodule
