// Unit testbench for jr_recon_sd: the RAM capture against the flop version, cycle by cycle
module tb_recon_sd
  import jr_pkg::*;
  import jr_pred_pkg::*;
;
  localparam int BIT_DEPTH = 10;
  localparam int CYCLES = 200_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b0;

  logic blk_valid;
  jr_blk_cmd_t blk_cmd;
  logic [3:0] blk_bx;
  logic [3:0] blk_by;
  logic [15:0][BIT_DEPTH-1:0] blk;
  logic best_valid;
  jr_sd_best_t best;

  logic done;
  logic busy;
  logic wr_en;
  logic [1:0] wr_level;
  logic [3:0] wr_bx;
  logic [3:0] wr_by;
  logic [15:0][BIT_DEPTH-1:0] wr_blk;
  logic ref_done;
  logic ref_busy;
  logic ref_wr_en;
  logic [1:0] ref_wr_level;
  logic [3:0] ref_wr_bx;
  logic [3:0] ref_wr_by;
  logic [15:0][BIT_DEPTH-1:0] ref_wr_blk;

  jr_recon_sd #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_blk_valid (blk_valid),
      .i_blk_cmd   (blk_cmd),
      .i_blk_bx    (blk_bx),
      .i_blk_by    (blk_by),
      .i_blk       (blk),
      .i_best_valid(best_valid),
      .i_best      (best),
      .o_done      (done),
      .o_busy      (busy),
      .o_wr_en     (wr_en),
      .o_wr_level  (wr_level),
      .o_wr_bx     (wr_bx),
      .o_wr_by     (wr_by),
      .o_wr_blk    (wr_blk)
  );

  recon_sd_flops #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_ref (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_blk_valid (blk_valid),
      .i_blk_cmd   (blk_cmd),
      .i_blk_bx    (blk_bx),
      .i_blk_by    (blk_by),
      .i_blk       (blk),
      .i_best_valid(best_valid),
      .i_best      (best),
      .o_done      (ref_done),
      .o_busy      (ref_busy),
      .o_wr_en     (ref_wr_en),
      .o_wr_level  (ref_wr_level),
      .o_wr_bx     (ref_wr_bx),
      .o_wr_by     (ref_wr_by),
      .o_wr_blk    (ref_wr_blk)
  );

  int seed = 1;
  int passed = 0;
  int failed = 0;
  int copied = 0;
  int outstanding = 0;

  // Slots 0, 1 and the last, so that captures often meet the copy
  function automatic int few_slot();
    return ($urandom_range(0, 2) == 2) ? SD_SLOTS - 1 : $urandom_range(0, 1);
  endfunction

  // Block of a TU, with the tag and the position inside it
  task automatic drive_block(input int ctx, input int slot, input int log2_size, input int x4,
                             input int y4, input int column, input int row);
    blk_valid = 1'b1;
    blk_cmd = $urandom();
    blk_cmd.recon = 1'b0;
    blk_cmd.comp = COMP_Y;
    blk_cmd.log2_size = 3'(log2_size);
    blk_cmd.x4 = 4'(x4);
    blk_cmd.y4 = 4'(y4);
    blk_cmd.tag = {2'(ctx), 3'(slot)};
    blk_bx = 4'(x4 + column);
    blk_by = 4'(y4 + row);
    for (int i = 0; i < 16; i++) blk[i] = BIT_DEPTH'($urandom());
  endtask

  task automatic idle_inputs();
    blk_valid  = 1'b0;
    best_valid = 1'b0;
  endtask

  // Compare every output in every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (done !== ref_done || busy !== ref_busy || wr_en !== ref_wr_en) begin
        failed++;
        if (failed < 10)
          $display(
              "FAIL at %0t: done %b/%b busy %b/%b wr_en %b/%b",
              $time,
              done,
              ref_done,
              busy,
              ref_busy,
              wr_en,
              ref_wr_en
          );
      end else if (wr_en && (wr_level !== ref_wr_level || wr_bx !== ref_wr_bx ||
                             wr_by !== ref_wr_by || wr_blk !== ref_wr_blk)) begin
        failed++;
        if (failed < 10)
          $display(
              "FAIL at %0t: block (%0d, %0d) level %0d differs",
              $time,
              ref_wr_bx,
              ref_wr_by,
              ref_wr_level
          );
      end else if (wr_en) begin
        passed++;
      end
      if (ref_done) copied++;
    end
  end

  // Bests in flight: the queue of four plus the copy
  always @(posedge clk) begin
    if (rst_n) outstanding <= outstanding + int'(best_valid) - int'(ref_done);
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    idle_inputs();
    blk_cmd = '0;
    blk_bx = '0;
    blk_by = '0;
    blk = '0;
    best = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Fill every edge of every used context first, since both versions start unknown
    for (int ctx = 0; ctx < SD_CONTEXTS; ctx++) begin
      for (int slot = 0; slot < SD_SLOTS; slot++) begin
        for (int k = 0; k < 8; k++) begin
          @(negedge clk);
          drive_block(ctx, slot, 5, 0, 0, k, 7);
          @(negedge clk);
          drive_block(ctx, slot, 5, 0, 0, 7, k);
        end
      end
    end
    @(negedge clk);
    idle_inputs();

    // Random blocks and bests, drawn from few tags so that captures often meet the copy
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      idle_inputs();
      if ($urandom_range(0, 3) != 0) begin
        int log2_size;
        int side;
        log2_size = $urandom_range(2, 5);
        side = 1 << (log2_size - 2);
        drive_block($urandom_range(0, 3), few_slot(), log2_size, side * $urandom_range(
                    0, 16 / side - 1), side * $urandom_range(0, 16 / side - 1), $urandom_range(
                    0, side - 1), $urandom_range(0, side - 1));
      end
      if (outstanding < 4 && $urandom_range(0, 5) == 0) begin
        int log2_size;
        int side;
        log2_size = $urandom_range(2, 5);
        side = 1 << (log2_size - 2);
        best_valid = 1'b1;
        best.log2_size = 3'(log2_size);
        best.x4 = 4'(side * $urandom_range(0, 16 / side - 1));
        best.y4 = 4'(side * $urandom_range(0, 16 / side - 1));
        best.ctx = 2'($urandom_range(0, 3));
        best.slot = 3'(few_slot());
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (100) @(negedge clk);

    $display("%0d bests copied", copied);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || copied == 0) $fatal(1, "tb_recon_sd failed");
    $finish;
  end
endmodule
