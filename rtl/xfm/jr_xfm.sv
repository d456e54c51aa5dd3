// Residual, forward transform, quantization and sign data hiding on the two
// stage-2 lanes. Each block goes to the lane of its TB size, and each lane
// returns its TBs in its own order. The merge behind the lanes puts the
// levels back into issue order, because jr_rdo and jr_recon still take one
// stream of TBs in the order they were issued. Every input is registered on
// entry, and the levels leave from a register behind the merge.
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
  logic                                           unit_rst_n;
  jr_cfg_t                                        cfg_r;
  logic                                           blk_valid_r;
  jr_blk_cmd_t                                    blk_cmd_r;
  logic        [15:0][BIT_DEPTH-1:0]              blk_pred_r;
  logic        [15:0][BIT_DEPTH-1:0]              blk_src_r;
  logic                                           idle_r;

  jr_lane_t                                       blk_lane;
  logic        [S2_LANES-1:0]                     lane_valid;
  jr_blk_cmd_t [S2_LANES-1:0]                     lane_cmd;
  logic        [S2_LANES-1:0][15:0][COEF_W-1:0]   lane_lvl;
  logic        [S2_LANES-1:0]                     lane_idle;
  logic                                           unused_through;
  logic                                           merge_valid;
  jr_blk_cmd_t                                    merge_cmd;
  logic        [15:0][COEF_W-1:0]                 merge_lvl;
  logic                                           merge_idle;
  logic                                           cg_valid_r;
  jr_blk_cmd_t                                    cg_cmd_r;
  logic        [15:0][COEF_W-1:0]                 cg_lvl_r;

  // The abort is registered before it joins the reset, so that it does not
  // fan out to every register, and it clears the unit a cycle after the
  // abort. The reset itself is not delayed, because the unit's registers must
  // hold their reset values from the cycle after a one-cycle reset. The
  // prediction drops its blocks from the abort cycle on, so a TU can be cut
  // short, and a column pass would otherwise wait for the rest of that TU and
  // never go idle. The input and output stages drop their blocks in the abort
  // cycle already, so no level leaves after it.
  logic abort_clear_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_clear_n_r <= 1'b1;
    end else begin
      abort_clear_n_r <= !i_abort;
    end
  end

  assign unit_rst_n = i_rst_n && abort_clear_n_r;

  // Input stage
  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      blk_valid_r <= 1'b0;
    end else begin
      blk_valid_r <= i_blk_valid && !i_abort;
    end
  end

  // The block is taken every cycle, without an enable, to keep the valid
  // input off the fanout of its register
  always_ff @(posedge i_clk) begin
    cfg_r     <= i_cfg;
    blk_cmd_r <= i_blk_cmd;
    blk_pred_r <= i_blk_pred;
    blk_src_r  <= i_blk_src;
  end

  assign blk_lane = tb_lane(blk_cmd_r.log2_size);

  jr_xfm_lane #(
      .LANE     (LANE_SMALL),
      .BIT_DEPTH(BIT_DEPTH)
  ) u_small (
      .i_clk      (i_clk),
      .i_rst_n    (unit_rst_n),
      .i_cfg      (cfg_r),
      .i_blk_valid(blk_valid_r && blk_lane == jr_lane_t'(LANE_SMALL)),
      .i_blk_cmd  (blk_cmd_r),
      .i_blk_pred (blk_pred_r),
      .i_blk_src  (blk_src_r),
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
      .i_cfg      (cfg_r),
      .i_blk_valid(blk_valid_r && blk_lane == jr_lane_t'(LANE_LARGE)),
      .i_blk_cmd  (blk_cmd_r),
      .i_blk_pred (blk_pred_r),
      .i_blk_src  (blk_src_r),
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
      .i_issue     (blk_valid_r && blk_cmd_r.blk == '0),
      .i_issue_lane(blk_lane),
      .i_valid     (lane_valid),
      .i_cmd       (lane_cmd),
      .i_data      (lane_lvl),
      .o_valid     (merge_valid),
      .o_cmd       (merge_cmd),
      .o_data      (merge_lvl),
      .o_small_through(unused_through),
      .o_idle      (merge_idle)
  );

  // Output stage, in place of the lanes' own output registers
  always_ff @(posedge i_clk) begin
    if (!unit_rst_n) begin
      cg_valid_r <= 1'b0;
    end else begin
      cg_valid_r <= merge_valid && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_valid) begin
      cg_cmd_r <= merge_cmd;
      cg_lvl_r <= merge_lvl;
    end
  end

  assign o_cg_valid = cg_valid_r;
  assign o_cg_cmd   = cg_cmd_r;
  assign o_cg_lvl   = cg_lvl_r;

  // Idle, registered. A block at the input keeps the next cycle busy, as the
  // lanes took it in that cycle before the input stage. The unit stays busy
  // while its reset is pending, so that its gated clock runs for the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      idle_r <= 1'b0;
    end else if (!unit_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= (&lane_idle) && merge_idle && !blk_valid_r && !cg_valid_r && !i_blk_valid;
    end
  end

  assign o_idle = idle_r;

endmodule
