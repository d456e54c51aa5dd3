// The inverse path on the two stage-2 lanes. Each group of levels goes to the
// lane of its TB size, and the merge puts the residual blocks back into issue
// order, because jr_recon pairs them with its in-order queue of predictions.
// A 4x4 TB takes the small lane's direct path only when no older TB is in
// either lane or held in the merge, so that its block leaves exactly
// ITX_DIRECT_LAT cycles later. That choice is made a cycle before the block
// arrives, from the block announced on i_next_*, so jr_recon can register
// its early block done.
module jr_itx_lanes
  import jr_pkg::*;
  import jr_xfm_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                           i_valid,
    input jr_blk_cmd_t                    i_cmd,
    input logic        [15:0][COEF_W-1:0] i_lvl,

    // Block that reaches i_valid in the next cycle, and whether it will go direct
    input  logic       i_next_valid,
    input  logic [2:0] i_next_log2_size,
    output logic       o_direct_next,

    output logic                     o_valid,
    output jr_blk_cmd_t              o_cmd,
    output logic signed [15:0][15:0] o_resid,

    // Input block takes the direct path and leaves ITX_DIRECT_LAT cycles later
    output logic o_direct,

    output logic o_idle
);
  jr_lane_t                                     cg_lane;
  logic        [S2_LANES-1:0]                   lane_valid;
  jr_blk_cmd_t [S2_LANES-1:0]                   lane_cmd;
  logic        [S2_LANES-1:0][15:0][15:0]       lane_resid;
  logic        [S2_LANES-1:0]                   lane_direct;
  logic        [S2_LANES-1:0]                   lane_idle;
  logic                                         small_through;
  logic                                         small_empty;
  logic                                         large_empty;
  logic                                         direct_r;
  logic                                         merge_idle;

  assign cg_lane = tb_lane(i_cmd.log2_size);

  // Direct choice for the next block. The block now at the input is counted
  // as in flight unless it goes direct itself, because the passes and the
  // merge see it only from the next cycle on.
  assign o_direct_next = i_next_valid && i_next_log2_size == 3'd2 && small_empty &&
      small_through && !(i_valid && !direct_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_r <= 1'b0;
    end else begin
      direct_r <= o_direct_next;
    end
  end

  jr_itx #(
      .LANE(LANE_SMALL)
  ) u_small (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_valid    (i_valid && cg_lane == jr_lane_t'(LANE_SMALL)),
      .i_cmd      (i_cmd),
      .i_lvl      (i_lvl),
      .i_direct   (direct_r),
      .o_valid    (lane_valid[LANE_SMALL]),
      .o_cmd      (lane_cmd[LANE_SMALL]),
      .o_resid    (lane_resid[LANE_SMALL]),
      .o_direct   (lane_direct[LANE_SMALL]),
      .o_empty    (small_empty),
      .o_idle     (lane_idle[LANE_SMALL])
  );

  jr_itx #(
      .LANE(LANE_LARGE)
  ) u_large (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_valid    (i_valid && cg_lane == jr_lane_t'(LANE_LARGE)),
      .i_cmd      (i_cmd),
      .i_lvl      (i_lvl),
      .i_direct   (1'b0),
      .o_valid    (lane_valid[LANE_LARGE]),
      .o_cmd      (lane_cmd[LANE_LARGE]),
      .o_resid    (lane_resid[LANE_LARGE]),
      .o_direct   (lane_direct[LANE_LARGE]),
      .o_empty    (large_empty),
      .o_idle     (lane_idle[LANE_LARGE])
  );

  // Issue order
  jr_lane_merge #(
      .WIDTH      (16 * 16),
      .SMALL_DEPTH(MERGE_SMALL_DEPTH),
      .LARGE_DEPTH(MERGE_LARGE_DEPTH),
      .ORDER_DEPTH(MERGE_ORDER_DEPTH)
  ) u_merge (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_issue     (i_valid && i_cmd.blk == '0),
      .i_issue_lane(cg_lane),
      .i_valid     (lane_valid),
      .i_cmd       (lane_cmd),
      .i_data      (lane_resid),
      .o_valid     (o_valid),
      .o_cmd       (o_cmd),
      .o_data      (o_resid),
      .o_small_through(small_through),
      .o_idle      (merge_idle)
  );

  assign o_direct = lane_direct[LANE_SMALL];
  assign o_idle = (&lane_idle) && merge_idle && !direct_r;

  logic unused_large;
  assign unused_large = ^{lane_direct[LANE_LARGE], large_empty};

`ifndef SYNTHESIS
  a_direct_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      direct_r |-> i_valid && i_cmd.log2_size == 3'd2);
  a_direct_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_direct |-> small_through);
`endif

endmodule
