// Residual, forward transform, quantization and sign data hiding on the two
// stage-2 lanes. Each block goes to the lane of its TB size, and each lane
// returns its TBs in its own order. The merge behind the lanes puts the
// levels back into issue order, because jr_rdo and jr_recon still take one
// stream of TBs in the order they were issued.
module jr_xfm
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_abort,

    input logic                              i_blk_valid,
    input jr_blk_cmd_t                       i_blk_cmd,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk_pred,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk_src,

    output logic                           o_cg_valid,
    output jr_blk_cmd_t                    o_cg_cmd,
    output logic        [15:0][COEF_W-1:0] o_cg_lvl,

    output logic o_idle
);
  jr_lane_t                                       blk_lane;
  logic        [S2_LANES-1:0]                     lane_valid;
  jr_blk_cmd_t [S2_LANES-1:0]                     lane_cmd;
  logic        [S2_LANES-1:0][15:0][COEF_W-1:0]   lane_lvl;
  logic        [S2_LANES-1:0]                     lane_idle;
  logic                                           unused_through;
  logic                                           merge_idle;

  // Abort clears both lanes and the merge. The prediction drops its blocks from
  // the abort cycle on, so a TU can be cut short, and a column pass would
  // otherwise wait for the rest of that TU and never go idle.
  logic unit_rst_n;

  assign unit_rst_n = i_rst_n && !i_abort;
  assign blk_lane = tb_lane(i_blk_cmd.log2_size);

  jr_xfm_lane #(
      .LANE     (LANE_SMALL),
      .BIT_DEPTH(BIT_DEPTH)
  ) u_small (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n),
      .i_cfg      (i_cfg),
      .i_blk_valid(i_blk_valid && blk_lane == jr_lane_t'(LANE_SMALL)),
      .i_blk_cmd  (i_blk_cmd),
      .i_blk_pred (i_blk_pred),
      .i_blk_src  (i_blk_src),
      .o_cg_valid (lane_valid[LANE_SMALL]),
      .o_cg_cmd   (lane_cmd[LANE_SMALL]),
      .o_cg_lvl   (lane_lvl[LANE_SMALL]),
      .o_idle     (lane_idle[LANE_SMALL])
  );

  jr_xfm_lane #(
      .LANE     (LANE_LARGE),
      .BIT_DEPTH(BIT_DEPTH)
  ) u_large (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n),
      .i_cfg      (i_cfg),
      .i_blk_valid(i_blk_valid && blk_lane == jr_lane_t'(LANE_LARGE)),
      .i_blk_cmd  (i_blk_cmd),
      .i_blk_pred (i_blk_pred),
      .i_blk_src  (i_blk_src),
      .o_cg_valid (lane_valid[LANE_LARGE]),
      .o_cg_cmd   (lane_cmd[LANE_LARGE]),
      .o_cg_lvl   (lane_lvl[LANE_LARGE]),
      .o_idle     (lane_idle[LANE_LARGE])
  );

  // Issue order
  jr_lane_merge #(
      .WIDTH      (16 * COEF_W),
      .SMALL_DEPTH(MERGE_SMALL_DEPTH),
      .LARGE_DEPTH(MERGE_LARGE_DEPTH),
      .ORDER_DEPTH(MERGE_ORDER_DEPTH)
  ) u_merge (
      .i_clk       (i_clk),
      .i_rst_n     (unit_rst_n),
      .i_issue     (i_blk_valid && i_blk_cmd.blk == '0),
      .i_issue_lane(blk_lane),
      .i_valid     (lane_valid),
      .i_cmd       (lane_cmd),
      .i_data      (lane_lvl),
      .o_valid     (o_cg_valid),
      .o_cmd       (o_cg_cmd),
      .o_data      (o_cg_lvl),
      .o_small_through(unused_through),
      .o_idle      (merge_idle)
  );

  assign o_idle = (&lane_idle) && merge_idle;

endmodule
