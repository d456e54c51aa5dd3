// Unit testbench for jr_rdo: rate-control, candidate, datapath, ring, coder and
// loop-filter models around the stage-2 control, checked against the C reference
module tb_rdo;
  import jr_pkg::*;

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;
  parameter int RDO_CAND = 3;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int WORD_U32 = 10;

  import "DPI-C" function void ref_config(
    input int pic_w,
    input int pic_h,
    input int slice_qp,
    input int qg_depth,
    input int bit_depth,
    input int seed,
    input int rough_only,
    input int rdo_cand
  );
  import "DPI-C" function void ref_set_ctx(
    input int ctx  [NUM_CTX],
    input int sdh,
    input int ts_en
  );
  import "DPI-C" function int ref_sse2(
    input int addr,
    input int comp,
    input int log2,
    input int x4,
    input int y4,
    input int mode,
    input int qp,
    input int recon
  );
  import "DPI-C" function int ref_cand_mode(
    input int addr,
    input int pu,
    input int k
  );
  import "DPI-C" function int ref_qg_qp(
    input int addr,
    input int idx16
  );
  import "DPI-C" function void ref_levels(
    input int addr,
    input int comp,
    input int log2,
    input int x4,
    input int y4,
    input int cg,
    input int mode,
    input int qp,
    output bit [255:0] lvl
  );
  import "DPI-C" function int ref_sse(
    input int addr,
    input int comp,
    input int x4,
    input int y4
  );
  import "DPI-C" function int ref_ctu(
    input int tag,
    input int addr,
    input int x,
    input int y,
    input int slice_addr,
    input int first_in_slice,
    input int last_in_slice,
    input int last_in_frame,
    input int pass1,
    input int minimal,
    input int ctu_qp,
    input int qps[16]
  );
  import "DPI-C" function void ref_word(
    input int i,
    output bit [319:0] w
  );
  import "DPI-C" function int ref_num_cus();
  import "DPI-C" function void ref_allow_config(
    input int sao_luma,
    input int sao_chroma,
    input int byte_limit,
    input int bd10,
    input int init[NUM_CTX]
  );
  import "DPI-C" function void ref_cu(
    input int i,
    output bit [127:0] w
  );

  import "DPI-C" function longint ref_rate(
    input int comp,
    input int log2,
    input int mode,
    input int ts,
    input int lv[1024],
    input int ctx[NUM_CTX],
    input int sdh,
    input int ts_en
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int seed = 1;
  int passed = 0;
  int failed = 0;

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) $fatal(1, "stopped at the first mismatch");
  end

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    failed++;
    $display("FAIL @%0d: %s", cycle, msg);
  endtask

  // DUT
  jr_cfg_t cfg;
  logic frame_start = 1'b0;
  logic abort = 1'b0;
  logic desc_valid = 1'b0;
  logic desc_ready;
  jr_ctu_desc_t desc_in;
  jr_qp_set_t qp_set;
  logic cand_rd_en;
  logic cand_rd_slot;
  logic [PU_IDX_W-1:0] cand_rd_pu;
  logic [RDO_CAND-1:0][MODE_W-1:0] cand_rd_modes;
  logic cand_release;
  logic fb_valid = 1'b0;
  jr_fb_t fb;
  jr_ctx_set_t fb_ctx;
  logic ctu_start;
  jr_ctu_desc_t ctu;
  logic cmd_valid;
  jr_blk_cmd_t cmd;
  logic cg_valid = 1'b0;
  jr_blk_cmd_t cg_cmd;
  logic [15:0][COEF_W-1:0] cg_lvl;
  logic tu_done_valid = 1'b0;
  jr_blk_cmd_t tu_done_cmd;
  logic [31:0] tu_sse;
  logic blk_done_valid = 1'b0;
  jr_blk_cmd_t blk_done_cmd;
  logic keep_valid;
  logic keep;
  logic cu_valid;
  jr_rec_cu_t cu;
  logic commit;
  logic rollback;

  // Same-depth edge copy: one cycle per edge block of each decided PU, in order
  logic sd_best_valid;
  jr_pred_pkg::jr_sd_best_t sd_best;
  logic sd_done;
  int sd_count;
  int sd_queue[$];

  always_ff @(posedge clk) begin
    sd_done <= 1'b0;
    if (!rst_n) begin
      sd_count <= 0;
      sd_queue.delete();
    end else begin
      if (sd_best_valid) sd_queue.push_back(2 * (1 << (int'(sd_best.log2_size) - 2)));
      if (sd_count > 1) begin
        sd_count <= sd_count - 1;
      end else begin
        if (sd_count == 1) sd_done <= 1'b1;
        if (sd_queue.size() > 0) sd_count <= sd_queue.pop_front();
        else sd_count <= 0;
      end
    end
  end
  logic ring_wr_en;
  logic [RING_AW-1:0] ring_wr_addr;
  logic [RING_W-1:0] ring_wr_data;
  logic ring_commit;
  logic [RING_AW:0] ring_commit_ptr;
  logic [RING_AW:0] ring_rd_ptr = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  jr_ctu_desc_t out_desc;
  logic recon_release = 1'b0;
  logic idle;

  jr_rdo #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .RDO_CAND     (RDO_CAND)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_frame_start    (frame_start),
      .i_abort          (abort),
      .i_desc_valid     (desc_valid),
      .o_desc_ready     (desc_ready),
      .i_desc           (desc_in),
      .i_qp_set         (qp_set),
      .o_cand_rd_en     (cand_rd_en),
      .o_cand_rd_slot   (cand_rd_slot),
      .o_cand_rd_pu     (cand_rd_pu),
      .i_cand_rd_modes  (cand_rd_modes),
      .o_cand_release   (cand_release),
      .i_fb_valid       (fb_valid),
      .i_fb             (fb),
      .i_fb_ctx         (fb_ctx),
      .o_ctu_start      (ctu_start),
      .o_ctu            (ctu),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .i_cg_valid       (cg_valid),
      .i_cg_cmd         (cg_cmd),
      .i_cg_lvl         (cg_lvl),
      .i_tu_done_valid  (tu_done_valid),
      .i_tu_done_cmd    (tu_done_cmd),
      .i_tu_sse         (tu_sse),
      .i_blk_done_valid (blk_done_valid),
      .i_blk_done_cmd   (blk_done_cmd),
      .o_keep_valid     (keep_valid),
      .o_keep           (keep),
      .o_cu_valid       (cu_valid),
      .o_cu             (cu),
      .o_commit         (commit),
      .o_rollback       (rollback),
      .o_sd_best_valid  (sd_best_valid),
      .o_sd_best        (sd_best),
      .i_sd_done        (sd_done),
      .o_ring_wr_en     (ring_wr_en),
      .o_ring_wr_addr   (ring_wr_addr),
      .o_ring_wr_data   (ring_wr_data),
      .o_ring_commit    (ring_commit),
      .o_ring_commit_ptr(ring_commit_ptr),
      .i_ring_rd_ptr    (ring_rd_ptr),
      .o_desc_valid     (out_valid),
      .i_desc_ready     (out_ready),
      .o_desc           (out_desc),
      .i_recon_release  (recon_release),
      .o_idle           (idle)
  );

  // Frame under test
  int pic_w;
  int pic_h;
  int ctus_x;
  int ctus_y;
  int num_ctus;
  int slice_ctus;
  int coder_delay;

  // Candidate store: the slot holds the address of the CTU it was written for
  int slot_addr[2];

  always_ff @(posedge clk) begin
    if (cand_rd_en) begin
      for (int k = 0; k < RDO_CAND; k++) begin
        cand_rd_modes[k] <= MODE_W'(ref_cand_mode(slot_addr[cand_rd_slot], int'(cand_rd_pu), k));
      end
    end else begin
      cand_rd_modes <= 'x;
    end
  end

  // Datapath: in-order pipeline with a per-size latency
  typedef struct {
    longint due;
    jr_blk_cmd_t cmd;
  } blk_t;

  blk_t cg_q[$];
  blk_t done_q[$];
  longint last_out = 0;
  int cur_addr;
  int lat_extra;

  function automatic int tu_latency(input logic [2:0] log2_size);
    case (log2_size)
      3'd2: return 14 + lat_extra;
      3'd3: return 26 + lat_extra;
      3'd4: return 66 + lat_extra;
      default: return 226 + lat_extra;
    endcase
  endfunction

  // Neighbour check written from the z-scan availability rule: every reference
  // sample inside the CTU that precedes the TU in z-scan order must be reconstructed
  bit done_map[3][16][16];
  int tus_issued;
  int rollbacks;
  int keeps;

  function automatic int zs(input int x, input int y);
    int z = 0;
    for (int b = 0; b < 4; b++) begin
      z |= ((x >> b) & 1) << (2 * b);
      z |= ((y >> b) & 1) << (2 * b + 1);
    end
    return z;
  endfunction

  task automatic check_neighbours(input jr_blk_cmd_t c);
    int dim;
    int n;
    int x;
    int y;
    int lim_x;
    int lim_y;
    int sx;
    int sy;
    int step;
    dim = (c.comp == COMP_Y) ? 16 : 8;
    n = 1 << (c.log2_size - 2);
    x = c.x4;
    y = c.y4;
    step = (c.comp == COMP_Y) ? 4 : 8;
    lim_x = (pic_w + 7) / 8 * 8 - ctu.x * 64;
    lim_y = (pic_h + 7) / 8 * 8 - ctu.y * 64;
    lim_x = (lim_x >= 64) ? dim : lim_x / step;
    lim_y = (lim_y >= 64) ? dim : lim_y / step;
    // Left column from above-left down to below-left, then the top row to above-right
    for (int k = -1; k < 2 * n; k++) begin
      sx = x - 1;
      sy = y + k;
      if (sx >= 0 && sy >= 0 && sy < dim && sx < lim_x && sy < lim_y && zs(sx, sy) < zs(x, y)) begin
        if (!done_map[c.comp][sy][sx])
          fail($sformatf("TU comp %0d at (%0d,%0d) issued before (%0d,%0d)", c.comp, x, y, sx, sy));
      end
    end
    for (int k = 0; k < 2 * n; k++) begin
      sx = x + k;
      sy = y - 1;
      if (sy >= 0 && sx < dim && sx < lim_x && sy < lim_y && zs(sx, sy) < zs(x, y)) begin
        if (!done_map[c.comp][sy][sx])
          fail($sformatf("TU comp %0d at (%0d,%0d) issued before (%0d,%0d)", c.comp, x, y, sx, sy));
      end
    end
  endtask

  always @(posedge clk) begin
    if (ctu_start || rollback) begin
      if (rollback) rollbacks++;
      done_map = '{default: '0};
      tus_issued = 0;
      keeps = 0;
      if (ctu_start) cur_addr = int'(ctu.addr);
    end
    if (cmd_valid) begin
      blk_t b;
      if (!cmd.recon && cfg.rough_only) fail("decision-pass command in a rough-only frame");
      if (!cmd.recon && minimal_of[cur_addr]) fail("decision-pass command in a minimal CTU");
      if (cmd.blk == 0 && cmd.recon) begin
        check_neighbours(cmd);
        tus_issued++;
      end
      b.cmd = cmd;
      b.due = cycle + tu_latency(cmd.log2_size);
      if (b.due <= last_out) b.due = last_out + 1;
      last_out = b.due;
      cg_q.push_back(b);
    end
    if (keep_valid) begin
      keeps++;
      if (keep == minimal_of[cur_addr]) begin
        fail($sformatf("CTU %0d: residual verdict %0d, minimal %0d", cur_addr, keep,
                       minimal_of[cur_addr]));
      end
    end
  end

  // Levels, block completions and TU results
  always @(posedge clk) begin
    bit [255:0] lvl;
    cg_valid <= 1'b0;
    blk_done_valid <= 1'b0;
    tu_done_valid <= 1'b0;
    if (cg_q.size() > 0 && cg_q[0].due <= cycle) begin
      blk_t b;
      b = cg_q.pop_front();
      ref_levels(cur_addr, int'(b.cmd.comp), int'(b.cmd.log2_size), int'(b.cmd.x4), int'(b.cmd.y4),
                 int'(b.cmd.blk), int'(b.cmd.mode), int'(b.cmd.qp), lvl);
      cg_valid <= 1'b1;
      cg_cmd   <= b.cmd;
      cg_lvl   <= lvl;
      rate_collect(b.cmd, lvl);
      b.due = cycle + 3 + lat_extra % 3;
      done_q.push_back(b);
    end
    if (done_q.size() > 0 && done_q[0].due <= cycle) begin
      blk_t b;
      int   n;
      int   bx;
      int   by;
      b  = done_q.pop_front();
      n  = 1 << (b.cmd.log2_size - 2);
      bx = int'(b.cmd.x4) + int'(b.cmd.blk) % n;
      by = int'(b.cmd.y4) + int'(b.cmd.blk) / n;
      blk_done_valid <= 1'b1;
      blk_done_cmd   <= b.cmd;
      if (b.cmd.recon) done_map[b.cmd.comp][by][bx] = 1'b1;
      if (int'(b.cmd.blk) == n * n - 1) begin
        tu_done_valid <= 1'b1;
        tu_done_cmd <= b.cmd;
        tu_sse <= 32'(ref_sse2(
            cur_addr,
            int'(b.cmd.comp),
            int'(b.cmd.log2_size),
            int'(b.cmd.x4),
            int'(b.cmd.y4),
            int'(b.cmd.mode),
            int'(b.cmd.qp),
            int'(b.cmd.recon)
        ));
      end
    end
  end

  // Rate estimator, checked on the same CG stream with its own context states
  jr_ctx_set_t rate_ctx;
  int rate_ctx_int[NUM_CTX];
  logic rate_sdh;
  logic rate_ts_en;
  logic rate_valid;
  logic [4:0] rate_tag;
  logic rate_recon;
  logic rate_cbf;
  logic [31:0] rate_bits;
  int tb_lv[1024];
  longint rate_exp[$];
  int rate_checked;

  initial begin
    burst = 1'b0;
    burst_valid = 1'b0;
  end

  jr_rate u_rate (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_ctx     (rate_ctx),
      .i_sdh_en  (rate_sdh),
      .i_ts_en   (rate_ts_en),
      .i_cg_valid(burst ? burst_valid : cg_valid),
      .i_cg_cmd  (burst ? burst_cmd : cg_cmd),
      .i_cg_lvl  (burst ? burst_lvl : cg_lvl),
      .o_valid   (rate_valid),
      .o_tag     (rate_tag),
      .o_recon   (rate_recon),
      .o_cbf     (rate_cbf),
      .o_bits    (rate_bits)
  );

  task automatic rate_collect(input jr_blk_cmd_t c, input bit [255:0] lvl);
    int n;
    int m;
    n = 1 << c.log2_size;
    m = n / 4;
    for (int p = 0; p < 16; p++) begin
      tb_lv[((int'(c.blk)/m)*4+p/4)*n+(int'(c.blk)%m)*4+p%4] = int'($signed(lvl[16*p+:16]));
    end
    if (int'(c.blk) == m * m - 1) begin
      rate_exp.push_back(ref_rate(
                         int'(c.comp),
                         int'(c.log2_size),
                         int'(c.mode),
                         int'(c.ts),
                         tb_lv,
                         rate_ctx_int,
                         int'(rate_sdh),
                         int'(rate_ts_en)
                         ));
    end
  endtask

  always @(posedge clk) begin
    if (rate_valid) begin
      longint want;
      if (rate_exp.size() == 0) begin
        fail("rate result without a TB");
      end else begin
        want = rate_exp.pop_front();
        if (longint'(rate_bits) != want || rate_cbf != (want != 0)) begin
          fail($sformatf(
               "rate of TB %0d: got %0d cbf %0d, expected %0d",
               rate_checked,
               rate_bits,
               rate_cbf,
               want
               ));
        end else begin
          passed++;
        end
      end
      rate_checked++;
    end
  end

  // Dense stream of random TBs straight into the estimator, one CG per cycle
  bit burst;
  logic burst_valid;
  jr_blk_cmd_t burst_cmd;
  logic [15:0][COEF_W-1:0] burst_lvl;

  task automatic rate_burst(input int tbs);
    burst = 1'b1;
    new_rate_contexts();
    for (int t = 0; t < tbs; t++) begin
      jr_blk_cmd_t c;
      int m;
      c = '0;
      c.comp = 2'($urandom % 3);
      c.log2_size = 3'(2 + $urandom % ((c.comp == COMP_Y) ? 4 : 3));
      if ($urandom % 3 == 0) c.log2_size = 3'd2;
      c.mode = MODE_W'($urandom % 35);
      c.ts = (c.log2_size == 3'd2) ? 1'($urandom) : 1'b0;
      c.tag = 5'(t);
      m = 1 << (c.log2_size - 2);
      for (int b = 0; b < m * m; b++) begin
        bit [255:0] lvl;
        c.blk = 6'(b);
        ref_levels(t, int'(c.comp), int'(c.log2_size), b, 0, 0, int'(c.mode), 30 + t % 7, lvl);
        @(negedge clk);
        burst_valid = 1'b1;
        burst_cmd   = c;
        burst_lvl   = lvl;
        rate_collect(c, lvl);
      end
    end
    @(negedge clk);
    burst_valid = 1'b0;
    repeat (300) @(negedge clk);
    burst = 1'b0;
  endtask

  task automatic new_rate_contexts();
    for (int c = 0; c < NUM_CTX; c++) begin
      rate_ctx_int[c] = $urandom % 128;
      rate_ctx[c] = CTX_STATE_W'(rate_ctx_int[c]);
    end
    rate_sdh   = 1'($urandom);
    rate_ts_en = 1'($urandom);
  endtask

  // Expected CU records, computed when the CTU starts
  int exp_words;
  int exp_cus;
  int cu_seen;
  jr_rec_cu_t cu_q[$];

  always @(posedge clk) begin
    if (ctu_start) begin
      int qps[16];
      int snap[NUM_CTX];
      for (int i = 0; i < 16; i++) qps[i] = int'(qp_of[ctu.addr][i]);
      // Lag 3 within the slice, initial states for the first three CTUs
      for (int c = 0; c < NUM_CTX; c++) begin
        if (int'(ctu.addr) - int'(ctu.slice_addr) >= 3)
          snap[c] = int'(fb_ctx_of[int'(ctu.addr)-3][c]);
        else snap[c] = int'(init_ctx[c]);
      end
      ref_set_ctx(snap, int'(cfg.sdh_en), int'(cfg.ts_en));
      exp_words = ref_ctu(
        int'(ctu.tag),
        int'(ctu.addr),
        int'(ctu.x),
        int'(ctu.y),
        int'(ctu.slice_addr),
        int'(ctu.first_in_slice),
        int'(ctu.last_in_slice),
        int'(ctu.last_in_frame),
        int'(ctu.pass1),
        int'(minimal_of[ctu.addr]),
        int'(ctu_qp_of[ctu.addr]),
        qps
      );
      exp_cus = ref_num_cus();
      if (int'(ctu.addr) - 3 >= int'(ctu.slice_addr) && fb_sent <= int'(ctu.addr) - 3) begin
        fail($sformatf(
             "CTU %0d started before the feedback of CTU %0d", ctu.addr, int'(ctu.addr) - 3));
      end
    end
    // CUs sent before a rollback are discarded by the recon side, so check at commit
    if (rollback) cu_q.delete();
    if (cu_valid) cu_q.push_back(cu);
    if (commit) begin
      bit [127:0] w;
      cu_seen = cu_q.size();
      if (cu_seen != exp_cus)
        fail($sformatf("CTU %0d: %0d CUs sent, expected %0d", cur_addr, cu_seen, exp_cus));
      for (int i = 0; i < cu_q.size() && i < exp_cus; i++) begin
        ref_cu(i, w);
        if (w[99:0] != 100'(cu_q[i])) begin
          fail($sformatf("CTU %0d CU %0d: got %h expected %h", cur_addr, i, 100'(cu_q[i]), w[99:0]
               ));
        end
      end
      cu_q.delete();
    end
  end

  // Ring and coder models
  logic [RING_W-1:0] ring[RING_DEPTH];
  logic [RING_AW:0] seen_ptr = '0;
  int ctus_committed;
  int fb_sent;
  longint fb_due[$];
  int fb_addr_q[$];
  int words_q[$];

  always @(posedge clk) begin
    if (ring_wr_en) ring[ring_wr_addr] <= ring_wr_data;
  end

  always @(posedge clk) begin
    if (ring_commit) begin
      int n;
      bit [319:0] w;
      bit ok;
      n  = int'(ring_commit_ptr - seen_ptr) & ((1 << (RING_AW + 1)) - 1);
      ok = 1'b1;
      if (n != exp_words) begin
        fail($sformatf("CTU %0d: %0d words, expected %0d", cur_addr, n, exp_words));
        ok = 1'b0;
      end
      for (int i = 0; i < n && i < exp_words; i++) begin
        ref_word(i, w);
        if (ring[(int'(seen_ptr)+i)%RING_DEPTH] != w[RING_W-1:0]) begin
          if (ok)
            fail($sformatf(
                 "CTU %0d word %0d: got %h expected %h",
                 cur_addr,
                 i,
                 ring[(int'(seen_ptr)+i)%RING_DEPTH],
                 w[RING_W-1:0]
                 ));
          ok = 1'b0;
        end
      end

      if (keeps != tus_issued) begin
        fail($sformatf("CTU %0d: %0d keeps for %0d TUs", cur_addr, keeps, tus_issued));
        ok = 1'b0;
      end
      if (ok) passed++;
      seen_ptr = ring_commit_ptr;
      ctus_committed++;
      fb_due.push_back(cycle + coder_delay + ($urandom % 200));
      fb_addr_q.push_back(cur_addr);
      words_q.push_back(n);
    end
  end

  // The coder frees the words and reports its contexts some time later, in order
  always @(posedge clk) begin
    fb_valid <= 1'b0;
    if (fb_due.size() > 0 && fb_due[0] <= cycle) begin
      void'(fb_due.pop_front());
      fb_valid <= 1'b1;
      fb.tag <= cfg.tag;
      fb.addr <= CTU_ADDR_W'(fb_addr_q[0]);
      fb.bits <= '0;
      fb.bin_count <= '0;
      fb.cycles <= '0;
      fb_ctx <= fb_ctx_of[fb_addr_q[0]];
      void'(fb_addr_q.pop_front());
      ring_rd_ptr <= ring_rd_ptr + (RING_AW + 1)'(words_q.pop_front());
      fb_sent++;
    end
  end

  // Loop-filter model: takes descriptors in order and frees recon slots later
  int next_out;
  int lf_hold = 0;
  longint release_due[$];

  always @(posedge clk) begin
    recon_release <= 1'b0;
    out_ready <= ($urandom % 4) != 0;
    if (out_valid && out_ready) begin
      if (int'(out_desc.addr) != next_out)
        fail($sformatf("CTU %0d handed to the loop filter, expected %0d", out_desc.addr, next_out));
      next_out++;
      release_due.push_back(cycle + 50 + ($urandom % 400) + lf_hold);
    end
    // Abort resets the loop filter too, so its recon slots are simply dropped
    if (abort) release_due.delete();
    if (release_due.size() > 0 && release_due[0] <= cycle) begin
      void'(release_due.pop_front());
      recon_release <= 1'b1;
    end
  end

  // Coder context states per CTU and the initial states for the slice QP
  jr_ctx_set_t fb_ctx_of[int];
  jr_ctx_set_t init_ctx;
  logic init_start = 1'b0;
  logic init_busy;
  logic init_busy_d = 1'b0;
  jr_ctx_set_t init_out;

  jr_ctx_init u_init (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(init_start),
      .i_qp   (cfg.qp),
      .o_busy (init_busy),
      .o_ctx  (init_out)
  );

  always @(posedge clk) begin
    init_busy_d <= init_busy;
    if (init_busy_d && !init_busy) init_ctx <= init_out;
  end

  // Rate-control model
  logic [QG_PER_CTU-1:0][QP_W-1:0] qp_of[4096];
  logic [QP_W-1:0] ctu_qp_of[4096];
  // Every fourth CTU of a decided frame, from CTU 3, is handed over as minimal
  bit minimal_of[4096];

  task automatic run_frame(input int w, input int h, input int qp, input int qg_depth,
                           input int slices, input int delay, input int tag, input bit rough = 1'b1,
                           input int abort_at = -1);
    bit aborted;
    int slice_addr;
    int max_cycles;
    aborted = 1'b0;
    pic_w = w;
    pic_h = h;
    ctus_x = (w + 63) / 64;
    ctus_y = (h + 63) / 64;
    num_ctus = ctus_x * ctus_y;
    slice_ctus = slices;
    coder_delay = delay;
    next_out = 0;
    fb_sent = 0;
    ctus_committed = 0;
    ref_config(w, h, qp, qg_depth, BIT_DEPTH, seed * 131 + tag, int'(rough), RDO_CAND);
    new_rate_contexts();
    cfg = '0;
    // The reference decides every candidate, so the work limit is left open
    cfg.work_budget = '1;
    cfg.tag = FRAME_TAG_W'(tag);
    cfg.pic_w = PIC_DIM_W'(w);
    cfg.pic_h = PIC_DIM_W'(h);
    cfg.qp = QP_W'(qp);
    cfg.qg_depth = 2'(qg_depth);
    cfg.rough_only = rough;
    cfg.sdh_en = 1'($urandom);
    cfg.ts_en = 1'($urandom);
    cfg.fmt_p010 = (BIT_DEPTH == 10);
    // SAO and the byte limit reach stage 2 only through the bound's fixed charges
    cfg.sao_luma = 1'($urandom);
    cfg.sao_chroma = 1'($urandom);
    cfg.slice_bytes = ($urandom % 2) ? 16'd1400 : '0;
    for (int a = 0; a < ((w + 63) / 64) * ((h + 63) / 64); a++) begin
      for (int c = 0; c < NUM_CTX; c++) fb_ctx_of[a][c] = CTX_STATE_W'($urandom % 128);
    end
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    repeat (80) @(posedge clk);
    begin
      int init[NUM_CTX];
      for (int c = 0; c < NUM_CTX; c++) init[c] = int'(init_ctx[c]);
      ref_allow_config(int'(cfg.sao_luma), int'(cfg.sao_chroma), int'(cfg.slice_bytes != 0),
                       int'(BIT_DEPTH == 10), init);
    end
    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    @(posedge clk);
    if (idle) fail("idle during a frame");
    slice_addr = 0;
    for (int a = 0; a < num_ctus; a++) begin
      if (slices != 0 && a % slices == 0) slice_addr = a;
      for (int i = 0; i < 16; i++) qp_of[a][i] = QP_W'(ref_qg_qp(a, i));
      ctu_qp_of[a] = QP_W'(ref_qg_qp(a, 0));
      minimal_of[a] = !rough && (a % 4 == 3);
      if (verbose) $display("%0d: present CTU %0d", cycle, a);
      repeat ($urandom % 20) @(posedge clk);
      desc_in <= '0;
      desc_in.tag <= FRAME_TAG_W'(tag);
      desc_in.addr <= CTU_ADDR_W'(a);
      desc_in.x <= CTU_COORD_W'(a % ctus_x);
      desc_in.y <= CTU_COORD_W'(a / ctus_x);
      desc_in.slice_addr <= CTU_ADDR_W'(slice_addr);
      desc_in.first_in_slice <= (a == slice_addr);
      desc_in.last_in_slice <= (a == num_ctus - 1) || (slices != 0 && (a + 1) % slices == 0);
      desc_in.last_in_frame <= (a == num_ctus - 1);
      desc_in.cand_slot <= a[0];
      qp_set.ctu_qp <= ctu_qp_of[a];
      qp_set.qg_qp <= qp_of[a];
      qp_set.allowance <= '1;
      qp_set.minimal <= minimal_of[a];
      desc_valid <= 1'b1;
      // jr_rmd fills the candidate slot before handing the CTU on
      slot_addr[a%2] = a;
      // Sample the handshake mid-cycle to stay clear of the clock edge
      @(negedge clk);
      while (!desc_ready) @(negedge clk);
      @(posedge clk);
      #1 desc_valid = 1'b0;
      // The slot is rewritten only after stage 2 released it
      // Abort in the middle of a CTU, then let the datapath drain as the frame end would
      if (a == abort_at) begin
        repeat (300) @(posedge clk);
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        aborted = 1'b1;
        @(posedge clk);
        if (!idle) fail("not idle after abort");
        while (cg_q.size() > 0 || done_q.size() > 0) @(posedge clk);
        break;
      end
      while (ctus_committed < a) @(posedge clk);
    end
    max_cycles = 0;
    while (!idle) @(posedge clk);
    while (fb_due.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (!aborted && next_out != num_ctus)
      fail($sformatf("%0d of %0d CTUs reached the loop filter", next_out, num_ctus));
    $display("frame %0dx%0d qp %0d qg depth %0d slices %0d: %0d CTUs, last CTU %0d cycles", w, h,
             qp, qg_depth, slices, num_ctus, dut.last_ctu_cycles_r);
  endtask

  // Every decision-pass chroma TU of a CTU (component, size, place and mode) goes out once.
  // A rollback starts the count again, because the decision may then revisit its 32x32 CUs.
  bit chroma_tried[int];
  int chroma_checked;

  always @(posedge clk) begin
    if (ctu_start || rollback) chroma_tried.delete();
    if (cmd_valid && !cmd.recon && cmd.comp != 2'd0 && cmd.blk == 6'd0) begin
      int key;
      key = ((int'(cmd.comp) * 8 + int'(cmd.log2_size)) * 256 + int'(cmd.x4) * 16 + int'(cmd.y4))
          * 64 + int'(cmd.mode);
      if (chroma_tried.exists(key))
        fail($sformatf(
             "chroma TU comp %0d log2 %0d at %0d,%0d mode %0d tried twice in CTU %0d",
             cmd.comp,
             cmd.log2_size,
             cmd.x4,
             cmd.y4,
             cmd.mode,
             cur_addr
             ));
      chroma_tried[key] = 1'b1;
      chroma_checked++;
    end
  end

  // Progress trace
  bit verbose;

  always @(posedge clk) begin
    if (verbose && ctu_start) $display("%0d: start CTU %0d", cycle, ctu.addr);
    if (verbose && commit) $display("%0d: commit", cycle);
    if (verbose && (cycle % 20000) == 0)
      $display(
          "%0d: state %0d walk %0d room %0d slots %0d desc %0d active %0d rd %0d commit %0d",
          cycle,
          dut.state_r,
          dut.u_walk.state_r,
          dut.ring_room,
          dut.slots_used_r,
          desc_valid,
          dut.frame_active_r,
          ring_rd_ptr,
          ring_commit_ptr
      );
    if (verbose && cmd_valid && cmd.blk == 0)
      $display(
          "%0d: TU comp %0d log2 %0d at %0d,%0d mode %0d",
          cycle,
          cmd.comp,
          cmd.log2_size,
          cmd.x4,
          cmd.y4,
          cmd.mode
      );
  end

  // Decision timeline, printed with +verbose
  longint t_start;
  logic [3:0] ready_d;

  always @(posedge clk) begin
    if (ctu_start) t_start = cycle;
    ready_d <= dut.dec_quad_ready;
    if (verbose && dut.dec_quad_ready != ready_d)
      $display("  +%0d quadrants ready %b", cycle - t_start, dut.dec_quad_ready);
    if (verbose && dut.dec_win64) $display("  +%0d 64x64 CU wins", cycle - t_start);
  end

  // Stalls the test must reach: ring full, lag-3 feedback missing, recon slots taken.
  // The control states are compared by value (0 idle, 1 waiting for the context
  // snapshot) because the simulator cannot reach the enum through the hierarchy.
  int ring_waits;
  int fb_waits;
  int slot_waits;

  always @(posedge clk) begin
    if (desc_valid && dut.state_r == 3'd0 && dut.frame_active_r && !dut.ring_room) ring_waits++;
    if (dut.state_r == 3'd1 && !dut.ctx_ready) fb_waits++;
    if (desc_valid && dut.state_r == 3'd0 && dut.slots_used_r == 2'd2) slot_waits++;
  end

  // Datapath occupancy per CTU, printed with +verbose
  int busy_dec;
  int busy_rec;

  always @(posedge clk) begin
    if (ctu_start) begin
      busy_dec = 0;
      busy_rec = 0;
    end
    if (cmd_valid && cmd.recon) busy_rec++;
    if (cmd_valid && !cmd.recon) busy_dec++;
    if (verbose && commit)
      $display("CTU %0d: decision blocks %0d, recon blocks %0d", cur_addr, busy_dec, busy_rec);
  end

  // Datapath use per CTU and quadrant, printed with +verbose
  jr_tb_s2_profile u_s2_profile (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (dut.start_pulse),
      .i_done      (dut.run_done),
      .i_tag       (dut.desc_r.tag),
      .i_addr      (dut.desc_r.addr),
      .i_dec_valid (dut.dec_cmd_valid),
      .i_dec_cmd   (dut.dec_cmd),
      .i_walk_valid(dut.walk_cmd_valid),
      .i_walk_cmd  (dut.walk_cmd),
      .i_quad_ready(dut.dec_quad_ready)
  );

  // Idle datapath cycles of a decided CTU by what the issue side waits for, printed with
  // +verbose. The states are compared by value (3 is the run of the CTU, and the issue
  // side's 3 is the wait for the next PU).
  int idle_none_ready;
  int idle_window_full;
  int idle_held_back;
  int idle_other;
  bit idle_counted;

  always @(posedge clk) begin
    if (ctu_start) begin
      idle_counted     = 0;
      idle_none_ready  = 0;
      idle_window_full = 0;
      idle_held_back   = 0;
      idle_other       = 0;
    end else if (dut.state_r == 3'd3 && dut.ctu_decided && !cmd_valid) begin
      idle_counted = 1;
      if (dut.u_dec.u_issue.istate_r != 4'd3) idle_other++;
      else if (dut.u_dec.u_issue.u_pick.flight_count_r != 2'(jr_pred_pkg::SD_CONTEXTS))
        idle_none_ready++;
      else if (dut.u_dec.u_issue.u_pick.ready_r != '0) idle_held_back++;
      else idle_window_full++;
    end
  end

  // CTU cycle measurement
  int max_ctu_cycles = 0;

  always @(posedge clk) begin
    if (commit) begin
      // The register updates on this edge
      #1
      if (int'(dut.last_ctu_cycles_r) > max_ctu_cycles)
        max_ctu_cycles = int'(dut.last_ctu_cycles_r);
      if (verbose)
        $display(
            "CTU %0d: %0d cycles, rollbacks so far %0d, CUs %0d",
            cur_addr,
            dut.last_ctu_cycles_r,
            rollbacks,
            cu_seen
        );
      if (verbose && idle_counted)
        $display(
            "CTU %0d: idle with no PU ready %0d, with the window full %0d, holding back a ready PU %0d, other %0d",
            cur_addr,
            idle_none_ready,
            idle_window_full,
            idle_held_back,
            idle_other
        );
      if (verbose)
        $display(
            "CTU %0d: stage-2 use %s",
            cur_addr,
            u_s2_profile.line(
                int'(dut.desc_r.tag) * 8192 + cur_addr
            )
        );
    end
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    verbose   = $test$plusargs("verbose");
    lat_extra = seed % 5;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!idle) fail("not idle after reset");
    run_frame(64, 64, 32, 0, 0, 100, 0);
    run_frame(200, 120, 27, 1, 0, 300, 1);
    run_frame(416, 240, 22, 2, 5, 8000, 2);
    run_frame(136, 200, 37, 1, 3, 50, 3);
    // A slow loop filter holds both recon slots
    lf_hold = 3000;
    run_frame(256, 72, 51, 2, 1, 4000, 0);
    lf_hold = 0;
    run_frame(192, 128, 30, 1, 0, 100, 3, 1'b0, 2);
    run_frame(64, 64, 32, 0, 0, 100, 1, 1'b0);
    run_frame(200, 120, 27, 1, 0, 300, 2, 1'b0);
    run_frame(136, 200, 37, 2, 3, 50, 3, 1'b0);
    run_frame(256, 128, 22, 1, 5, 500, 0, 1'b0);
    rate_burst(3000);
    $display("max stage-2 CTU cycles %0d, %0d TB rates checked, %0d rollbacks", max_ctu_cycles,
             rate_checked, rollbacks);
    if (rate_exp.size() != 0) fail("rate results missing");
    $display("stall cycles: ring %0d, lag-3 feedback %0d, recon slots %0d", ring_waits, fb_waits,
             slot_waits);
    if (ring_waits == 0 || fb_waits == 0 || slot_waits == 0) fail("a stall case was never reached");
    $display("%0d decision-pass chroma TUs checked for repeats", chroma_checked);
    if (chroma_checked == 0) fail("no decision-pass chroma TU was checked");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rdo failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_rdo: watchdog");
  end
endmodule
