// Puts the results of the two stage-2 lanes back into issue order. The order
// queue holds the lane of every TB that entered the lanes and has not left
// here. A TB that comes out of its lane while it is the oldest passes straight
// through, and any other waits in its lane's hold queue until it is. A TB
// always leaves as one run of consecutive blocks.
module jr_lane_merge
  import jr_pkg::*;
#(
    parameter int WIDTH = 256,
    parameter int SMALL_DEPTH = 128,
    parameter int LARGE_DEPTH = 16,
    parameter int ORDER_DEPTH = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // A TB enters the lanes
    input logic     i_issue,
    input jr_lane_t i_issue_lane,

    input logic        [S2_LANES-1:0]            i_valid,
    input jr_blk_cmd_t [S2_LANES-1:0]            i_cmd,
    input logic        [S2_LANES-1:0][WIDTH-1:0] i_data,

    output logic                    o_valid,
    output jr_blk_cmd_t             o_cmd,
    output logic        [WIDTH-1:0] o_data,

    // No large-lane TB is between the lanes' inputs and this output, and no
    // small-lane block is held, so a small-lane block leaves as it comes
    output logic o_small_through,
    output logic o_idle
);
  localparam int CMD_W = $bits(jr_blk_cmd_t);
  localparam int HOLD_W = CMD_W + WIDTH;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // Order queue
  jr_lane_t                                          order_head;
  logic                                              order_empty;
  logic                                              order_full;
  logic        [ORDER_COUNT_W-1:0]                   order_count;
  logic                                              order_pop;
  logic        [ORDER_COUNT_W-1:0]                   large_count_r;

  // Per lane
  logic        [     S2_LANES-1:0]                   pass_r;
  logic        [     S2_LANES-1:0]                   emit_r;
  logic        [     S2_LANES-1:0]                   pass_now;
  logic        [     S2_LANES-1:0]                   emit_now;
  logic        [     S2_LANES-1:0]                   push;
  logic        [     S2_LANES-1:0]                   hold_valid;
  logic        [     S2_LANES-1:0]                   hold_empty;
  logic        [     S2_LANES-1:0][      HOLD_W-1:0] hold_word;
  jr_blk_cmd_t [     S2_LANES-1:0]                   hold_cmd;
  logic        [     S2_LANES-1:0][       WIDTH-1:0] hold_data;

  jr_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH($bits(jr_lane_t))
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_issue),
      .i_data (i_issue_lane),
      .o_full (order_full),
      .i_pop  (order_pop),
      .o_data (order_head),
      .o_empty(order_empty),
      .o_count(order_count)
  );

  for (genvar lane = 0; lane < S2_LANES; lane++) begin : g_lane
    logic at_head;
    logic pass_start;
    logic emit_start;

    assign at_head = !order_empty && order_head == jr_lane_t'(lane);

    // Straight through only when nothing of the lane is held
    assign pass_start = i_valid[lane] && i_cmd[lane].blk == '0 && at_head && hold_empty[lane] &&
        !emit_r[lane];
    assign pass_now[lane] = i_valid[lane] && (pass_r[lane] || pass_start);
    assign push[lane] = i_valid[lane] && !pass_now[lane];

    assign emit_start = hold_valid[lane] && !emit_r[lane] && !pass_r[lane] && at_head;
    assign emit_now[lane] = emit_r[lane] || emit_start;

    jr_recon_blkq #(
        .DEPTH((lane == LANE_SMALL) ? SMALL_DEPTH : LARGE_DEPTH),
        .WIDTH(HOLD_W)
    ) u_hold (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push[lane]),
        .i_data ({i_cmd[lane], i_data[lane]}),
        .i_pop  (emit_now[lane]),
        .o_valid(hold_valid[lane]),
        .o_data (hold_word[lane]),
        .o_empty(hold_empty[lane])
    );

    assign hold_cmd[lane]  = jr_blk_cmd_t'(hold_word[lane][HOLD_W-1-:CMD_W]);
    assign hold_data[lane] = hold_word[lane][WIDTH-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pass_r[lane] <= 1'b0;
        emit_r[lane] <= 1'b0;
      end else begin
        pass_r[lane] <= pass_now[lane] && !tb_last_blk(i_cmd[lane].log2_size, i_cmd[lane].blk);
        emit_r[lane] <= emit_now[lane] && !tb_last_blk(hold_cmd[lane].log2_size, hold_cmd[lane].blk);
      end
    end
  end

  // Output
  always_comb begin
    o_valid = 1'b0;
    o_cmd   = '0;
    o_data  = '0;
    for (int lane = 0; lane < S2_LANES; lane++) begin
      if (pass_now[lane]) begin
        o_valid = 1'b1;
        o_cmd   = i_cmd[lane];
        o_data  = i_data[lane];
      end else if (emit_now[lane]) begin
        o_valid = 1'b1;
        o_cmd   = hold_cmd[lane];
        o_data  = hold_data[lane];
      end
    end
  end

  assign order_pop = o_valid && tb_last_blk(o_cmd.log2_size, o_cmd.blk);

  // Large-lane TBs between the lanes' inputs and the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      large_count_r <= '0;
    end else begin
      large_count_r <= large_count_r +
          ORDER_COUNT_W'(i_issue && i_issue_lane == jr_lane_t'(LANE_LARGE)) -
          ORDER_COUNT_W'(order_pop && tb_lane(o_cmd.log2_size) == jr_lane_t'(LANE_LARGE));
    end
  end

  assign o_small_through = large_count_r == '0 && hold_empty[LANE_SMALL];
  assign o_idle = order_empty && (&hold_empty) && pass_r == '0 && emit_r == '0;

  logic unused_order;
  assign unused_order = ^{order_full, order_count};

`ifndef SYNTHESIS
  a_one_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones({pass_now, emit_now}) <= 1);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !order_full);
  a_known_tb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid != '0 |-> !order_empty);
  a_hold_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_now[0] |-> hold_valid[0] && (emit_r[0] || hold_cmd[0].blk == '0));
  a_hold_whole_large :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_now[1] |-> hold_valid[1] && (emit_r[1] || hold_cmd[1].blk == '0));
  a_pass_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_r != '0 |-> (pass_r & i_valid) == pass_r);
`endif

endmodule
