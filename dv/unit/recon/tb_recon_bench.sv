// One jr_recon build: a picture of CTUs with random partitions, keep verdicts,
// rollbacks and decision-pass TUs, checked against a model of the picture
module tb_recon_bench #(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096,
    parameter int CTU_ROWS = 2,
    parameter int PIC_WIDTH = MAX_PIC_WIDTH,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);
  import jr_pkg::*;
  import jr_pred_pkg::*;

  localparam int CG_DELAY = 6;
  localparam int PIC_W = PIC_WIDTH;
  localparam int PIC_H = CTU_ROWS * 64;
  localparam int CPR = PIC_W / 64;

  import "DPI-C" function longint recon_expected(
    input int bd,
    input int cb_offset,
    input int cr_offset,
    input int comp,
    input int log2n,
    input int qpy,
    input int ts,
    input int levels[1024],
    input int pred[1024],
    input int src[1024],
    output int rec[1024]
  );

  typedef struct {
    jr_blk_cmd_t cmd;
    logic [31:0] sse;
  } tu_done_t;

  logic rst_n;
  jr_cfg_t cfg;
  logic frame_start;
  logic ctu_start;
  jr_ctu_desc_t ctu;
  logic blk_valid;
  jr_blk_cmd_t blk_cmd;
  logic [15:0][BIT_DEPTH-1:0] blk_pred;
  logic [15:0][BIT_DEPTH-1:0] blk_src;
  logic keep_valid;
  logic keep;
  logic cu_valid;
  jr_rec_cu_t cu;
  logic commit;
  logic rollback;
  logic tu_done_valid;
  jr_blk_cmd_t tu_done_cmd;
  logic [31:0] tu_sse;
  logic blk_done_valid;
  jr_blk_cmd_t blk_done_cmd;
  logic nb_rd_en;
  logic [1:0] nb_rd_comp;
  logic [3:0] nb_rd_x4;
  logic [3:0] nb_rd_y4;
  logic [REF_SIDE:0][BIT_DEPTH-1:0] nb_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] nb_left;
  logic nb_busy;
  logic lf_rd_en;
  logic lf_rd_slot;
  logic [REC_ADDR_W-1:0] lf_rd_addr;
  logic [15:0][BIT_DEPTH-1:0] lf_rd_data;
  logic [63:0][QP_W-1:0] qpy_map;
  logic [255:0][1:0] edge_map;
  logic idle;
  logic abort;

  // CG side: the block stream delayed by CG_DELAY cycles
  logic [CG_DELAY:1] cg_valid_r;
  jr_blk_cmd_t cg_cmd_r[CG_DELAY:1];
  logic [15:0][COEF_W-1:0] cg_lvl_r[CG_DELAY:1];
  logic [CG_DELAY:1] cg_keep_valid_r;
  logic [CG_DELAY:1] cg_keep_r;
  logic [15:0][COEF_W-1:0] lvl_in;
  logic late_keep;
  logic keep_valid_early;
  logic keep_early;

  // Picture model
  int final_plane[3][PIC_H][PIC_W];
  int cur[3][64][64];
  bit written[3][64][64];
  int expect_qpy[64];
  bit [1:0] expect_edges[256];
  int ctu_x;
  int ctu_y;
  int bd;
  longint cycle;

  // Expected results
  tu_done_t tu_expect[$];
  jr_blk_cmd_t blk_expect[$];
  logic [15:0][BIT_DEPTH-1:0] rec_expect[$];
  logic [31:0] sse_acc;

  // Earliest reference reads. Three cycles after a block is reported done,
  // as soon as the walker and jr_pred could read it, we read the position to
  // its right or below it and check the block's own edge samples there.
  typedef struct packed {
    logic                      valid;
    logic                      below;
    logic [1:0]                comp;
    logic [3:0]                x4;
    logic [3:0]                y4;
    logic [3:0][BIT_DEPTH-1:0] samples;
  } early_read_t;

  localparam int EARLY_ISSUE = 3;
  localparam int EARLY_CHECK = EARLY_ISSUE + NB_LAT;

  early_read_t early_r[EARLY_CHECK:1];
  early_read_t early_new;
  int early_checks = 0;
  int forwarded = 0;
  logic rd_en;
  logic [1:0] rd_comp;
  logic [3:0] rd_x4;
  logic [3:0] rd_y4;

  // A read of the tasks below takes the port from an early read
  always_comb begin
    rd_en   = nb_rd_en || early_r[EARLY_ISSUE].valid;
    rd_comp = nb_rd_en ? nb_rd_comp : early_r[EARLY_ISSUE].comp;
    rd_x4   = nb_rd_en ? nb_rd_x4 : early_r[EARLY_ISSUE].x4;
    rd_y4   = nb_rd_en ? nb_rd_y4 : early_r[EARLY_ISSUE].y4;
  end

  jr_recon #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_frame_start   (frame_start),
      .i_abort         (abort),
      .i_ctu_start     (ctu_start),
      .i_ctu           (ctu),
      .i_blk_valid     (blk_valid),
      .i_blk_cmd       (blk_cmd),
      .i_blk_pred      (blk_pred),
      .i_blk_src       (blk_src),
      .i_cg_valid      (cg_valid_r[CG_DELAY]),
      .i_cg_cmd        (cg_cmd_r[CG_DELAY]),
      .i_cg_lvl        (cg_lvl_r[CG_DELAY]),
      .i_keep_valid    (keep_valid),
      .i_keep          (keep),
      .i_cu_valid      (cu_valid),
      .i_cu            (cu),
      .i_commit        (commit),
      .i_rollback      (rollback),
      .i_sd_best_valid (1'b0),
      .i_sd_best       ('0),
      .o_sd_done       (),
      .o_tu_done_valid (tu_done_valid),
      .o_tu_done_cmd   (tu_done_cmd),
      .o_tu_sse        (tu_sse),
      .o_blk_done_valid(blk_done_valid),
      .o_blk_done_cmd  (blk_done_cmd),
      .i_nb_rd_en      (rd_en),
      .i_nb_rd_sd      (1'b0),
      .i_nb_rd_level   (2'd0),
      .i_nb_rd_comp    (rd_comp),
      .i_nb_rd_x4      (rd_x4),
      .i_nb_rd_y4      (rd_y4),
      .o_nb_rd_top     (nb_top),
      .o_nb_rd_left    (nb_left),
      .o_nb_busy       (nb_busy),
      .i_lf_rd_en      (lf_rd_en),
      .i_lf_rd_slot    (lf_rd_slot),
      .i_lf_rd_addr    (lf_rd_addr),
      .o_lf_rd_data    (lf_rd_data),
      .o_lf_qpy_map    (qpy_map),
      .o_lf_edge_map   (edge_map),
      .o_idle          (idle)
  );

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Keep verdicts go out with the TU's first block, or with its first CG
  assign keep_valid = late_keep ? cg_keep_valid_r[CG_DELAY] : keep_valid_early;
  assign keep = late_keep ? cg_keep_r[CG_DELAY] : keep_early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cg_valid_r <= '0;
      cg_keep_valid_r <= '0;
    end else begin
      cg_valid_r <= {cg_valid_r[CG_DELAY-1:1], blk_valid};
      cg_keep_valid_r <= {cg_keep_valid_r[CG_DELAY-1:1], keep_valid_early};
    end
    cg_keep_r   <= {cg_keep_r[CG_DELAY-1:1], keep_early};
    cg_cmd_r[1] <= blk_cmd;
    cg_lvl_r[1] <= lvl_in;
    for (int s = 2; s <= CG_DELAY; s++) begin
      cg_cmd_r[s] <= cg_cmd_r[s-1];
      cg_lvl_r[s] <= cg_lvl_r[s-1];
    end
  end

  // Results in order
  always_ff @(posedge clk) begin
    early_new = '0;
    if (blk_done_valid) begin
      if (blk_expect.size() == 0) begin
        $display("unexpected block done");
        failed++;
      end else begin
        jr_blk_cmd_t e;
        logic [15:0][BIT_DEPTH-1:0] rec;
        e   = blk_expect.pop_front();
        rec = rec_expect.pop_front();
        if (e !== blk_done_cmd) begin
          $display("block done mismatch");
          failed++;
        end else begin
          int width;
          int bx;
          int by;
          int last;
          passed++;
          width = 1 << (e.log2_size - 2);
          bx = int'(e.x4) + int'(e.blk) % width;
          by = int'(e.y4) + int'(e.blk) / width;
          last = (e.comp == 0) ? 15 : 7;
          early_new.comp = e.comp;
          early_new.below = (bx == last) || (by != last && $urandom_range(0, 1) == 1);
          early_new.valid = !(bx == last && by == last);
          if (early_new.below) begin
            early_new.x4 = 4'(bx);
            early_new.y4 = 4'(by + 1);
            for (int c = 0; c < 4; c++) early_new.samples[c] = rec[12+c];
          end else begin
            early_new.x4 = 4'(bx + 1);
            early_new.y4 = 4'(by);
            for (int r = 0; r < 4; r++) early_new.samples[r] = rec[r*4+3];
          end
        end
      end
    end

    // Early reads in flight; one that meets a task's read is dropped
    if (!rst_n || abort) begin
      early_r <= '{default: '0};
    end else begin
      early_r[1] <= early_new;
      for (int s = 2; s <= EARLY_CHECK; s++) early_r[s] <= early_r[s-1];
      if (early_r[EARLY_ISSUE].valid && nb_rd_en) early_r[EARLY_ISSUE+1].valid <= 1'b0;
    end
    if (dut.u_nb.rd_valid_r && (dut.u_nb.u_edges.g_forward.row_now ||
        dut.u_nb.u_edges.g_forward.col_now || dut.u_nb.u_edges.g_forward.row_held_r ||
        dut.u_nb.u_edges.g_forward.col_held_r)) begin
      forwarded++;
    end
    if (early_r[EARLY_CHECK].valid) begin
      early_read_t q;
      q = early_r[EARLY_CHECK];
      early_checks++;
      for (int i = 0; i < 4; i++) begin
        if ((q.below ? nb_top[i+1] : nb_left[i]) !== q.samples[i]) begin
          $display("early read comp %0d x4 %0d y4 %0d sample %0d: %0d expected %0d", q.comp, q.x4,
                   q.y4, i, q.below ? nb_top[i+1] : nb_left[i], q.samples[i]);
          failed++;
        end else begin
          passed++;
        end
      end
    end
    if (tu_done_valid) begin
      if (tu_expect.size() == 0) begin
        $display("unexpected TU done");
        failed++;
      end else begin
        tu_done_t e;
        e = tu_expect.pop_front();
        if (e.cmd !== tu_done_cmd || e.sse !== tu_sse) begin
          $display("TU done mismatch: comp %0d x4 %0d y4 %0d sse %0d expected %0d", e.cmd.comp,
                   e.cmd.x4, e.cmd.y4, tu_sse, e.sse);
          failed++;
        end else begin
          passed++;
        end
      end
    end
  end

  function automatic int sample_max();
    return (1 << bd) - 1;
  endfunction

  // TBs taken by each inverse lane
  int lane_tbs[2] = '{0, 0};
  int direct_blocks = 0;
  always @(posedge clk) begin
    if (dut.u_itx.u_small.i_valid && dut.u_itx.u_small.i_cmd.blk == '0) lane_tbs[0]++;
    if (dut.u_itx.u_large.i_valid && dut.u_itx.u_large.i_cmd.blk == '0) lane_tbs[1]++;
    if (dut.u_itx.o_direct) direct_blocks++;
  end

  // One TU, blocks on consecutive cycles; the model is updated as it is sent
  task automatic send_tu(input int comp, input int log2n, input int x4, input int y4,
                         input int recon, input logic keep_tu);
    int n;
    int width;
    int qp;
    int mode;
    int ts;
    int levels[1024];
    int kept[1024];
    int pred[1024];
    int src[1024];
    int rec[1024];
    logic [31:0] sse;
    n = 1 << log2n;
    width = n / 4;
    qp = $urandom_range(0, 51);
    mode = $urandom_range(0, 34);
    ts = (log2n == 2 && $urandom_range(0, 3) == 0) ? 1 : 0;

    // Mostly sparse levels, now and then large ones that saturate
    for (int i = 0; i < n * n; i++) begin
      case ($urandom_range(
          0, 19
      ))
        0: levels[i] = $urandom_range(0, 4000) - 2000;
        1, 2, 3: levels[i] = $urandom_range(0, 40) - 20;
        default: levels[i] = 0;
      endcase
    end

    // Predictions often at either end of the range
    for (int i = 0; i < n * n; i++) begin
      case ($urandom_range(
          0, 3
      ))
        0: pred[i] = 0;
        1: pred[i] = sample_max();
        default: pred[i] = $urandom_range(0, sample_max());
      endcase
      src[i] = $urandom_range(0, sample_max());
    end

    // A TU of the reconstruction pass that is not kept goes back to its prediction
    for (int i = 0; i < n * n; i++) kept[i] = (recon && !keep_tu) ? 0 : levels[i];
    sse = 32'(recon_expected(
        bd,
        int'(cfg.cb_qp_offset),
        int'(cfg.cr_qp_offset),
        comp,
        log2n,
        qp,
        ts,
        kept,
        pred,
        src,
        rec
    ));

    for (int b = 0; b < width * width; b++) begin
      jr_blk_cmd_t c;
      int bx;
      int by;
      bx = x4 + b % width;
      by = y4 + b / width;
      c = '0;
      c.recon = 1'(recon);
      c.comp = 2'(comp);
      c.log2_size = 3'(log2n);
      c.x4 = 4'(x4);
      c.y4 = 4'(y4);
      c.blk = 6'(b);
      c.mode = 6'(mode);
      c.qp = 6'(qp);
      c.ts = 1'(ts);
      c.tag = 4'($urandom);
      for (int i = 0; i < 16; i++) begin
        int pos;
        pos = ((b / width) * 4 + i / 4) * n + (b % width) * 4 + i % 4;
        blk_pred[i] = BIT_DEPTH'(pred[pos]);
        blk_src[i] = BIT_DEPTH'(src[pos]);
        lvl_in[i] = COEF_W'(levels[pos]);
        if (recon) begin
          cur[comp][by*4+i/4][bx*4+i%4] = rec[pos];
          written[comp][by*4+i/4][bx*4+i%4] = 1'b1;
        end
      end
      if (recon) begin
        logic [15:0][BIT_DEPTH-1:0] rec_block;
        for (int i = 0; i < 16; i++) rec_block[i] = BIT_DEPTH'(cur[comp][by*4+i/4][bx*4+i%4]);
        rec_expect.push_back(rec_block);
      end
      blk_valid = 1'b1;
      blk_cmd = c;
      keep_valid_early = recon && (b == 0);
      keep_early = keep_tu;
      if (recon) blk_expect.push_back(c);
      if (b == width * width - 1) tu_expect.push_back('{c, sse});
      @(negedge clk);
    end
    blk_valid = 1'b0;
    keep_valid_early = 1'b0;
    if (recon && comp == 0) begin
      for (int i = 0; i < width; i++) begin
        expect_edges[(y4+i)*16+x4][0] = 1'b1;
        expect_edges[y4*16+x4+i][1]   = 1'b1;
      end
    end
  endtask

  task automatic send_cu(input int x8, input int y8, input int log2_m3);
    int qpy;
    qpy = $urandom_range(0, 51);
    cu = '0;
    cu.x8 = 3'(x8);
    cu.y8 = 3'(y8);
    cu.log2_size_m3 = 2'(log2_m3);
    cu.qpy = QP_W'(qpy);
    cu_valid = 1'b1;
    @(negedge clk);
    cu_valid = 1'b0;
    for (int y = 0; y < (1 << log2_m3); y++) begin
      for (int x = 0; x < (1 << log2_m3); x++) begin
        expect_qpy[(y8+y)*8+x8+x] = qpy;
      end
    end
  endtask

  // A decision-pass TU now and then, anywhere in the CTU
  task automatic maybe_decision_tu();
    if ($urandom_range(0, 3) == 0) begin
      int comp;
      int log2n;
      int span;
      comp  = $urandom_range(0, 2);
      log2n = (comp == 0) ? $urandom_range(2, 5) : $urandom_range(2, 4);
      span  = ((comp == 0) ? 16 : 8) >> (log2n - 2);
      send_tu(comp, log2n, $urandom_range(0, span - 1) << (log2n - 2), $urandom_range(0, span - 1
              ) << (log2n - 2), 0, 1'b1);
    end
  endtask

  // Coding tree of one CU region in z-order
  task automatic send_tree(input int x8, input int y8, input int log2_m3);
    if (log2_m3 > 0 && (log2_m3 == 3 || $urandom_range(0, 1) == 1)) begin
      int half;
      half = 1 << (log2_m3 - 1);
      send_tree(x8, y8, log2_m3 - 1);
      send_tree(x8 + half, y8, log2_m3 - 1);
      send_tree(x8, y8 + half, log2_m3 - 1);
      send_tree(x8 + half, y8 + half, log2_m3 - 1);
    end else begin
      send_cu(x8, y8, log2_m3);
      maybe_decision_tu();
      if (log2_m3 == 0 && $urandom_range(0, 2) == 0) begin
        for (int q = 0; q < 4; q++) send_tu(0, 2, x8 * 2 + q % 2, y8 * 2 + q / 2, 1, 1'($urandom));
        send_tu(1, 2, x8, y8, 1, 1'($urandom));
        send_tu(2, 2, x8, y8, 1, 1'($urandom));
      end else begin
        send_tu(0, log2_m3 + 3, x8 * 2, y8 * 2, 1, 1'($urandom));
        send_tu(1, log2_m3 + 2, x8, y8, 1, 1'($urandom));
        send_tu(2, log2_m3 + 2, x8, y8, 1, 1'($urandom));
      end
    end
  endtask

  // 64x64 CU: four 32x32 luma TUs, each followed by its chroma TUs
  task automatic send_cu64();
    send_cu(0, 0, 3);
    for (int q = 0; q < 4; q++) begin
      send_tu(0, 5, (q % 2) * 8, (q / 2) * 8, 1, 1'($urandom));
      send_tu(1, 4, (q % 2) * 4, (q / 2) * 4, 1, 1'($urandom));
      send_tu(2, 4, (q % 2) * 4, (q / 2) * 4, 1, 1'($urandom));
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((blk_expect.size() != 0 || tu_expect.size() != 0) && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    repeat (4) @(negedge clk);
    if (blk_expect.size() != 0 || tu_expect.size() != 0) begin
      $display("results missing: %0d blocks, %0d TUs", blk_expect.size(), tu_expect.size());
      failed++;
      blk_expect.delete();
      rec_expect.delete();
      tu_expect.delete();
    end
  endtask

  // Expected reference sample of the current CTU at component position (x, y)
  function automatic bit ref_known(input int comp, input int x, input int y, output int value);
    int size;
    int gx;
    int gy;
    size = (comp == 0) ? 64 : 32;
    if (x >= 0 && y >= 0 && x < size && y < size) begin
      value = cur[comp][y][x];
      return written[comp][y][x];
    end
    if (y >= size || (y >= 0 && x >= size) || x >= 2 * size) return 1'b0;
    gx = ctu_x * size + x;
    gy = ctu_y * size + y;
    if (gx < 0 || gy < 0 || gx >= ((comp == 0) ? PIC_W : PIC_W / 2)) return 1'b0;
    value = final_plane[comp][gy][gx];
    return 1'b1;
  endfunction

  // Neighbour read as jr_pred issues it, checked two cycles later
  task automatic check_nb(input int comp, input int x4, input int y4);
    int value;
    int x0;
    int y0;
    x0 = x4 * 4;
    y0 = y4 * 4;
    nb_rd_en = 1'b1;
    nb_rd_comp = 2'(comp);
    nb_rd_x4 = 4'(x4);
    nb_rd_y4 = 4'(y4);
    @(negedge clk);
    nb_rd_en = 1'b0;
    @(negedge clk);
    if (ref_known(comp, x0 - 1, y0 - 1, value)) begin
      if (int'(nb_top[0]) != value) begin
        $display("corner mismatch comp %0d x4 %0d y4 %0d: %0d expected %0d", comp, x4, y4,
                 nb_top[0], value);
        failed++;
      end else begin
        passed++;
      end
    end
    for (int i = 0; i < REF_SIDE; i++) begin
      if (ref_known(comp, x0 + i, y0 - 1, value)) begin
        if (int'(nb_top[i+1]) != value) begin
          $display("top mismatch comp %0d x4 %0d y4 %0d i %0d: %0d expected %0d", comp, x4, y4, i,
                   nb_top[i+1], value);
          failed++;
        end else begin
          passed++;
        end
      end
      if (ref_known(comp, x0 - 1, y0 + i, value)) begin
        if (int'(nb_left[i]) != value) begin
          $display("left mismatch comp %0d x4 %0d y4 %0d j %0d: %0d expected %0d", comp, x4, y4, i,
                   nb_left[i], value);
          failed++;
        end else begin
          passed++;
        end
      end
    end
  endtask

  // Recon buffer and maps through the loop-filter side
  task automatic check_buffer(input logic slot);
    int mismatches;
    mismatches = 0;
    lf_rd_slot = slot;
    for (int w = 0; w < REC_WORDS; w++) begin
      int comp;
      int bx;
      int by;
      lf_rd_en   = 1'b1;
      lf_rd_addr = REC_ADDR_W'(w);
      @(negedge clk);
      lf_rd_en = 1'b0;
      if (w < 256) begin
        comp = 0;
        bx   = w % 16;
        by   = w / 16;
      end else begin
        comp = (w < 320) ? 1 : 2;
        bx   = (w - ((w < 320) ? 256 : 320)) % 8;
        by   = (w - ((w < 320) ? 256 : 320)) / 8;
      end
      for (int i = 0; i < 16; i++) begin
        if (int'(lf_rd_data[i]) != cur[comp][by*4+i/4][bx*4+i%4]) mismatches++;
      end
    end
    for (int i = 0; i < 64; i++) begin
      if (int'(qpy_map[i]) != expect_qpy[i]) mismatches++;
    end
    for (int i = 0; i < 256; i++) begin
      if (edge_map[i] != expect_edges[i]) mismatches++;
    end
    if (mismatches != 0) begin
      $display("recon buffer or maps: %0d mismatches in CTU (%0d, %0d)", mismatches, ctu_x, ctu_y);
      failed++;
    end else begin
      passed++;
    end
  endtask

  task automatic clear_ctu_model();
    for (int c = 0; c < 3; c++) begin
      for (int y = 0; y < 64; y++) begin
        for (int x = 0; x < 64; x++) begin
          written[c][y][x] = 1'b0;
        end
      end
    end
    for (int i = 0; i < 256; i++) expect_edges[i] = 2'b00;
  endtask

  initial begin
    logic slot;
    logic commit_with_start;
    int   cpr;
    done = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    cfg = '0;
    frame_start = 1'b0;
    abort = 1'b0;
    ctu_start = 1'b0;
    ctu = '0;
    blk_valid = 1'b0;
    blk_cmd = '0;
    blk_pred = '0;
    blk_src = '0;
    lvl_in = '0;
    keep_valid_early = 1'b0;
    keep_early = 1'b0;
    late_keep = 1'b0;
    cu_valid = 1'b0;
    cu = '0;
    commit = 1'b0;
    rollback = 1'b0;
    nb_rd_en = 1'b0;
    nb_rd_comp = '0;
    nb_rd_x4 = '0;
    nb_rd_y4 = '0;
    lf_rd_en = 1'b0;
    lf_rd_slot = 1'b0;
    lf_rd_addr = '0;
    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle || nb_busy) begin
      $display("not idle after reset");
      failed++;
    end

    cfg.pic_w = PIC_DIM_W'(PIC_W);
    cfg.pic_h = PIC_DIM_W'(PIC_H);
    cfg.fmt_p010 = (BIT_DEPTH > 8);
    cfg.cb_qp_offset = 5'($urandom_range(0, 24) - 12);
    cfg.cr_qp_offset = 5'($urandom_range(0, 24) - 12);
    bd = (BIT_DEPTH > 8) ? 10 : 8;

    // A frame cut short by an abort. The levels of the blocks sent before it
    // still arrive, and they must leave no result behind.
    for (int cut = 2; cut <= 26; cut += 8) begin
      int guard;
      frame_start = 1'b1;
      @(negedge clk);
      frame_start = 1'b0;
      ctu = '0;
      ctu_start = 1'b1;
      @(negedge clk);
      ctu_start = 1'b0;
      repeat (TOP_LINE_LOAD_CYCLES) @(negedge clk);
      fork
        send_tu(0, 5, 0, 0, 1, 1'($urandom));
        repeat (cut) @(negedge clk);
      join_any
      disable fork;
      blk_valid = 1'b0;
      keep_valid_early = 1'b0;
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      blk_expect.delete();
      rec_expect.delete();
      tu_expect.delete();
      // The next frame starts only once jr_xfm is idle as well
      repeat (CG_DELAY + 2) @(negedge clk);
      guard = 0;
      while (!idle && guard < 200) begin
        @(negedge clk);
        guard++;
      end
      if (!idle || nb_busy) begin
        $display("not idle 200 cycles after an abort at block %0d", cut);
        failed++;
      end else begin
        passed++;
      end
    end

    // A frame cut short by reset while blocks are in flight
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    ctu = '0;
    ctu_start = 1'b1;
    @(negedge clk);
    ctu_start = 1'b0;
    fork
      send_tu(0, 5, 0, 0, 1, 1'b1);
      begin
        repeat (20) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    blk_expect.delete();
    rec_expect.delete();
    tu_expect.delete();
    repeat (3) @(negedge clk);
    if (blk_done_valid || tu_done_valid) begin
      $display("results during reset");
      failed++;
    end
    rst_n = 1'b1;

    // The new frame starts in the first cycle after reset
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;

    cpr = CPR;
    slot = 1'b0;
    commit_with_start = 1'b0;
    for (int n = 0; n < cpr * CTU_ROWS; n++) begin
      ctu_x = n % cpr;
      ctu_y = n / cpr;
      late_keep = 1'($urandom);
      clear_ctu_model();
      ctu = '0;
      ctu.addr = CTU_ADDR_W'(n);
      ctu.x = CTU_COORD_W'(ctu_x);
      ctu.y = CTU_COORD_W'(ctu_y);
      ctu.recon_slot = slot;
      ctu.last_in_frame = (n == cpr * CTU_ROWS - 1);
      ctu_start = 1'b1;
      @(negedge clk);
      ctu_start = 1'b0;
      commit = 1'b0;
      commit_with_start = 1'($urandom);

      // jr_pred reads references one cycle after a command, and the first
      // command may follow the CTU start at once
      if (commit_with_start) begin
        @(negedge clk);
        check_nb(0, 0, 0);
      end else begin
        repeat (TOP_LINE_LOAD_CYCLES) @(negedge clk);
      end

      // Committed neighbours of the CTU
      for (int k = 0; k < 4; k++) begin
        check_nb(0, 4 * k, 0);
        check_nb(0, 0, 4 * k);
        check_nb(1 + k % 2, 2 * k, 0);
        check_nb(1 + k % 2, 0, 2 * k);
      end

      // Speculative pass now and then, thrown away by a rollback
      if ($urandom_range(0, 4) == 0) begin
        send_tree(0, 0, 3);
        if ($urandom_range(0, 1) == 0) begin
          drain();
          rollback = 1'b1;
          @(negedge clk);
          rollback = 1'b0;
          // Commands issued after the rollback arrive PRED_LAT cycles later
          repeat (PRED_LAT) @(negedge clk);
        end else begin
          // The last PRED_LAT blocks of a speculative TU were commanded
          // before the rollback and reach the unit after it
          fork
            begin
              send_tu(0, 4, 4, 4, 1, 1'($urandom));
              send_tu(0, 3, 8, 4, 1, 1'($urandom));
            end
            begin
              repeat (20 - PRED_LAT) @(negedge clk);
              rollback = 1'b1;
              @(negedge clk);
              rollback = 1'b0;
            end
          join
        end
        clear_ctu_model();
        send_cu64();
      end else begin
        send_tree(0, 0, 3);
      end
      maybe_decision_tu();
      drain();

      // References inside the CTU after its reconstruction
      for (int k = 0; k < 6; k++) begin
        int comp;
        int log2n;
        int span;
        comp  = $urandom_range(0, 2);
        log2n = (comp == 0) ? $urandom_range(2, 5) : $urandom_range(2, 4);
        span  = ((comp == 0) ? 16 : 8) >> (log2n - 2);
        check_nb(comp, $urandom_range(0, span - 1) << (log2n - 2), $urandom_range(0, span - 1
                 ) << (log2n - 2));
      end

      check_buffer(slot);
      commit = 1'b1;
      if (!commit_with_start || n == cpr * CTU_ROWS - 1) begin
        @(negedge clk);
        commit = 1'b0;
      end
      for (int c = 0; c < 3; c++) begin
        int size;
        size = (c == 0) ? 64 : 32;
        for (int y = 0; y < size; y++) begin
          for (int x = 0; x < size; x++) begin
            final_plane[c][ctu_y*size+y][ctu_x*size+x] = cur[c][y][x];
          end
        end
      end
      slot = !slot;
    end

    repeat (20) @(negedge clk);
    if (!idle || nb_busy) begin
      $display("not idle after the frame");
      failed++;
    end else begin
      passed++;
    end
    $display("inverse lanes: %0d TBs small, %0d large, %0d direct 4x4 blocks", lane_tbs[0],
             lane_tbs[1], direct_blocks);
    if (lane_tbs[0] == 0 || lane_tbs[1] == 0 || direct_blocks == 0) begin
      $display("an inverse lane or the direct 4x4 path was never used");
      failed++;
    end
    $display("%0d early reference reads checked, %0d cycles with a forwarded write", early_checks,
             forwarded);
    if (early_checks == 0 || forwarded == 0) begin
      $display("no early reference read, or none that needed a forwarded write");
      failed++;
    end
    done = 1'b1;
  end

endmodule
