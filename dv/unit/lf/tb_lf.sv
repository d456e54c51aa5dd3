// Unit testbench for jr_lf: recon buffer model, AXI write memory, reference model
module tb_lf;
  import jr_pkg::*;

  import "DPI-C" function void lfs_init(
    input int width,
    input int height,
    input int depth,
    input int seed,
    input int qp_min,
    input int qp_max,
    input int extreme_levels
  );
  import "DPI-C" function void lfs_set_minimal(input int address);
  import "DPI-C" function void lfs_filter(
    input int disable_flag,
    input int beta_offset,
    input int tc_offset,
    input int cb_offset,
    input int cr_offset,
    input int sao_luma,
    input int sao_chroma,
    input int pattern,
    input int slice_ctus
  );
  import "DPI-C" function int lfs_rec(
    input int comp,
    input int y,
    input int x
  );
  import "DPI-C" function int lfs_source(
    input int comp,
    input int y,
    input int x
  );
  import "DPI-C" function int lfs_qp(
    input int cx,
    input int cy,
    input int index
  );
  import "DPI-C" function int lfs_edge(
    input int cx,
    input int cy,
    input int index
  );
  import "DPI-C" function int model_out(
    input int comp,
    input int y,
    input int x
  );
  import "DPI-C" function int model_deblocked(
    input int comp,
    input int y,
    input int x
  );
  import "DPI-C" function int model_sao_field(
    input int address,
    input int field
  );
  import "DPI-C" function int model_changed(input int comp);

  parameter int BIT_DEPTH = 10;
  parameter int MAX_PIC_WIDTH = 4096;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int CTU_BUDGET = 3500;
  localparam int ABORT_IDLE_CYCLES = 600;
  localparam int SAO_DECISION_MAX = 1200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  jr_cfg_t cfg;
  logic frame_start = 1'b0;
  logic abort = 1'b0;
  logic desc_valid;
  logic desc_ready;
  jr_ctu_desc_t desc;
  logic rec_rd_en;
  logic rec_rd_slot;
  logic [REC_ADDR_W-1:0] rec_rd_addr;
  logic [15:0][BIT_DEPTH-1:0] rec_rd_data;
  logic [63:0][QP_W-1:0] qpy_map;
  logic [255:0][1:0] edge_map;
  logic recon_release;
  logic src_rd_en;
  logic [SRC_SLOT_W-1:0] src_rd_slot;
  logic [SRC_ADDR_W-1:0] src_rd_addr;
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] src_rd_data;
  logic slot_release;
  logic sao_valid;
  logic sao_ready = 1'b0;
  jr_sao_t sao;
  logic aw_valid;
  logic aw_ready = 1'b0;
  jr_aw_t aw;
  logic w_valid;
  logic w_ready;
  logic w_ready_random = 1'b0;
  jr_w_t w;
  logic b_valid = 1'b0;
  logic b_ready;
  logic [1:0] b_resp = '0;
  logic err_write;
  logic idle;

  jr_lf #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_frame_start  (frame_start),
      .i_abort        (abort),
      .i_desc_valid   (desc_valid),
      .o_desc_ready   (desc_ready),
      .i_desc         (desc),
      .o_rec_rd_en    (rec_rd_en),
      .o_rec_rd_slot  (rec_rd_slot),
      .o_rec_rd_addr  (rec_rd_addr),
      .i_rec_rd_data  (rec_rd_data),
      .i_qpy_map      (qpy_map),
      .i_edge_map     (edge_map),
      .o_recon_release(recon_release),
      .o_src_rd_en    (src_rd_en),
      .o_src_rd_slot  (src_rd_slot),
      .o_src_rd_addr  (src_rd_addr),
      .i_src_rd_data  (src_rd_data),
      .o_slot_release (slot_release),
      .o_sao_valid    (sao_valid),
      .i_sao_ready    (sao_ready),
      .o_sao          (sao),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (aw_ready),
      .o_aw           (aw),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w            (w),
      .i_b_valid      (b_valid),
      .o_b_ready      (b_ready),
      .i_b_resp       (b_resp),
      .o_err_write    (err_write),
      .o_idle         (idle),
      .o_ctu_done     (),
      .o_ctu_desc     ()
  );

  // Test control
  int passed = 0;
  int failed = 0;
  int errors = 0;

  // A planted fault stops at its first mismatch
  bit stop_on_fail;
  initial stop_on_fail = $test$plusargs("stop_on_fail");
  always @(posedge clk) begin
    if (stop_on_fail && (failed != 0 || errors != 0)) $fatal(1, "stopped at the first mismatch");
  end

  longint cycle = 0;
  int unsigned seed = 1;
  bit slot_full[2];
  int frame_index = 0;

  // Optional trace of the unit's phases and bursts (+verbose)
  bit verbose = 0;
  always @(posedge clk) begin
    if (verbose && rst_n) begin
      if (dut.state_r != dut.state_nxt) begin
        $display("%0d state %s -> %s", cycle, dut.state_r.name(), dut.state_nxt.name());
      end
      if (aw_valid && aw_ready) $display("%0d aw %h len %0d", cycle, aw.addr, aw.len);
      if (desc_valid && desc_ready)
        $display("%0d accept CTU %0d slot %0d", cycle, desc.addr, desc.recon_slot);
      if (w_valid && w_ready) $display("%0d w %h strb %h last %0d", cycle, w.data, w.strb, w.last);
    end
  end

  // Traffic settings of the running test
  int backpressure = 0;
  int error_rate = 0;
  int sao_stall = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog at cycle %0d: state %s desc %b/%b sao %b/%b slots %0d %0d idle %b", cycle,
               dut.state_r.name(), desc_valid, desc_ready, sao_valid, sao_ready, slot_full[0],
               slot_full[1], idle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check_reached(input bit reached, input string what);
    if (reached) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: the SAO cases never reached %s", what);
    end
  endtask

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // Recon buffer model: two slots with their QpY and edge maps
  logic [15:0][BIT_DEPTH-1:0] slot_data[2][REC_WORDS];
  logic [63:0][QP_W-1:0] slot_qp[2];
  logic [255:0][1:0] slot_edge[2];

  always_ff @(posedge clk) begin
    if (rec_rd_en) begin
      rec_rd_data <= slot_data[rec_rd_slot][rec_rd_addr];
      if (!slot_full[rec_rd_slot]) fail("recon read of a released slot");
    end
  end

  assign qpy_map  = slot_qp[rec_rd_slot];
  assign edge_map = slot_edge[rec_rd_slot];

  task automatic fill_slot(input int s, input int cx, input int cy);
    for (int a = 0; a < REC_WORDS; a++) begin
      for (int e = 0; e < 16; e++) begin
        int r = e / 4;
        int c = e % 4;
        if (a < 256) begin
          slot_data[s][a][e] =
              BIT_DEPTH'(lfs_rec(0, cy * 64 + (a / 16) * 4 + r, cx * 64 + (a % 16) * 4 + c));
        end else begin
          int comp = (a < 320) ? 1 : 2;
          int b = (a - 256) % 64;
          slot_data[s][a][e] =
              BIT_DEPTH'(lfs_rec(comp, cy * 32 + (b / 8) * 4 + r, cx * 32 + (b % 8) * 4 + c));
        end
      end
    end
    for (int i = 0; i < 64; i++) slot_qp[s][i] = QP_W'(lfs_qp(cx, cy, i));
    for (int i = 0; i < 256; i++) slot_edge[s][i] = 2'(lfs_edge(cx, cy, i));
  endtask

  // Wipe a released slot so that late reads show up
  task automatic scrub_slot(input int s);
    for (int a = 0; a < REC_WORDS; a++) slot_data[s][a] = {16{BIT_DEPTH'($urandom)}};
    for (int i = 0; i < 64; i++) slot_qp[s][i] = QP_W'($urandom_range(0, 51));
    for (int i = 0; i < 256; i++) slot_edge[s][i] = 2'($urandom);
  endtask

  // AXI write memory
  byte unsigned mem[longint];
  int unsigned mem_writes[longint];
  jr_aw_t aw_queue[$];
  int b_pending[$];
  int burst_beats = -1;
  jr_aw_t cur_aw;
  int bursts_total = 0;
  int bursts_err = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_pending.delete();
      burst_beats = -1;
    end else begin
      if (aw_valid && aw_ready) begin
        if (aw.len > 8'd15) fail("burst longer than 16 beats");
        if ((aw.addr & 32'hf) != 0) fail("burst address not 16-byte aligned");
        if (((aw.addr & 32'hfff) + (32'(aw.len) + 1) * 16) > 4096) fail("burst crosses 4 KB");
        aw_queue.push_back(aw);
      end
      if (w_valid && w_ready) begin
        if (burst_beats < 0) begin
          if (aw_queue.size() == 0) begin
            fail("write data before its address");
          end else begin
            cur_aw = aw_queue.pop_front();
            burst_beats = 0;
          end
        end
        for (int l = 0; l < 16; l++) begin
          if (w.strb[l]) begin
            longint a;
            a = longint'(cur_aw.addr) + burst_beats * 16 + l;
            mem[a] = w.data[8*l+:8];
            mem_writes[a] = mem_writes.exists(a) ? mem_writes[a] + 1 : 1;
          end
        end
        if (w.last != (burst_beats == int'(cur_aw.len))) fail("WLAST misplaced");
        if (w.last) begin
          b_pending.push_back($urandom_range(1, backpressure ? 40 : 1));
          burst_beats = -1;
        end else begin
          burst_beats++;
        end
      end
    end
  end

  // Write data is taken only behind its address, as the write arbiter does
  assign w_ready = w_ready_random && (burst_beats >= 0 || aw_queue.size() > 0);

  // Ready and response generation
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready_random <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      aw_ready <= backpressure ? ($urandom_range(0, 3) != 0) : 1'b1;
      w_ready_random <= backpressure ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (b_valid && b_ready) b_valid <= 1'b0;
      if (!b_valid || b_ready) begin
        for (int i = 0; i < b_pending.size(); i++) if (b_pending[i] > 0) b_pending[i]--;
        if (b_pending.size() > 0 && b_pending[0] == 0) begin
          void'(b_pending.pop_front());
          b_valid <= 1'b1;
          bursts_total++;
          if (error_rate > 0 && $urandom_range(0, 99) < error_rate) begin
            b_resp <= 2'b10;
            bursts_err++;
          end else begin
            b_resp <= AXI_RESP_OKAY;
          end
        end
      end
    end
  end

  // Source store model, from the picture that the model filtered against
  bit sao_luma_on = 0;
  bit sao_chroma_on = 0;
  int src_pattern = 0;
  int extreme_levels = 0;
  int minimal_every = 0;
  int slice_ctus = 0;
  int src_depth;
  int frame_cols = 1;
  int src_ctu_x[4];
  int src_ctu_y[4];

  function automatic int src_sample(input int comp, input int y, input int x);
    return lfs_source(comp, y, x);
  endfunction

  always_ff @(posedge clk) begin
    int address;
    int cx;
    int cy;
    int tile;
    if (src_rd_en) begin
      address = int'(src_rd_addr);
      cx = src_ctu_x[src_rd_slot];
      cy = src_ctu_y[src_rd_slot];
      tile = (address - 128) % 32;
      for (int i = 0; i < SRC_TILE_SAMPLES; i++) begin
        if (address < 128) begin
          src_rd_data[i] <= BIT_DEPTH'(src_sample(0, cy * 64 + (address / 8) * 4 + i / 8,
                                                  cx * 64 + (address % 8) * 8 + i % 8));
        end else begin
          src_rd_data[i] <= BIT_DEPTH'(src_sample(
              address < 160 ? 1 : 2,
              cy * 32 + (tile / 4) * 4 + i / 8,
              cx * 32 + (tile % 4) * 8 + i % 8
          ));
        end
      end
    end
  end

  // SAO consumer: every set against the model's decision for its CTU. Fields that the
  // syntax does not carry are left out, and with the slice flags clear every set is all off.
  int sao_count = 0;
  int sao_ctu_x[$];
  int sao_ctu_y[$];
  longint sao_accept_cycle[$];
  longint sao_valid_cycle = -1;
  int sao_decision_max = 0;

  // Decisions reached, for the directed SAO cases
  bit [31:0] band_seen;
  bit [3:0] luma_class_seen;
  bit [3:0] chroma_class_seen;
  bit limit_seen[int];
  int merges_seen = 0;
  int minimal_sets = 0;

  function automatic jr_sao_t model_sao(input int address);
    jr_sao_t s;
    s.merge_left = 1'(model_sao_field(address, 0));
    s.merge_up = 1'(model_sao_field(address, 1));
    s.type_luma = 2'(model_sao_field(address, 2));
    s.type_chroma = 2'(model_sao_field(address, 3));
    s.eo_luma = 2'(model_sao_field(address, 4));
    s.eo_chroma = 2'(model_sao_field(address, 5));
    for (int c = 0; c < 3; c++) s.band_pos[c] = 5'(model_sao_field(address, 6 + c));
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 4; i++) s.offset[c][i] = 6'(model_sao_field(address, 9 + 4 * c + i));
    end
    return s;
  endfunction

  task automatic check_sao(input jr_sao_t params, input int cx, input int cy);
    int address = cy * frame_cols + cx;
    int omax = (src_depth == 10) ? 31 : 7;
    jr_sao_t want;
    bit same;
    want = model_sao(address);
    if (!sao_luma_on && !sao_chroma_on) begin
      if (params != '0) fail("SAO parameters not all off");
      return;
    end
    same = params.merge_left == want.merge_left && params.merge_up == want.merge_up;
    if (same && !want.merge_left && !want.merge_up) begin
      same = params.type_luma == want.type_luma && params.type_chroma == want.type_chroma &&
          params.offset == want.offset;
      if (want.type_luma == 2'd1) same &= params.band_pos[0] == want.band_pos[0];
      if (want.type_luma == 2'd2) same &= params.eo_luma == want.eo_luma;
      if (want.type_chroma == 2'd1) same &= params.band_pos[2:1] == want.band_pos[2:1];
      if (want.type_chroma == 2'd2) same &= params.eo_chroma == want.eo_chroma;
    end
    if (!same) begin
      fail($sformatf("CTU %0d (%0d,%0d): SAO set %h, model %h", address, cx, cy, params, want));
    end
    if (want.merge_left || want.merge_up) begin
      merges_seen++;
      return;
    end
    if (want == '0 && minimal_every != 0 && address % minimal_every == minimal_every - 1) begin
      minimal_sets++;
    end
    if (want.type_luma == 2'd1) band_seen[want.band_pos[0]] = 1'b1;
    if (want.type_luma == 2'd2) luma_class_seen[want.eo_luma] = 1'b1;
    if (want.type_chroma == 2'd2) chroma_class_seen[want.eo_chroma] = 1'b1;
    for (int c = 0; c < 3; c++) begin
      for (int i = 0; i < 4; i++) begin
        int value = int'($signed(want.offset[c][i]));
        if (value == omax || value == -omax) limit_seen[src_depth] = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sao_ready <= 1'b0;
      sao_valid_cycle = -1;
      sao_ctu_x.delete();
      sao_ctu_y.delete();
      sao_accept_cycle.delete();
    end else begin
      if (desc_valid && desc_ready) begin
        sao_ctu_x.push_back(int'(desc.x));
        sao_ctu_y.push_back(int'(desc.y));
        sao_accept_cycle.push_back(cycle);
      end
      if (sao_valid && sao_valid_cycle < 0) sao_valid_cycle = cycle;
      sao_ready <= sao_stall ? ($urandom_range(0, 7) == 0) : 1'b1;
      if (sao_valid && sao_ready) begin
        sao_count++;
        if (sao_ctu_x.size() == 0) begin
          fail("SAO set without a CTU");
        end else begin
          if (int'(sao_valid_cycle - sao_accept_cycle[0]) > sao_decision_max) begin
            sao_decision_max = int'(sao_valid_cycle - sao_accept_cycle[0]);
          end
          check_sao(sao, sao_ctu_x[0], sao_ctu_y[0]);
          void'(sao_ctu_x.pop_front());
          void'(sao_ctu_y.pop_front());
          void'(sao_accept_cycle.pop_front());
        end
        sao_valid_cycle = -1;
      end
    end
  end

  // Release bookkeeping
  int recon_releases = 0;
  int src_releases = 0;
  int released_slot = -1;
  always @(posedge clk) begin
    if (rst_n && recon_release) begin
      recon_releases++;
      released_slot = int'(rec_rd_slot);
      if (verbose) $display("%0d release slot %0d", cycle, released_slot);
    end
    if (rst_n && slot_release) src_releases++;
  end

  // The slot is wiped away from the clock edge, so the release cycle itself
  // still sees the maps
  always @(negedge clk) begin
    if (released_slot >= 0) begin
      scrub_slot(released_slot);
      slot_full[released_slot] = 0;
      released_slot = -1;
    end
  end

  // CTU cycle measurement: from acceptance until the unit is ready again
  longint ctu_start = 0;
  bit ctu_running = 0;
  int ctu_max = 0;
  int ctu_over = 0;
  always @(posedge clk) begin
    if (desc_valid && desc_ready) begin
      ctu_start   = cycle;
      ctu_running = 1;
    end else if (ctu_running && dut.state_r.name() == "ST_IDLE") begin
      ctu_running = 0;
      if (int'(cycle - ctu_start) > ctu_max) ctu_max = int'(cycle - ctu_start);
      if (int'(cycle - ctu_start) > CTU_BUDGET) ctu_over++;
    end
  end

  bit start_immediately = 0;
  int accepted_ctus = 0;
  always @(posedge clk) if (desc_valid && desc_ready) accepted_ctus++;

  // Descriptor driver
  jr_ctu_desc_t desc_queue[$];
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      desc_valid <= 1'b0;
    end else if (!desc_valid || desc_ready) begin
      if (desc_queue.size() != 0) begin
        desc <= desc_queue.pop_front();
        desc_valid <= 1'b1;
      end else begin
        desc_valid <= 1'b0;
      end
    end
  end

  // One frame through the unit, compared with the reference picture
  task automatic run_frame(
      input string name, input int width, input int height, input bit p010, input bit deblock_dis,
      input int beta_offset, input int tc_offset, input int cb_offset, input int cr_offset,
      input int qp_min, input int qp_max, input int luma_base, input int chroma_base,
      input int stride, input bit rec_en, input int bp, input int err, input bit check_budget);
    int depth = p010 ? 10 : 8;
    int bps = p010 ? 2 : 1;
    int w8 = (width + 7) / 8 * 8;
    int h8 = (height + 7) / 8 * 8;
    int cols = (w8 + 63) / 64;
    int rows = (h8 + 63) / 64;
    int errors_before = errors;
    int expected_bytes = 0;
    int sao_before;
    int recon_before;
    int src_before;
    int bursts_err_before;
    longint frame_cycles;
    jr_ctu_desc_t next_desc;
    bit ok;

    backpressure = bp;
    error_rate = err;
    sao_stall = bp;
    ctu_max = 0;
    ctu_over = 0;
    mem.delete();
    mem_writes.delete();
    frame_index++;
    lfs_init(width, height, depth, int'(seed) * 1000 + frame_index, qp_min, qp_max, extreme_levels);
    if (minimal_every != 0) begin
      for (int k = minimal_every - 1; k < rows * cols; k += minimal_every) lfs_set_minimal(k);
    end
    lfs_filter(int'(deblock_dis), beta_offset, tc_offset, cb_offset, cr_offset, int'(sao_luma_on),
               int'(sao_chroma_on), src_pattern, slice_ctus);
    frame_cols = cols;

    cfg = '0;
    cfg.fmt_p010 = p010;
    cfg.pic_w = PIC_DIM_W'(width);
    cfg.pic_h = PIC_DIM_W'(height);
    cfg.rec_luma_base = luma_base;
    cfg.rec_chroma_base = chroma_base;
    cfg.rec_stride = 16'(stride);
    cfg.rec_en = rec_en;
    cfg.deblock_dis = deblock_dis;
    cfg.beta_offset_div2 = 4'(beta_offset);
    cfg.tc_offset_div2 = 4'(tc_offset);
    cfg.cb_qp_offset = 5'(cb_offset);
    cfg.cr_qp_offset = 5'(cr_offset);
    cfg.qp = 6'd32;
    cfg.sao_luma = sao_luma_on;
    cfg.sao_chroma = sao_chroma_on;
    src_depth = depth;
    sao_decision_max = 0;

    sao_before = sao_count;
    recon_before = recon_releases;
    src_before = src_releases;
    bursts_err_before = bursts_err;

    if (!start_immediately) @(posedge clk);
    start_immediately = 0;
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;
    frame_cycles = cycle;
    @(posedge clk);
    if (err_write) fail("write error flag not cleared at frame start");

    for (int cy = 0; cy < rows; cy++) begin
      for (int cx = 0; cx < cols; cx++) begin
        int k = cy * cols + cx;
        int s = k % 2;
        while (slot_full[s]) @(posedge clk);
        repeat ($urandom_range(0, bp ? 200 : 0)) @(posedge clk);
        fill_slot(s, cx, cy);
        slot_full[s] = 1;
        if (verbose) $display("%0d CTU %0d in slot %0d", cycle, k, s);
        next_desc = '0;
        next_desc.addr = CTU_ADDR_W'(k);
        next_desc.x = CTU_COORD_W'(cx);
        next_desc.y = CTU_COORD_W'(cy);
        next_desc.slice_addr = CTU_ADDR_W'(slice_ctus != 0 ? k / slice_ctus * slice_ctus : 0);
        next_desc.first_in_slice = int'(next_desc.slice_addr) == k;
        next_desc.last_in_slice = (k == rows * cols - 1) ||
            (slice_ctus != 0 && (k + 1) % slice_ctus == 0);
        next_desc.last_in_frame = (k == rows * cols - 1);
        next_desc.src_slot = SRC_SLOT_W'(k % 4);
        next_desc.recon_slot = s[0];
        next_desc.minimal = minimal_every != 0 && k % minimal_every == minimal_every - 1;
        src_ctu_x[k%4] = cx;
        src_ctu_y[k%4] = cy;
        desc_queue.push_back(next_desc);
        while (desc_queue.size() != 0) @(posedge clk);
      end
    end
    // The unit idles between CTUs, so the frame ends once every CTU has handed on its SAO
    // parameters and the unit is idle again
    while (!idle || sao_count - sao_before != rows * cols) @(posedge clk);
    frame_cycles = cycle - frame_cycles;

    // Releases and SAO, one per CTU
    if (sao_count - sao_before != rows * cols) fail("SAO count differs from CTU count");
    if (recon_releases - recon_before != rows * cols) fail("recon release count");
    if (src_releases - src_before != rows * cols) fail("source slot release count");
    if (err_write != (bursts_err != bursts_err_before)) fail("write error flag");

    // Written picture
    if (rec_en) begin
      for (int c = 0; c < 3; c++) begin
        int pw = c ? width / 2 : width;
        int ph = c ? height / 2 : height;
        for (int y = 0; y < ph; y++) begin
          for (int x = 0; x < pw; x++) begin
            int expected = model_out(c, y, x);
            longint a;
            int got;
            if (c == 0) a = longint'(luma_base) + y * stride + x * bps;
            else a = longint'(chroma_base) + y * stride + (2 * x + c - 1) * bps;
            if (!mem.exists(a) || (p010 && !mem.exists(a + 1))) begin
              fail($sformatf("%s: comp %0d (%0d,%0d) not written", name, c, x, y));
              continue;
            end
            got = p010 ? ((int'(mem[a+1]) << 8 | int'(mem[a])) >> 6) : int'(mem[a]);
            if (p010 && mem[a][5:0] != 0) fail("P010 low bits not zero");
            if (got != expected) begin
              fail($sformatf(
                   "%s: comp %0d (%0d,%0d) got %0d expected %0d (deblocked %0d, recon %0d)",
                   name,
                   c,
                   x,
                   y,
                   got,
                   expected,
                   model_deblocked(
                       c, y, x
                   ),
                   lfs_rec(
                       c, y, x
                   )
                   ));
            end
            expected_bytes += bps;
          end
        end
      end
      if (mem.num() != expected_bytes) begin
        fail($sformatf("%s: %0d bytes written, %0d expected", name, mem.num(), expected_bytes));
      end
      foreach (mem_writes[a]) begin
        if (mem_writes[a] != 1) begin
          fail($sformatf("%s: byte %0h written %0d times", name, a, mem_writes[a]));
          break;
        end
      end
    end else if (mem.num() != 0) begin
      fail("write with recon writes disabled");
    end

    if (sao_luma_on || sao_chroma_on) begin
      $display("%s: latest SAO decision %0d cycles after the CTU (at most %0d)", name,
               sao_decision_max, SAO_DECISION_MAX);
      if (sao_decision_max > SAO_DECISION_MAX) fail($sformatf("%s: SAO decision too late", name));
    end
    if (check_budget) begin
      $display("%s: longest CTU %0d cycles (budget %0d)", name, ctu_max, CTU_BUDGET);
      if (ctu_over != 0) fail($sformatf("%s: %0d CTUs over budget", name, ctu_over));
    end
    ok = (errors == errors_before);
    $display("%s %0dx%0d %s dbk %0d b%0d t%0d: samples %0d/%0d/%0d changed, %0d cycles, %s", name,
             width, height, p010 ? "P010" : "NV12", !deblock_dis, beta_offset, tc_offset,
             model_changed(0), model_changed(1), model_changed(2), frame_cycles,
             ok ? "pass" : "FAIL");
    if (ok) passed++;
    else failed++;
  endtask

  // A frame cut short by abort or by reset, after some CTUs and at a random
  // cycle. Every burst already started must complete with its response, and
  // the unit must be idle and ready for the next frame.
  task automatic run_interrupted(input string name, input bit use_reset, input int after_ctus,
                                 input string cut_state);
    int width = 416;
    int height = 240;
    int cols = (width + 63) / 64;
    int rows = (height + 63) / 64;
    int errors_before = errors;
    int start_count;
    bit stop_feed = 0;
    bit ok;
    int wait_cycles;
    string cut_name;

    backpressure = 1;
    error_rate = 0;
    sao_stall = 1;
    mem.delete();
    mem_writes.delete();
    frame_index++;
    lfs_init(width, height, 8, int'(seed) * 1000 + frame_index, 20, 51, 0);
    lfs_filter(0, 0, 0, 0, 0, 0, 0, 0, 0);
    cfg = '0;
    cfg.pic_w = PIC_DIM_W'(width);
    cfg.pic_h = PIC_DIM_W'(height);
    cfg.rec_luma_base = 32'h2000000;
    cfg.rec_chroma_base = 32'h2100000;
    cfg.rec_stride = 16'd512;
    cfg.rec_en = 1'b1;
    start_count = accepted_ctus;

    @(posedge clk);
    frame_start <= 1'b1;
    @(posedge clk);
    frame_start <= 1'b0;

    fork
      begin
        for (int k = 0; k < rows * cols && !stop_feed; k++) begin
          int s = k % 2;
          jr_ctu_desc_t next_desc;
          while (slot_full[s] && !stop_feed) @(posedge clk);
          if (stop_feed) break;
          fill_slot(s, k % cols, k / cols);
          slot_full[s] = 1;
          next_desc = '0;
          next_desc.addr = CTU_ADDR_W'(k);
          next_desc.x = CTU_COORD_W'(k % cols);
          next_desc.y = CTU_COORD_W'(k / cols);
          next_desc.last_in_frame = (k == rows * cols - 1);
          next_desc.recon_slot = s[0];
          desc_queue.push_back(next_desc);
          while (desc_queue.size() != 0 && !stop_feed) @(posedge clk);
        end
      end
    join_none

    while (accepted_ctus - start_count < after_ctus) @(posedge clk);
    // Cut in a chosen phase of the unit, or anywhere
    if (cut_state != "") begin
      while (dut.state_r.name() != cut_state) @(posedge clk);
      repeat ($urandom_range(1, 40)) @(posedge clk);
    end else begin
      repeat ($urandom_range(0, 600)) @(posedge clk);
    end
    cut_name  = dut.state_r.name();
    stop_feed = 1;
    if (use_reset) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      desc_queue.delete();
      slot_full[0] = 0;
      slot_full[1] = 0;
      rst_n <= 1'b1;
      @(posedge clk);
      if (!idle) fail($sformatf("%s: not idle in the first cycle after reset", name));
      // The next frame starts in the first cycle out of reset
      start_immediately = 1;
    end else begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
      desc_queue.delete();
      // Only the block row being written may finish, so the unit is idle
      // long before a whole CTU could have been processed
      wait_cycles = 0;
      while (!idle && wait_cycles < ABORT_IDLE_CYCLES) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (!idle) fail($sformatf("%s: not idle %0d cycles after abort", name, ABORT_IDLE_CYCLES));
      if (burst_beats != -1 || aw_queue.size() != 0 || b_pending.size() != 0 || b_valid) begin
        fail($sformatf("%s: write transactions left open after abort", name));
      end
      slot_full[0] = 0;
      slot_full[1] = 0;
    end
    wait fork;

    ok = (errors == errors_before);
    $display("%s cut after %0d CTUs in %s by %s: %s", name, accepted_ctus - start_count, cut_name,
             use_reset ? "reset" : "abort", ok ? "pass" : "FAIL");
    if (ok) passed++;
    else failed++;
  endtask

  initial begin
    static bit ten = (BIT_DEPTH > 8);
    if ($value$plusargs("seed=%d", seed)) begin
    end
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    cfg = '0;
    desc = '0;
    slot_full[0] = 0;
    slot_full[1] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("not idle after reset");

    // +sao_only runs the SAO cases alone
    if (!$test$plusargs("sao_only")) begin
      run_frame("small", 64, 64, 0, 0, 0, 0, 0, 0, 24, 51, 32'h1000, 32'h8000, 64, 1, 0, 0, 0);
      run_frame("partial", 200, 120, ten, 0, 2, 3, 2, -3, 20, 51, 32'h10000, 32'h40000, 512, 1, 1,
                0, 0);
      run_frame("cif", 416, 240, 0, 0, -1, 1, 0, 0, 15, 51, 32'h100000, 32'h200000, 416, 1, 1, 0,
                0);
      run_frame("nodbk", 416, 240, ten, 1, 0, 0, 0, 0, 15, 51, 32'h300000, 32'h380000, 1024, 1, 1,
                0, 0);
      run_frame("offsets", 200, 120, 0, 0, -6, 6, -12, 12, 0, 51, 32'h500000, 32'h520000, 208, 1, 1,
                0, 0);
      run_frame("budget", 416, 240, ten, 0, 0, 0, 0, 0, 20, 51, 32'h600000, 32'h680000, 1024, 1, 0,
                0, 1);
      run_frame("odd", 130, 66, ten, 0, 1, -1, 5, -5, 25, 51, 32'h700004, 32'h710008, 280, 1, 1, 0,
                0);
      run_frame("errors", 200, 120, 0, 0, 0, 0, 0, 0, 20, 51, 32'h800000, 32'h820000, 256, 1, 1, 20,
                0);
      run_frame("after_err", 64, 64, ten, 0, 6, 6, 0, 0, 30, 51, 32'h900000, 32'h910000, 256, 1, 1,
                0, 0);
      run_frame("norec", 200, 120, 0, 0, 0, 0, 0, 0, 20, 51, 32'ha00000, 32'ha20000, 256, 0, 1, 0,
                0);

      // QP 51 with chroma offsets above 6 takes qPi past 57, and a negative tc offset keeps
      // the tc index below its own limit, so a missing qPi limit shows in the chroma
      for (int tc = -6; tc <= -1; tc++) begin
        for (int k = 0; k < 3; k++) begin
          run_frame($sformatf("qpi_limit_%0d_%0d", tc, 7 + k), 64, 64, ten && k[0], 0, 0, tc, 7 + k,
                    10 + k, 51, 51, 32'hb00000, 32'hb10000, 128, 1, 0, 0, 0);
        end
      end

      run_interrupted("abort", 0, 5, "");
      run_frame("post_abort", 200, 120, ten, 0, 1, 1, 0, 0, 20, 51, 32'h3000000, 32'h3100000, 512,
                1, 1, 0, 0);
      run_interrupted("abort_early", 0, 0, "");
      run_interrupted("abort_load", 0, 3, "ST_LOAD");
      run_interrupted("abort_filter", 0, 2, "ST_FILTER");
      run_interrupted("abort_write", 0, 4, "ST_WRITE");
      run_frame("post_abort2", 200, 120, 0, 0, 0, 0, 0, 0, 20, 51, 32'h3200000, 32'h3300000, 256, 1,
                1, 0, 0);
      run_interrupted("reset", 1, 9, "");
      run_frame("post_reset1", 64, 64, ten, 0, 0, 0, 0, 0, 20, 51, 32'h3800000, 32'h3900000, 256, 1,
                0, 0, 0);
      run_interrupted("reset_write", 1, 3, "ST_WRITE");
      run_frame("post_reset", 416, 240, 0, 0, 0, 2, 0, 0, 20, 51, 32'h4000000, 32'h4100000, 512, 1,
                1, 0, 0);
      run_frame("tiny", 24, 16, ten, 0, 0, 0, 0, 0, 30, 51, 32'h5000000, 32'h5000400, 64, 1, 1, 0,
                0);
      run_frame("maxwidth", MAX_PIC_WIDTH, 72, 0, 0, 0, 0, 0, 0, 25, 51, 32'h6000000, 32'h6100000,
                MAX_PIC_WIDTH, 1, 0, 0, 0);
      run_frame("wide", 1920, 72, ten, 0, 0, 0, 0, 0, 30, 51, 32'h1000000, 32'h1100000, 4096, 1, 0,
                0, 1);

    end

    // SAO decisions and their application, against the model
    sao_luma_on   = 1;
    sao_chroma_on = 1;
    run_frame("sao_zero", 192, 128, ten, 1, 0, 0, 0, 0, 20, 51, 32'h7000000, 32'h7100000, 512, 1, 1,
              0, 0);
    src_pattern = 1;
    run_frame("sao_cif", 416, 240, ten, 0, 0, 0, 0, 0, 20, 51, 32'h7200000, 32'h7300000, 1024, 1, 0,
              0, 1);
    run_frame("sao_odd", 130, 66, 0, 0, 1, -1, 5, -5, 25, 51, 32'h7400004, 32'h7410008, 280, 1, 1,
              0, 0);
    sao_chroma_on = 0;
    run_frame("sao_luma", 200, 120, ten, 0, 0, 0, 0, 0, 20, 51, 32'h7500000, 32'h7520000, 512, 1, 1,
              0, 0);
    sao_luma_on   = 0;
    sao_chroma_on = 1;
    run_frame("sao_chroma", 200, 120, 0, 0, 0, 0, 0, 0, 20, 51, 32'h7600000, 32'h7620000, 512, 1, 1,
              0, 0);
    sao_luma_on = 1;

    // Samples at both ends of the range with errors past the largest offset, so that band
    // offsets sit at both end positions with offsets at their limits
    src_pattern = 2;
    extreme_levels = 1;
    run_frame("sao_bands8", 200, 120, 0, 0, 0, 0, 0, 0, 20, 40, 32'h7700000, 32'h7720000, 512, 1, 1,
              0, 0);
    if (ten) begin
      run_frame("sao_bands10", 130, 66, 1, 0, 0, 0, 0, 0, 20, 40, 32'h7800004, 32'h7810008, 280, 1,
                1, 0, 0);
    end
    extreme_levels = 0;

    // The source smoothed along a different edge class in each CTU, in odd sizes whose last
    // column and row keep their deferred regions at the picture edge
    src_pattern = 3;
    run_frame("sao_edges8", 264, 136, 0, 0, 0, 0, 0, 0, 20, 45, 32'h7900000, 32'h7920000, 512, 1, 0,
              0, 0);
    if (ten) begin
      run_frame("sao_edges10", 200, 120, 1, 0, 1, 1, 0, 0, 20, 45, 32'h7a00000, 32'h7a20000, 512, 1,
                1, 0, 0);
    end

    // Slices that start in mid-row, where a neighbour in an earlier slice is no merge
    // candidate
    src_pattern = 1;
    slice_ctus  = 5;
    run_frame("sao_slices", 416, 240, ten, 0, 0, 0, 0, 0, 20, 51, 32'h7c00000, 32'h7c80000, 1024, 1,
              1, 0, 0);
    slice_ctus = 3;
    run_frame("sao_slices3", 200, 130, 0, 1, 0, 0, 0, 0, 20, 51, 32'h7d00000, 32'h7d80000, 512, 1,
              0, 0, 0);
    slice_ctus = 0;

    // One CTU row of the widest picture, with a stride pad so that a write past a row end or
    // below the last row shows up in the byte count
    run_frame("sao_maxwidth", MAX_PIC_WIDTH, 16, ten, 0, 0, 0, 0, 0, 20, 51, 32'h8000000,
              32'h8400000, MAX_PIC_WIDTH * (ten ? 2 : 1) + 48, 1, 1, 0, 0);

    // CTUs coded minimally keep SAO off, and later CTUs may merge with them
    src_pattern = 1;
    minimal_every = 3;
    run_frame("sao_minimal", 416, 240, ten, 0, 0, 0, 0, 0, 20, 51, 32'h7b00000, 32'h7b80000, 1024,
              1, 1, 0, 0);
    minimal_every = 0;
    sao_luma_on   = 0;
    sao_chroma_on = 0;
    src_pattern   = 0;

    $display("SAO decisions: band positions %b, luma classes %b, chroma classes %b, merges %0d",
             band_seen, luma_class_seen, chroma_class_seen, merges_seen);
    check_reached(band_seen[0], "band position 0");
    check_reached(band_seen[31:28] != 0, "band position 28 or above");
    check_reached(luma_class_seen == 4'hf, "every luma edge class");
    check_reached(chroma_class_seen == 4'hf, "every chroma edge class");
    check_reached(limit_seen.exists(8), "an 8-bit offset at its limit");
    if (ten) check_reached(limit_seen.exists(10), "a 10-bit offset at its limit");
    check_reached(merges_seen > 0, "a merged CTU");
    check_reached(minimal_sets > 0, "a minimal CTU");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lf failed");
    $finish;
  end
endmodule
