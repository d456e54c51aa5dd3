// Same-depth references of the decision pass. While a PU's luma candidates come back
// from reconstruction, we keep the bottom row and right column of each candidate's TU,
// in the capture context that the block's tag names (one per PU in flight). When
// jr_rdo names the PU's best candidate, we copy that candidate's edge blocks into the
// edge store of the PU's level, one 4x4 block a cycle, and jr_recon_nb then serves the
// decision-pass references inside the CTU from that store. Bests queue up while a copy
// runs and are copied in order.
module jr_recon_sd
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

  localparam int BEST_DEPTH = 4;

  // The capture RAMs have room for eight PUs in flight, though only SD_CONTEXTS
  // are used. A word is one 4-sample chunk of a candidate's bottom row or right column.
  localparam int CAPTURE_CONTEXTS = 8;
  localparam int CHUNKS = 8;
  localparam int CAPTURE_WORDS = CAPTURE_CONTEXTS * SD_SLOTS * CHUNKS;
  localparam int CAPTURE_ADDR_W = $clog2(CAPTURE_WORDS);
  localparam int CHUNK_W = 4 * BIT_DEPTH;

  typedef logic [3:0][BIT_DEPTH-1:0] chunk_t;

  if (SD_CONTEXTS > CAPTURE_CONTEXTS) begin : g_too_many_contexts
    $error("jr_recon_sd: more capture contexts than the RAMs hold");
  end

  // Slots of a context are packed, so the context is scaled by SD_SLOTS
  function automatic logic [CAPTURE_ADDR_W-1:0] capture_addr(
      input logic [1:0] ctx, input logic [2:0] slot, input logic [2:0] chunk);
    return CAPTURE_ADDR_W'((int'(ctx) * SD_SLOTS + int'(slot)) * CHUNKS + int'(chunk));
  endfunction

  // Block of a copy step: the right column from the top, then the bottom row from
  // the left, with the corner block carrying both
  function automatic logic [5:0] step_block(input logic [2:0] log2_size, input logic [3:0] step);
    logic [3:0] last;
    logic [2:0] index;
    logic on_right;
    last = 4'((1 << (int'(log2_size) - 2)) - 1);
    on_right = (step <= last);
    index = on_right ? 3'(step) : 3'(step - last - 4'd1);
    return on_right ? {3'(last), index} : {index, 3'(last)};
  endfunction

  // Capture of the candidates' edges; tag is {context, slot}
  logic capture;
  logic [3:0] blk_last;
  logic [2:0] blk_column;
  logic [2:0] blk_row;
  logic bottom_we;
  logic right_we;
  logic [CAPTURE_ADDR_W-1:0] bottom_wr_addr;
  logic [CAPTURE_ADDR_W-1:0] right_wr_addr;
  chunk_t bottom_wr_data;
  chunk_t right_wr_data;

  always_comb begin
    capture = i_blk_valid && (int'(i_blk_cmd.tag[4:3]) < SD_CONTEXTS);
    blk_last = 4'((1 << (int'(i_blk_cmd.log2_size) - 2)) - 1);
    blk_column = 3'(i_blk_bx - i_blk_cmd.x4);
    blk_row = 3'(i_blk_by - i_blk_cmd.y4);
    bottom_we = capture && (4'(blk_row) == blk_last);
    right_we = capture && (4'(blk_column) == blk_last);
    bottom_wr_addr = capture_addr(i_blk_cmd.tag[4:3], i_blk_cmd.tag[2:0], blk_column);
    right_wr_addr = capture_addr(i_blk_cmd.tag[4:3], i_blk_cmd.tag[2:0], blk_row);
    for (int k = 0; k < 4; k++) begin
      bottom_wr_data[k] = i_blk[12+k];
      right_wr_data[k]  = i_blk[k*4+3];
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
  assign o_busy   = busy_r || !best_empty || o_done;

  // Copy of the best candidate
  jr_sd_best_t       best_r;
  logic        [3:0] step_r;
  logic        [3:0] last_block;
  logic              on_right;
  logic        [2:0] column;
  logic        [2:0] row;

  always_comb begin
    last_block = 4'((1 << (int'(best_r.log2_size) - 2)) - 1);
    on_right = (step_r <= last_block);
    {column, row} = step_block(best_r.log2_size, step_r);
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

  // Capture reads run one step ahead of the copy, so the copy keeps its cycle count.
  // The step of a new best is read in the cycle it leaves the queue.
  logic [2:0] read_log2_size;
  logic [1:0] read_ctx;
  logic [2:0] read_slot;
  logic [3:0] read_step;
  logic [2:0] read_column;
  logic [2:0] read_row;
  logic rd_en;
  logic [CAPTURE_ADDR_W-1:0] bottom_rd_addr;
  logic [CAPTURE_ADDR_W-1:0] right_rd_addr;

  always_comb begin
    read_log2_size = best_pop ? best_head.log2_size : best_r.log2_size;
    read_ctx = best_pop ? best_head.ctx : best_r.ctx;
    read_slot = best_pop ? best_head.slot : best_r.slot;
    read_step = best_pop ? '0 : step_r + 1'b1;
    rd_en = best_pop || (busy_r && (step_r != {last_block[2:0], 1'b0}));
    {read_column, read_row} = step_block(read_log2_size, read_step);
    bottom_rd_addr = capture_addr(read_ctx, read_slot, read_column);
    right_rd_addr = capture_addr(read_ctx, read_slot, read_row);
  end

  chunk_t bottom_q;
  chunk_t right_q;

  jr_ram_1r1w #(
      .DEPTH(CAPTURE_WORDS),
      .WIDTH(CHUNK_W)
  ) u_bottom (
      .i_clk    (i_clk),
      .i_wr_en  (bottom_we),
      .i_wr_addr(bottom_wr_addr),
      .i_wr_data(bottom_wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(bottom_rd_addr),
      .o_rd_data(bottom_q)
  );

  jr_ram_1r1w #(
      .DEPTH(CAPTURE_WORDS),
      .WIDTH(CHUNK_W)
  ) u_right (
      .i_clk    (i_clk),
      .i_wr_en  (right_we),
      .i_wr_addr(right_wr_addr),
      .i_wr_data(right_wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(right_rd_addr),
      .o_rd_data(right_q)
  );

  // A capture write in the cycle of the read is missed by the RAM but was seen by
  // the flops this replaced, so we forward it. A best in an unused context reads zero.
  logic   bottom_fwd_r;
  logic   right_fwd_r;
  logic   context_used_r;
  chunk_t bottom_fwd_data_r;
  chunk_t right_fwd_data_r;
  chunk_t best_bottom;
  chunk_t best_right;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bottom_fwd_r <= 1'b0;
      right_fwd_r <= 1'b0;
      context_used_r <= 1'b0;
    end else if (rd_en) begin
      bottom_fwd_r <= bottom_we && (bottom_wr_addr == bottom_rd_addr);
      right_fwd_r <= right_we && (right_wr_addr == right_rd_addr);
      context_used_r <= (int'(read_ctx) < SD_CONTEXTS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      bottom_fwd_data_r <= bottom_wr_data;
      right_fwd_data_r  <= right_wr_data;
    end
  end

  always_comb begin
    best_bottom = bottom_fwd_r ? bottom_fwd_data_r : bottom_q;
    best_right  = right_fwd_r ? right_fwd_data_r : right_q;
    if (!context_used_r) begin
      best_bottom = '0;
      best_right  = '0;
    end
  end

  always_comb begin
    o_wr_en = busy_r;
    o_wr_level = 2'(best_r.log2_size - 3'd2);
    o_wr_bx = best_r.x4 + 4'(column);
    o_wr_by = best_r.y4 + 4'(row);
    // Sample 15 sits in both the bottom row and the right column, so the edge that the
    // block really lies on is written last
    o_wr_blk = '0;
    if (on_right) begin
      for (int c = 0; c < 4; c++) o_wr_blk[12+c] = best_bottom[c];
      for (int r = 0; r < 4; r++) o_wr_blk[r*4+3] = best_right[r];
    end else begin
      for (int r = 0; r < 4; r++) o_wr_blk[r*4+3] = best_right[r];
      for (int c = 0; c < 4; c++) o_wr_blk[12+c] = best_bottom[c];
    end
  end

`ifndef SYNTHESIS
  a_best_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_best_valid |-> !best_full)
  else $error("jr_recon_sd: more bests waiting than PUs in flight");
`endif
endmodule
