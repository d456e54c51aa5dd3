// Rough mode decision unit testbench
module tb_rmd;
  timeunit 1ns; timeprecision 100ps;

  import jr_pkg::*;

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;
  parameter int RDO_CAND = 3;

  localparam int CTU_CYCLES = 4096;
  localparam longint WATCHDOG = 4_000_000;

  import "DPI-C" function void rmd_model_picture(
    input int w,
    input int h,
    input int bd,
    input int seed,
    input int kind
  );
  import "DPI-C" function int rmd_model_sample(
    input int x,
    input int y
  );
  import "DPI-C" function int rmd_model_ctu(
    input int cx,
    input int cy,
    input int qp,
    input int keep
  );
  import "DPI-C" function int rmd_model_cand(
    input int pu,
    input int k
  );
  import "DPI-C" function int rmd_model_satd_ctu();
  import "DPI-C" function int rmd_model_satd_qg(input int i);
  import "DPI-C" function int rmd_model_ctus_w();
  import "DPI-C" function int rmd_model_ctus_h();

  logic                                               clk;
  logic                                               rst_n;
  jr_cfg_t                                            cfg;
  logic                                               frame_start;
  logic                                               abort;
  logic                                               in_valid;
  logic                                               in_ready;
  jr_ctu_desc_t                                       in_desc;
  logic                                               src_rd_en;
  logic         [      SRC_SLOT_W-1:0]                src_rd_slot;
  logic         [      SRC_ADDR_W-1:0]                src_rd_addr;
  logic         [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] src_rd_data;
  logic                                               out_valid;
  logic                                               out_ready;
  jr_ctu_desc_t                                       out_desc;
  logic         [                31:0]                satd_ctu;
  logic         [      QG_PER_CTU-1:0][         23:0] satd_qg;
  logic                                               cand_rd_en;
  logic                                               cand_rd_slot;
  logic         [        PU_IDX_W-1:0]                cand_rd_pu;
  logic         [        RDO_CAND-1:0][   MODE_W-1:0] cand_rd_modes;
  logic                                               cand_release;
  logic                                               idle;

  int                                                 passed = 0;
  int                                                 failed = 0;

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && failed != 0) $fatal(1, "stopped at the first mismatch");
  end

  int                                                 seed = 1;
  longint                                             cycle = 0;

  jr_rmd #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .RDO_CAND     (RDO_CAND)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_frame_start  (frame_start),
      .i_abort        (abort),
      .i_desc_valid   (in_valid),
      .o_desc_ready   (in_ready),
      .i_desc         (in_desc),
      .o_src_rd_en    (src_rd_en),
      .o_src_rd_slot  (src_rd_slot),
      .o_src_rd_addr  (src_rd_addr),
      .i_src_rd_data  (src_rd_data),
      .o_desc_valid   (out_valid),
      .i_desc_ready   (out_ready),
      .o_desc         (out_desc),
      .o_satd_ctu     (satd_ctu),
      .o_satd_qg      (satd_qg),
      .i_cand_rd_en   (cand_rd_en),
      .i_cand_rd_slot (cand_rd_slot),
      .i_cand_rd_pu   (cand_rd_pu),
      .o_cand_rd_modes(cand_rd_modes),
      .i_cand_release (cand_release),
      .o_idle         (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // Lane beats. A prediction lane never puts out more slots than have entered it. Slots
  // in flight at a reset or an abort are dropped, so the counts start again there.
  localparam int ANGULAR_LANES = jr_rmd_pkg::LANE_DIR;

  logic [ANGULAR_LANES:0] lane_in;
  logic [ANGULAR_LANES:0] lane_out;
  int                     lane_entered[ANGULAR_LANES+1];
  int                     lane_left   [ANGULAR_LANES+1];

  for (genvar l = 0; l < ANGULAR_LANES; l++) begin : g_lane_probe
    assign lane_in[l]  = dut.g_lane[l].u_lane.i_valid;
    assign lane_out[l] = dut.g_lane[l].u_lane.o_valid;
  end
  assign lane_in[ANGULAR_LANES]  = dut.u_lane_dir.i_valid;
  assign lane_out[ANGULAR_LANES] = dut.u_lane_dir.o_valid;

  always @(posedge clk) begin
    for (int l = 0; l <= ANGULAR_LANES; l++) begin
      if (!rst_n || abort) begin
        lane_entered[l] = 0;
        lane_left[l] = 0;
      end else begin
        if (lane_in[l]) lane_entered[l]++;
        if (lane_out[l]) lane_left[l]++;
        if (lane_left[l] > lane_entered[l])
          check(1'b0, $sformatf(
                "lane %0d: %0d beats out for %0d in", l, lane_left[l], lane_entered[l]));
      end
    end
  end

  // Source store: four slots of 8x4 luma tiles, one cycle read latency
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] store[SRC_SLOTS][128];

  always @(posedge clk) begin
    if (src_rd_en) begin
      src_rd_data <= store[src_rd_slot][src_rd_addr[6:0]];
    end
  end

  task automatic fill_slot(input int slot, input int cx, input int cy);
    for (int ty = 0; ty < 16; ty++) begin
      for (int tx = 0; tx < 8; tx++) begin
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 8; c++) begin
            store[slot][ty*8+tx][r*8+c] =
                BIT_DEPTH'(rmd_model_sample(cx * 64 + tx * 8 + c, cy * 64 + ty * 4 + r));
          end
        end
      end
    end
  endtask

  // Frame state shared by the producer and the consumer
  int frame_qp;
  int frame_ctus;
  int ctus_w;
  bit slot_busy[SRC_SLOTS];
  int ready_pct;
  int gap_max;
  int release_delay;
  bit back_to_back;
  int outputs_seen;
  longint last_out_cycle;
  jr_ctu_desc_t out_queue[$];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      out_queue.push_back(out_desc);
      check(!idle, "idle with a descriptor out");
      // With the input kept full and no backpressure, CTUs leave 4,096 cycles apart
      if (outputs_seen > 0 && back_to_back) begin
        check(cycle - last_out_cycle == CTU_CYCLES, $sformatf(
              "CTU %0d took %0d cycles", out_desc.addr, cycle - last_out_cycle));
      end
      outputs_seen++;
      last_out_cycle = cycle;
    end
  end

  // A CTU that finds the stage idle, its accept more than 32 cycles after the previous
  // output appeared, must appear within 4,096 cycles and the top-level allowance of 32
  localparam int IDLE_ALLOWANCE = 32;
  longint accept_cycle[int];
  longint last_new_out = -1;
  logic   out_shown_r = 1'b0;
  int     idle_starts = 0;
  longint idle_latency_max = 0;

  always @(posedge clk) begin
    if (!rst_n || abort || frame_start) begin
      accept_cycle.delete();
      last_new_out = -1;
      out_shown_r <= 1'b0;
    end else begin
      if (in_valid && in_ready) accept_cycle[int'(in_desc.addr)] = cycle;
      if (out_valid && !out_shown_r && accept_cycle.exists(int'(out_desc.addr))) begin
        longint start;
        start = accept_cycle[int'(out_desc.addr)];
        if (last_new_out < 0 || start - last_new_out > IDLE_ALLOWANCE) begin
          idle_starts++;
          if (cycle - start > idle_latency_max) idle_latency_max = cycle - start;
          check(cycle - start <= CTU_CYCLES + IDLE_ALLOWANCE, $sformatf(
                "CTU %0d found the stage idle and took %0d cycles", out_desc.addr, cycle - start));
        end
        last_new_out = cycle;
      end
      out_shown_r <= out_valid && !out_ready;
    end
  end

  // Output: random ready
  always @(negedge clk) begin
    out_ready <= ($urandom_range(0, 99) < ready_pct);
  end

  task automatic producer();
    for (int a = 0; a < frame_ctus; a++) begin
      int slot;
      slot = -1;
      while (slot < 0) begin
        for (int s = 0; s < SRC_SLOTS; s++) begin
          if (!slot_busy[s] && slot < 0) slot = s;
        end
        if (slot < 0) @(negedge clk);
      end
      slot_busy[slot] = 1'b1;
      fill_slot(slot, a % ctus_w, a / ctus_w);
      in_desc = '0;
      in_desc.tag = cfg.tag;
      in_desc.addr = CTU_ADDR_W'(a);
      in_desc.x = CTU_COORD_W'(a % ctus_w);
      in_desc.y = CTU_COORD_W'(a / ctus_w);
      in_desc.first_in_slice = (a == 0);
      in_desc.last_in_slice = (a == frame_ctus - 1);
      in_desc.last_in_frame = (a == frame_ctus - 1);
      in_desc.src_slot = SRC_SLOT_W'(slot);
      in_desc.recon_slot = 1'(a);
      in_valid = 1'b1;
      forever begin
        bit taken;
        #1;
        taken = in_ready;
        @(negedge clk);
        if (taken) break;
      end
      in_valid = 1'b0;
      if (gap_max > 0) repeat ($urandom_range(0, gap_max)) @(negedge clk);
    end
  endtask

  task automatic consumer();
    for (int a = 0; a < frame_ctus; a++) begin
      jr_ctu_desc_t d;
      int cx;
      int cy;
      while (out_queue.size() == 0) @(negedge clk);
      d = out_queue.pop_front();
      check(d.addr == CTU_ADDR_W'(a), $sformatf("CTU order: got %0d, expected %0d", d.addr, a));
      cx = a % ctus_w;
      cy = a / ctus_w;
      check(d.x == CTU_COORD_W'(cx) && d.y == CTU_COORD_W'(cy), "descriptor passed through");
      check(rmd_model_ctu(cx, cy, frame_qp, RDO_CAND) == 0, $sformatf(
            "CTU (%0d,%0d) taken by the model", cx, cy));
      check_satd(d, cx, cy);
      read_candidates(d, cx, cy);
      if (release_delay > 0)
        repeat ($urandom_range(release_delay / 2, release_delay)) @(negedge clk);
      @(negedge clk);
      cand_release = 1'b1;
      @(negedge clk);
      cand_release = 1'b0;
      slot_busy[d.src_slot] = 1'b0;
    end
  endtask

  // SATD values were captured with the descriptor
  logic [31:0] satd_ctu_seen[$];
  logic [QG_PER_CTU-1:0][23:0] satd_qg_seen[$];

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      satd_ctu_seen.push_back(satd_ctu);
      satd_qg_seen.push_back(satd_qg);
    end
  end

  task automatic check_satd(input jr_ctu_desc_t d, input int cx, input int cy);
    logic [31:0] s_ctu;
    logic [QG_PER_CTU-1:0][23:0] s_qg;
    s_ctu = satd_ctu_seen.pop_front();
    s_qg  = satd_qg_seen.pop_front();
    check(s_ctu == 32'(rmd_model_satd_ctu()), $sformatf(
          "CTU (%0d,%0d) satd_ctu %0d, expected %0d", cx, cy, s_ctu, rmd_model_satd_ctu()));
    for (int q = 0; q < QG_PER_CTU; q++) begin
      check(s_qg[q] == 24'(rmd_model_satd_qg(q)), $sformatf(
            "CTU (%0d,%0d) satd_qg[%0d] %0d, expected %0d", cx, cy, q, s_qg[q], rmd_model_satd_qg(q)
            ));
    end
  endtask

  task automatic read_candidates(input jr_ctu_desc_t d, input int cx, input int cy);
    int mismatches;
    mismatches = 0;
    @(negedge clk);
    for (int pu = 0; pu <= PU_PER_CTU; pu++) begin
      if (pu > 0) begin
        bit ok;
        ok = 1'b1;
        for (int k = 0; k < RDO_CAND; k++) begin
          if (int'(cand_rd_modes[k]) != rmd_model_cand(pu - 1, k)) ok = 1'b0;
        end
        if (!ok) begin
          mismatches++;
          if (mismatches <= 4) begin
            $display("CTU (%0d,%0d) PU %0d: got %0d %0d, expected %0d %0d", cx, cy, pu - 1,
                     cand_rd_modes[0], cand_rd_modes[1], rmd_model_cand(pu - 1, 0), rmd_model_cand(
                     pu - 1, 1));
          end
        end
        check(ok, $sformatf(
              "CTU (%0d,%0d) PU %0d candidates", cx, cy, pu - 1));
      end
      if (pu < PU_PER_CTU) begin
        cand_rd_en   = 1'b1;
        cand_rd_slot = d.cand_slot;
        cand_rd_pu   = PU_IDX_W'(pu);
      end else begin
        cand_rd_en = 1'b0;
      end
      @(negedge clk);
    end
  endtask

  task automatic run_frame(input int w, input int h, input int bd, input int qp, input int kind,
                           input int readiness, input int gap, input bit timed);
    if (BIT_DEPTH == 8) bd = 8;
    rmd_model_picture(w, h, bd, seed, kind);
    frame_qp = qp;
    ctus_w = rmd_model_ctus_w();
    frame_ctus = ctus_w * rmd_model_ctus_h();
    ready_pct = readiness;
    gap_max = gap;
    back_to_back = timed;
    outputs_seen = 0;
    for (int s = 0; s < SRC_SLOTS; s++) slot_busy[s] = 1'b0;
    $display("frame %0dx%0d, bit depth %0d, QP %0d, content %0d", w, h, bd, qp, kind);
    @(negedge clk);
    check(idle, "idle between frames");
    cfg.tag = cfg.tag + 1'b1;
    cfg.pic_w = PIC_DIM_W'(w);
    cfg.pic_h = PIC_DIM_W'(h);
    cfg.fmt_p010 = (bd == 10);
    cfg.qp = QP_W'(qp);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    fork
      producer();
      consumer();
    join
    repeat (4) @(negedge clk);
    check(idle, "idle after the last CTU");
  endtask

  // Abort or reset in the middle of a frame; the next frame must run clean
  task automatic abort_frame(input int w, input int h, input int qp, input int after,
                             input bit by_reset);
    rmd_model_picture(w, h, 8, seed, 0);
    frame_qp = qp;
    ctus_w = rmd_model_ctus_w();
    frame_ctus = ctus_w * rmd_model_ctus_h();
    ready_pct = 100;
    gap_max = 0;
    back_to_back = 1'b0;
    outputs_seen = 0;
    for (int s = 0; s < SRC_SLOTS; s++) slot_busy[s] = 1'b0;
    $display("frame %0dx%0d %s after %0d cycles", w, h, by_reset ? "reset" : "abort", after);
    @(negedge clk);
    cfg.tag = cfg.tag + 1'b1;
    cfg.pic_w = PIC_DIM_W'(w);
    cfg.pic_h = PIC_DIM_W'(h);
    cfg.fmt_p010 = 1'b0;
    cfg.qp = QP_W'(qp);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    fork
      begin
        fork
          producer();
          consumer();
        join
      end
      begin
        repeat (after) @(negedge clk);
      end
    join_any
    disable fork;
    if (by_reset) rst_n = 1'b0;
    else abort = 1'b1;
    in_valid = 1'b0;
    cand_rd_en = 1'b0;
    cand_release = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    abort = 1'b0;
    out_queue.delete();
    satd_ctu_seen.delete();
    satd_qg_seen.delete();
    @(negedge clk);
    check(idle && !out_valid && !in_ready, "idle after abort");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg = '0;
    frame_start = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    in_desc = '0;
    cand_rd_en = 1'b0;
    cand_rd_slot = 1'b0;
    cand_rd_pu = '0;
    cand_release = 1'b0;
    ready_pct = 100;
    release_delay = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(idle && !out_valid && !in_ready, "idle after reset");

    run_frame(128, 128, 10, 32, 0, 100, 0, 1'b1);
    run_frame(200, 120, 8, 22, 3, 100, 0, 1'b1);
    run_frame(136, 72, 10, 37, 1, 40, 300, 1'b0);
    run_frame(64, 136, 8, 27, 2, 70, 0, 1'b0);
    // Stage 2 holds both candidate slots for longer than a CTU
    release_delay = 9000;
    run_frame(192, 64, 10, 17, 3, 100, 0, 1'b0);
    release_delay = 0;
    abort_frame(192, 128, 30, 6000, 1'b0);
    run_frame(256, 64, 10, 12, 1, 100, 0, 1'b1);
    abort_frame(128, 64, 30, 4200, 1'b0);
    abort_frame(128, 128, 27, 9000, 1'b1);
    run_frame(72, 80, 10, 45, 0, 100, 0, 1'b1);

    // Full-width pictures reach the far end of the line buffer; they take
    // minutes, so they run only with +wide
    if ($test$plusargs("wide")) begin
      run_frame(MAX_PIC_WIDTH, 72, 10, 32, 3, 100, 0, 1'b1);
    end

    check(idle_starts > 0, "a CTU found the stage idle");
    $display("CTUs that found the stage idle %0d, longest from accept to output %0d cycles",
             idle_starts, idle_latency_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end
endmodule
