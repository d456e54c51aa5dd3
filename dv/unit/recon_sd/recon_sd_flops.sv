// Flop version of the same-depth capture, kept as the reference for the RAM version
module recon_sd_flops
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decision-pass luma blocks out of reconstruction
    input logic                              i_blk_valid,
    input jr_blk_cmd_t                       i_blk_cmd,
    input logic        [ 3:0]                i_blk_bx,
    input logic        [ 3:0]                i_blk_by,
    input logic        [15:0][BIT_DEPTH-1:0] i_blk,

    // Best candidate of a decided PU
    input  logic        i_best_valid,
    input  jr_sd_best_t i_best,
    output logic        o_done,
    output logic        o_busy,

    // Edge blocks to the level stores
    output logic                       o_wr_en,
    output logic [ 1:0]                o_wr_level,
    output logic [ 3:0]                o_wr_bx,
    output logic [ 3:0]                o_wr_by,
    output logic [15:0][BIT_DEPTH-1:0] o_wr_blk
);

  localparam int SIDE = 32;
  localparam int BEST_DEPTH = 4;

  typedef logic [SIDE-1:0][BIT_DEPTH-1:0] side_t;

  // Edges of every candidate of the PUs in flight; tag is {context, slot}
  side_t [SD_CONTEXTS-1:0][SD_SLOTS-1:0] bottom_r;
  side_t [SD_CONTEXTS-1:0][SD_SLOTS-1:0] right_r;

  always_ff @(posedge i_clk) begin
    if (i_blk_valid) begin
      logic [3:0] last;
      logic [2:0] column;
      logic [2:0] row;
      last   = 4'((1 << (int'(i_blk_cmd.log2_size) - 2)) - 1);
      column = 3'(i_blk_bx - i_blk_cmd.x4);
      row    = 3'(i_blk_by - i_blk_cmd.y4);
      for (int x = 0; x < SD_CONTEXTS; x++) begin
        for (int s = 0; s < SD_SLOTS; s++) begin
          if (i_blk_cmd.tag == {2'(x), 3'(s)}) begin
            if (4'(row) == last) begin
              for (int c = 0; c < 4; c++) bottom_r[x][s][{column, 2'(c)}] <= i_blk[12+c];
            end
            if (4'(column) == last) begin
              for (int r = 0; r < 4; r++) right_r[x][s][{row, 2'(r)}] <= i_blk[r*4+3];
            end
          end
        end
      end
    end
  end

  // Bests waiting for the copy
  logic        busy_r;
  logic        best_empty;
  logic        best_full;
  logic        best_pop;
  jr_sd_best_t best_head;

  jr_fifo #(
      .DEPTH(BEST_DEPTH),
      .WIDTH($bits(jr_sd_best_t))
  ) u_best_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_best_valid),
      .i_data (i_best),
      .o_full (best_full),
      .i_pop  (best_pop),
      .o_data (best_head),
      .o_empty(best_empty),
      .o_count()
  );

  assign best_pop = !busy_r && !best_empty;

  // A queued best keeps the unit's clock running until its copy is done
  assign o_busy = busy_r || !best_empty || o_done;

  // Copy of the best candidate: the right column from the top, then the bottom row
  // from the left, with the corner block carrying both
  jr_sd_best_t       best_r;
  logic        [3:0] step_r;
  logic        [3:0] last_block;
  logic              on_right;
  logic        [2:0] index;
  side_t             best_bottom;
  side_t             best_right;

  always_comb begin
    last_block = 4'((1 << (int'(best_r.log2_size) - 2)) - 1);
    on_right = (step_r <= last_block);
    index = on_right ? 3'(step_r) : 3'(step_r - last_block - 4'd1);
    best_bottom = '0;
    best_right = '0;
    for (int x = 0; x < SD_CONTEXTS; x++) begin
      for (int s = 0; s < SD_SLOTS; s++) begin
        if (best_r.ctx == 2'(x) && best_r.slot == 3'(s)) begin
          best_bottom = bottom_r[x][s];
          best_right  = right_r[x][s];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      o_done <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (best_pop) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        // Right column is last_block + 1 blocks, the rest of the bottom row last_block more
        if (step_r == {last_block[2:0], 1'b0}) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end else begin
          step_r <= step_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (best_pop) begin
      best_r <= best_head;
    end
  end

  always_comb begin
    logic [2:0] column;
    logic [2:0] row;
    column = on_right ? 3'(last_block) : index;
    row = on_right ? index : 3'(last_block);
    o_wr_en = busy_r;
    o_wr_level = 2'(best_r.log2_size - 3'd2);
    o_wr_bx = best_r.x4 + 4'(column);
    o_wr_by = best_r.y4 + 4'(row);
    // Sample 15 sits in both the bottom row and the right column, so the edge that the
    // block really lies on is written last
    o_wr_blk = '0;
    if (on_right) begin
      for (int c = 0; c < 4; c++) o_wr_blk[12+c] = best_bottom[{column, 2'(c)}];
      for (int r = 0; r < 4; r++) o_wr_blk[r*4+3] = best_right[{row, 2'(r)}];
    end else begin
      for (int r = 0; r < 4; r++) o_wr_blk[r*4+3] = best_right[{row, 2'(r)}];
      for (int c = 0; c < 4; c++) o_wr_blk[12+c] = best_bottom[{column, 2'(c)}];
    end
  end

`ifndef SYNTHESIS
  a_best_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_best_valid |-> !best_full)
  else $error("recon_sd_flops: more bests waiting than PUs in flight");
`endif
endmodule
