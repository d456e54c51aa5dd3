// One lane of the forward path: residual, row and column passes, quantizer
// and sign data hiding for the TB sizes of the lane. The small lane (4x4 and
// 8x8) also has the direct 4x4 path, which a 4x4 TB takes when both of its
// passes are empty; the large lane (16x16 and 32x32) has the 32x32 transpose
// store. A lane returns its TBs in the order it got them, and its levels
// leave unregistered, into the merge and the register behind it.
module jr_xfm_lane
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int LANE = LANE_SMALL,
    parameter int BIT_DEPTH = 10
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                              i_blk_valid,
    input jr_blk_cmd_t                       i_blk_cmd,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk_pred,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk_src,

    output logic                           o_cg_valid,
    output jr_blk_cmd_t                    o_cg_cmd,
    output logic        [15:0][COEF_W-1:0] o_cg_lvl,

    output logic o_idle
);
  localparam int RES_W = BIT_DEPTH + 1;
  localparam bit DIRECT = lane_min_log2(LANE) == 2;

  logic                                row_in_valid;

  logic                                row_valid;
  jr_blk_cmd_t                         row_cmd;
  logic signed [15:0][  XFM_MID_W-1:0] row_data;
  jr_qstep_t                           unused_row_step;
  logic                                row_idle;

  logic                                col_valid;
  jr_blk_cmd_t                         col_cmd;
  logic signed [15:0][ XFM_FULL_W-1:0] col_data;
  jr_qstep_t                           col_step;
  logic                                col_idle;

  logic                                quant_valid;
  jr_blk_cmd_t                         quant_cmd;
  logic        [15:0]                  quant_sign;
  logic        [15:0][  XFM_MAG_W-1:0] quant_mag;
  logic signed [15:0][XFM_DELTA_W-1:0] quant_delta;
  logic                                quant_idle;
  logic                                sdh_idle;

  logic                                fast_in;
  logic signed [15:0][      RES_W-1:0] res_nxt;
  logic                                fast_valid;
  jr_blk_cmd_t                         fast_cmd;
  logic signed [15:0][ XFM_FULL_W-1:0] fast_data;
  logic                                fast_idle;
  jr_qstep_t                           fast_step_r;

  // Residual
  always_comb begin
    for (int e = 0; e < 16; e++) begin
      res_nxt[e] = RES_W'({1'b0, i_blk_src[e]}) - RES_W'({1'b0, i_blk_pred[e]});
    end
  end

  assign row_in_valid = i_blk_valid && !fast_in;

  jr_xfm_pass #(
      .PASS     (PASS_FWD_ROW),
      .LANE     (LANE),
      .BIT_DEPTH(BIT_DEPTH),
      .IN_W     (RES_W),
      .OUT_W    (XFM_MID_W),
      .DEPTH    (lane_row_depth(LANE)),
      .OUT_REG  (1'b0)
  ) u_row (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg),
      .i_valid(row_in_valid),
      .i_cmd  (i_blk_cmd),
      .i_data (res_nxt),
      .o_valid(row_valid),
      .o_cmd  (row_cmd),
      .o_data (row_data),
      .o_step (unused_row_step),
      .o_idle (row_idle)
  );

  jr_xfm_pass #(
      .PASS     (PASS_FWD_COL),
      .LANE     (LANE),
      .BIT_DEPTH(BIT_DEPTH),
      .IN_W     (XFM_MID_W),
      .OUT_W    (XFM_FULL_W),
      .DEPTH    (lane_col_depth(LANE))
  ) u_col (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg),
      .i_valid(row_valid),
      .i_cmd  (row_cmd),
      .i_data (row_data),
      .o_valid(col_valid),
      .o_cmd  (col_cmd),
      .o_data (col_data),
      .o_step (col_step),
      .o_idle (col_idle)
  );

  if (DIRECT) begin : g_direct
    logic signed [15:0][RES_W-1:0] fast_res;
    jr_qstep_t                     fast_step;
    logic                          fast_mid_r;
    jr_qstep_t                     fast_step_mid_r;

    // A 4x4 TB that will find both passes empty takes the direct path.
    // Nothing is ahead of it in the lane, and any TB behind it reaches the
    // quantizer later. The direct path sees the residual only for its own
    // blocks, so that its multipliers stay still otherwise.
    assign fast_in = i_blk_valid && i_blk_cmd.log2_size == 3'd2 && row_idle && col_idle;

    always_comb begin
      for (int e = 0; e < 16; e++) begin
        fast_res[e] = fast_in ? res_nxt[e] : '0;
      end
    end

    // A row of four residuals of up to 10 bits, weighted by at most 256 and
    // shifted by bd - 7, fits in 16 bits, which keeps the column sums short
    jr_xfm_fast4 #(
        .INVERSE  (1'b0),
        .BIT_DEPTH(BIT_DEPTH),
        .IN_W     (RES_W),
        .MID_W    (16),
        .OUT_W    (XFM_FULL_W)
    ) u_fast (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_cfg  (i_cfg),
        .i_valid(fast_in),
        .i_cmd  (i_blk_cmd),
        .i_data (fast_res),
        .o_valid(fast_valid),
        .o_cmd  (fast_cmd),
        .o_data (fast_data),
        .o_idle (fast_idle)
    );

    // Quantizer step of the direct path, kept in step with it and zero
    // outside its block's cycle like the column pass's step
    always_comb begin
      logic [3:0] bd;
      bd = bit_depth(i_cfg.fmt_p010, BIT_DEPTH);
      fast_step = quant_step(qp_prime(i_blk_cmd.qp, i_blk_cmd.comp, i_cfg.cb_qp_offset,
                                      i_cfg.cr_qp_offset, bd), 3'd2, bd);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fast_mid_r <= 1'b0;
      end else begin
        fast_mid_r <= fast_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (fast_in) begin
        fast_step_mid_r <= fast_step;
      end
      fast_step_r <= fast_mid_r ? fast_step_mid_r : '0;
    end
  end else begin : g_no_direct
    assign fast_in     = 1'b0;
    assign fast_valid  = 1'b0;
    assign fast_cmd    = '0;
    assign fast_data   = '0;
    assign fast_idle   = 1'b1;
    assign fast_step_r = '0;
  end

  jr_xfm_quant u_quant (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_valid    (col_valid),
      .i_cmd      (col_cmd),
      .i_coef     (col_data),
      .i_step     (col_step),
      .i_pre_valid(fast_valid),
      .i_pre_cmd  (fast_cmd),
      .i_pre_coef (fast_data),
      .i_pre_step (fast_step_r),
      .o_valid    (quant_valid),
      .o_cmd      (quant_cmd),
      .o_sign     (quant_sign),
      .o_mag      (quant_mag),
      .o_delta    (quant_delta),
      .o_idle     (quant_idle)
  );

  jr_xfm_sdh #(
      .DEPTH(lane_sdh_depth(LANE)),
      .SKIP (DIRECT)
  ) u_sdh (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (i_cfg),
      .i_valid(quant_valid),
      .i_cmd  (quant_cmd),
      .i_sign (quant_sign),
      .i_mag  (quant_mag),
      .i_delta(quant_delta),
      .o_valid(o_cg_valid),
      .o_cmd  (o_cg_cmd),
      .o_lvl  (o_cg_lvl),
      .o_idle (sdh_idle)
  );

  assign o_idle = row_idle && col_idle && fast_idle && quant_idle && sdh_idle;

`ifndef SYNTHESIS
  logic       blk_valid_r;
  logic [5:0] blk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_valid_r <= 1'b0;
    end else begin
      blk_valid_r <= i_blk_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_blk_valid) begin
      blk_r <= i_blk_cmd.blk;
    end
  end

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(col_valid && fast_valid));
  a_blk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && i_blk_cmd.blk != '0 |-> blk_valid_r && blk_r == i_blk_cmd.blk - 6'd1);
  a_ts_4x4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid && i_blk_cmd.ts |-> i_blk_cmd.log2_size == 3'd2);
  a_lane_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_valid |-> tb_lane(i_blk_cmd.log2_size) == jr_lane_t'(LANE));
`endif

endmodule
