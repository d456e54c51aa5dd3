// One jr_pred build with its source store, neighbour model and checker
module tb_pred_bench #(
    parameter int BIT_DEPTH = 10,
    parameter int BENCH = 0,
    parameter int CTUS = 40,
    parameter int TUS_PER_CTU = 140
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);
  import jr_pkg::*;
  import jr_pred_pkg::*;

  import "DPI-C" function void pred_gen(
    input int bench,
    input int seed,
    input int pic_w,
    input int pic_h,
    input int bd,
    input int kind
  );
  import "DPI-C" function int pred_src(
    input int bench,
    input int comp,
    input int x,
    input int y
  );
  import "DPI-C" function int pred_rec(
    input int bench,
    input int comp,
    input int x,
    input int y
  );
  import "DPI-C" function void pred_ctu(
    input int bench,
    input int address,
    input int slice_address
  );
  import "DPI-C" function void pred_expected(
    input  int bench,
    input  int comp,
    input  int x0,
    input  int y0,
    input  int log2n,
    input  int mode,
    input  int recon,
    output int out  [1024]
  );

  import "DPI-C" function int pred_strong_count(
    input int bench,
    input int bd
  );
  import "DPI-C" function int pred_substitute_count(input int bench);

  typedef struct {
    jr_blk_cmd_t cmd;
    logic [15:0][BIT_DEPTH-1:0] pred;
    logic [15:0][BIT_DEPTH-1:0] src;
    longint cycle;
    int latency;
  } expect_t;

  longint last_cmd_cycle = -2;
  int short_blocks = 0;

  logic rst_n;
  jr_cfg_t cfg;
  logic ctu_start;
  jr_ctu_desc_t ctu;
  logic cmd_valid;
  jr_blk_cmd_t cmd;
  logic src_rd_en;
  logic [SRC_SLOT_W-1:0] src_rd_slot;
  logic [SRC_ADDR_W-1:0] src_rd_addr;
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] src_rd_data;
  logic nb_rd_en;
  logic [1:0] nb_rd_comp;
  logic [3:0] nb_rd_x4;
  logic [3:0] nb_rd_y4;
  logic [REF_SIDE:0][BIT_DEPTH-1:0] nb_top_q;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] nb_left_q;
  logic [REF_SIDE:0][BIT_DEPTH-1:0] nb_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] nb_left;
  logic nb_busy;
  logic blk_valid;
  jr_blk_cmd_t blk_cmd;
  logic [15:0][BIT_DEPTH-1:0] blk_pred;
  logic [15:0][BIT_DEPTH-1:0] blk_src;
  logic idle;
  logic abort;

  expect_t expected[$];
  longint cycle;
  int ctu_x;
  int ctu_y;
  int slice_addr;
  int hit[2][6][35][2];

  jr_pred #(
      .BIT_DEPTH(BIT_DEPTH)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_frame_start(1'b0),
      .i_abort      (abort),
      .i_ctu_start  (ctu_start),
      .i_ctu        (ctu),
      .i_cmd_valid  (cmd_valid),
      .i_cmd        (cmd),
      .o_src_rd_en  (src_rd_en),
      .o_src_rd_slot(src_rd_slot),
      .o_src_rd_addr(src_rd_addr),
      .i_src_rd_data(src_rd_data),
      .o_nb_rd_en   (nb_rd_en),
      .o_nb_rd_sd   (),
      .o_nb_rd_level(),
      .o_nb_rd_comp (nb_rd_comp),
      .o_nb_rd_x4   (nb_rd_x4),
      .o_nb_rd_y4   (nb_rd_y4),
      .i_nb_rd_top  (nb_top),
      .i_nb_rd_left (nb_left),
      .i_nb_busy    (nb_busy),
      .o_blk_valid  (blk_valid),
      .o_blk_cmd    (blk_cmd),
      .o_blk_pred   (blk_pred),
      .o_blk_src    (blk_src),
      .o_idle       (idle)
  );

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Source store: one tile, one cycle
  always_ff @(posedge clk) begin
    if (src_rd_en) begin
      int comp;
      int tx;
      int ty;
      int base;
      if (src_rd_addr >= SRC_BASE_CR) begin
        comp = 2;
        base = int'(src_rd_addr - SRC_BASE_CR);
      end else if (src_rd_addr >= SRC_BASE_CB) begin
        comp = 1;
        base = int'(src_rd_addr - SRC_BASE_CB);
      end else begin
        comp = 0;
        base = int'(src_rd_addr);
      end
      tx = (comp == 0) ? base % 8 : base % 4;
      ty = (comp == 0) ? base / 8 : base / 4;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 8; c++) begin
          src_rd_data[r*8+c] <= BIT_DEPTH'(pred_src(
              BENCH,
              comp,
              ctu_x * ((comp == 0) ? 64 : 32) + tx * 8 + c,
              ctu_y * ((comp == 0) ? 64 : 32) + ty * 4 + r
          ));
        end
      end
      if (src_rd_slot != ctu.src_slot) begin
        $error("bench %0d: source slot %0d, expected %0d", BENCH, src_rd_slot, ctu.src_slot);
        failed++;
      end
    end
  end

  // Neighbour references, reconstruction everywhere, two cycles
  always_ff @(posedge clk) begin
    if (nb_rd_en) begin
      int size;
      int gx;
      int gy;
      size = (nb_rd_comp == 0) ? 64 : 32;
      gx   = ctu_x * size + int'(nb_rd_x4) * 4;
      gy   = ctu_y * size + int'(nb_rd_y4) * 4;
      nb_top_q[0] <= BIT_DEPTH'(pred_rec(BENCH, nb_rd_comp, gx - 1, gy - 1));
      for (int i = 0; i < REF_SIDE; i++) begin
        nb_top_q[i+1] <= BIT_DEPTH'(pred_rec(BENCH, nb_rd_comp, gx + i, gy - 1));
        nb_left_q[i]  <= BIT_DEPTH'(pred_rec(BENCH, nb_rd_comp, gx - 1, gy + i));
      end
    end else begin
      nb_top_q  <= 'x;
      nb_left_q <= 'x;
    end
    nb_top  <= nb_top_q;
    nb_left <= nb_left_q;
  end

  // Checker
  always_ff @(posedge clk) begin
    if (blk_valid && rst_n) begin
      expect_t e;
      if (expected.size() == 0) begin
        $error("bench %0d: unexpected block", BENCH);
        failed++;
      end else begin
        e = expected.pop_front();
        if (blk_cmd !== e.cmd || blk_pred !== e.pred || blk_src !== e.src ||
            cycle != e.cycle + e.latency) begin
          failed++;
          if (failed < 10) begin
            $display(
                "bench %0d: mismatch comp %0d size %0d x4 %0d y4 %0d blk %0d mode %0d recon %0d",
                BENCH, e.cmd.comp, 1 << e.cmd.log2_size, e.cmd.x4, e.cmd.y4, e.cmd.blk, e.cmd.mode,
                e.cmd.recon);
            for (int i = 0; i < 16; i++) begin
              $display("  %2d: pred %4d exp %4d  src %4d exp %4d", i, blk_pred[i], e.pred[i],
                       blk_src[i], e.src[i]);
            end
            $display("  latency %0d", cycle - e.cycle);
          end
        end else begin
          passed++;
        end
      end
    end
  end

  // Blocks of a TU on consecutive cycles, then an optional gap
  task automatic issue_tu(input int comp, input int log2n, input int x4, input int y4,
                          input int mode, input int recon, input int gap);
    issue_tu_chained(comp, log2n, x4, y4, mode, recon);
    if (gap > 0) begin
      cmd_valid = 1'b0;
      repeat (gap) @(negedge clk);
    end
  endtask

  // The next TU starts in the cycle after the last block of this one
  task automatic issue_tu_chained(input int comp, input int log2n, input int x4, input int y4,
                                  input int mode, input int recon);
    int out[1024];
    int n;
    int width;
    int size;
    n = 1 << log2n;
    width = n / 4;
    size = (comp == 0) ? 64 : 32;
    pred_expected(BENCH, comp, x4 * 4, y4 * 4, log2n, mode, recon, out);
    hit[comp!=0][log2n][mode][recon]++;
    for (int b = 0; b < width * width; b++) begin
      expect_t e;
      int bx;
      int by;
      bx = b % width;
      by = b / width;
      e.cmd = '0;
      e.cmd.recon = 1'(recon);
      e.cmd.comp = 2'(comp);
      e.cmd.log2_size = 3'(log2n);
      e.cmd.x4 = 4'(x4);
      e.cmd.y4 = 4'(y4);
      e.cmd.blk = 6'(b);
      e.cmd.mode = 6'(mode);
      e.cmd.qp = 6'($urandom_range(0, 51));
      e.cmd.tag = 4'($urandom);
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          e.pred[r*4+c] = BIT_DEPTH'(out[(by*4+r)*n+bx*4+c]);
          e.src[r*4+c] = BIT_DEPTH'(pred_src(BENCH, comp, ctu_x * size + (x4 + bx) * 4 + c,
                                             ctu_y * size + (y4 + by) * 4 + r));
        end
      end
      cmd_valid = 1'b1;
      cmd = e.cmd;
      e.cycle = cycle;
      e.latency = (log2n == 2 && last_cmd_cycle != cycle - 1) ? PRED_LAT_SHORT : PRED_LAT;
      short_blocks += int'(e.latency == PRED_LAT_SHORT);
      last_cmd_cycle = cycle;
      expected.push_back(e);
      @(negedge clk);
    end
  endtask

  initial begin
    int pic_sizes[8][2] = '{
        '{200, 120},
        '{416, 240},
        '{64, 64},
        '{130, 70},
        '{72, 200},
        '{256, 136},
        '{520, 300},
        '{96, 96}
    };
    bit just_reset = 1'b0;
    int strong8;
    int strong10;
    int substituted;
    done = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    ctu_start = 1'b0;
    ctu = '0;
    cfg = '0;
    nb_busy = 1'b0;
    abort = 1'b0;
    for (int a = 0; a < 2; a++)
    for (int b = 0; b < 6; b++)
    for (int m = 0; m < 35; m++) for (int p = 0; p < 2; p++) hit[a][b][m][p] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle) begin
      $error("bench %0d: not idle after reset", BENCH);
      failed++;
    end
    nb_busy = 1'b1;

    for (int n = 0; n < CTUS; n++) begin
      int sel;
      int cpr;
      int rows;
      int addr;
      int bd;
      int kind;
      sel = (n < 8) ? n : $urandom_range(0, 7);
      cfg.pic_w = PIC_DIM_W'(pic_sizes[sel][0]);
      cfg.pic_h = PIC_DIM_W'(pic_sizes[sel][1]);
      cfg.fmt_p010 = (BIT_DEPTH > 8) ? 1'($urandom_range(0, 1)) : 1'b0;
      bd = cfg.fmt_p010 ? 10 : 8;
      cpr = (pic_sizes[sel][0] + 63) / 64;
      rows = (pic_sizes[sel][1] + 63) / 64;
      case (n % 4)
        0: begin
          ctu_x = cpr - 1;
          ctu_y = rows - 1;
        end
        1: begin
          ctu_x = 0;
          ctu_y = $urandom_range(0, rows - 1);
        end
        default: begin
          ctu_x = $urandom_range(0, cpr - 1);
          ctu_y = $urandom_range(0, rows - 1);
        end
      endcase
      addr = ctu_y * cpr + ctu_x;
      case ($urandom_range(
          0, 5
      ))
        0: slice_addr = 0;
        1: slice_addr = addr;
        2: slice_addr = addr - 1;
        3: slice_addr = addr - cpr;
        4: slice_addr = addr - cpr + 1;
        default: slice_addr = $urandom_range(0, addr);
      endcase
      if (slice_addr < 0) slice_addr = 0;
      if (slice_addr > addr) slice_addr = addr;
      kind = $urandom_range(0, 2);
      pred_gen(BENCH, n + 1000 * BENCH, pic_sizes[sel][0], pic_sizes[sel][1], bd, kind);
      pred_ctu(BENCH, addr, slice_addr);

      if (!just_reset) @(negedge clk);
      just_reset = 1'b0;
      ctu_start = 1'b1;
      ctu = '0;
      ctu.addr = CTU_ADDR_W'(addr);
      ctu.x = CTU_COORD_W'(ctu_x);
      ctu.y = CTU_COORD_W'(ctu_y);
      ctu.slice_addr = CTU_ADDR_W'(slice_addr);
      ctu.src_slot = SRC_SLOT_W'($urandom_range(0, 3));
      ctu.recon_slot = 1'($urandom_range(0, 1));
      @(negedge clk);
      ctu_start = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);

      // Every block of the CTU once, so the decision pass finds its edges.
      // Every third CTU does it as 4x4 TUs in z-order, one a cycle, so a
      // TU's left or top neighbour is often the command just before it.
      if (n % 3 == 2) begin
        for (int c = 0; c < 3; c++) begin
          for (int z = 0; z < ((c == 0) ? 256 : 64); z++) begin
            int bx;
            int by;
            bx = 0;
            by = 0;
            for (int i = 0; i < 4; i++) begin
              bx |= ((z >> (2 * i)) & 1) << i;
              by |= ((z >> (2 * i + 1)) & 1) << i;
            end
            issue_tu_chained(c, 2, bx, by, $urandom_range(0, 34), 0);
          end
        end
      end else begin
        for (int q = 0; q < 4; q++)
        issue_tu_chained(0, 5, (q % 2) * 8, (q / 2) * 8, $urandom_range(0, 34), 0);
        for (int c = 1; c < 3; c++)
        for (int q = 0; q < 4; q++)
        issue_tu_chained(c, 4, (q % 2) * 4, (q / 2) * 4, $urandom_range(0, 34), 0);
      end

      for (int t = 0; t < TUS_PER_CTU; t++) begin
        int comp;
        int log2n;
        int span;
        comp  = ($urandom_range(0, 9) < 6) ? 0 : $urandom_range(1, 2);
        log2n = (comp == 0) ? $urandom_range(2, 5) : $urandom_range(2, 4);
        span  = ((comp == 0) ? 16 : 8) >> (log2n - 2);
        issue_tu(comp, log2n, $urandom_range(0, span - 1) << (log2n - 2), $urandom_range(0, span - 1
                 ) << (log2n - 2), $urandom_range(0, 34), $urandom_range(0, 1), ($urandom_range(0, 7
                 ) == 0) ? $urandom_range(1, 3) : 0);
      end
      cmd_valid = 1'b0;
      repeat (PRED_LAT + 2) @(negedge clk);
      if (expected.size() != 0) begin
        $error("bench %0d: %0d blocks missing", BENCH, expected.size());
        failed++;
        expected.delete();
      end
      // Abort while a TU is in flight: no block leaves after the abort cycle,
      // and the unit is idle once jr_recon drops its busy flag
      if (n == CTUS / 4) begin
        fork
          issue_tu(0, 5, 0, 0, $urandom_range(0, 34), 1, 0);
          begin
            repeat (17) @(negedge clk);
            abort   = 1'b1;
            nb_busy = 1'b0;
          end
        join_any
        disable fork;
        cmd_valid = 1'b0;
        @(negedge clk);
        abort = 1'b0;
        expected.delete();
        repeat (PRED_LAT + 2) begin
          if (blk_valid || !idle) begin
            $error("bench %0d: block out or busy after an abort", BENCH);
            failed++;
          end
          @(negedge clk);
        end
        nb_busy = 1'b1;
      end
      // Reset while a TU is in flight; the next CTU starts in the first
      // cycle after reset
      if (n == CTUS / 3) begin
        fork
          issue_tu(0, 5, 0, 0, $urandom_range(0, 34), 1, 0);
          begin
            repeat (17) @(negedge clk);
            rst_n = 1'b0;
          end
        join_any
        disable fork;
        cmd_valid = 1'b0;
        expected.delete();
        repeat (3) @(negedge clk);
        if (blk_valid) begin
          $error("bench %0d: block out during reset", BENCH);
          failed++;
        end
        rst_n = 1'b1;
        just_reset = 1'b1;
      end
      if (n == CTUS / 2) begin
        nb_busy = 1'b0;
        @(negedge clk);
        if (!idle) begin
          $error("bench %0d: not idle when drained", BENCH);
          failed++;
        end
        nb_busy = 1'b1;
      end
    end

    // Strong filtering at every bit depth the build runs, and substitution
    strong8 = pred_strong_count(BENCH, 8);
    strong10 = pred_strong_count(BENCH, 10);
    substituted = pred_substitute_count(BENCH);
    $display("bench %0d: strong-filtered TUs %0d at 8 bits and %0d at 10, %0d substituted samples",
             BENCH, strong8, strong10, substituted);
    if (strong8 == 0 || (BIT_DEPTH > 8 && strong10 == 0) || substituted == 0) begin
      $display("bench %0d: strong filter or substitution not exercised", BENCH);
      failed++;
    end

    // Every mode at every size, component class and pass
    for (int a = 0; a < 2; a++) begin
      for (int b = 2; b <= ((a == 0) ? 5 : 4); b++) begin
        for (int m = 0; m < 35; m++) begin
          for (int p = 0; p < 2; p++) begin
            if (hit[a][b][m][p] == 0) begin
              $display("bench %0d: not covered: chroma %0d size %0d mode %0d recon %0d", BENCH, a,
                       1 << b, m, p);
              failed++;
            end
          end
        end
      end
    end
    if (short_blocks == 0) begin
      $display("bench %0d: no 4x4 TU took the short path", BENCH);
      failed++;
    end
    done = 1'b1;
  end

endmodule
