// Observation-point monitor: CTU syntax records, stage cycles and coder feedback
module jr_tb_monitor
  import jr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_fetch_valid,
    input logic         i_fetch_ready,
    input jr_ctu_desc_t i_fetch_desc,
    input logic         i_rmd_valid,
    input logic         i_rmd_ready,
    input jr_ctu_desc_t i_rmd_desc,
    input logic         i_rc_valid,
    input logic         i_rc_ready,
    input jr_ctu_desc_t i_rc_desc,
    input jr_qp_set_t   i_rc_qp_set,
    input logic         i_rc_floor,
    input logic         i_s2_valid,
    input logic         i_s2_ready,
    input jr_ctu_desc_t i_s2_desc,
    input logic         i_lf_done,
    input jr_ctu_desc_t i_lf_desc,
    input int           i_s2_reuse,
    input int           i_s2_drops,
    input bit           i_s2_minimal,
    input int           i_s2_cycles,

    input logic               i_ring_wr_en,
    input logic [RING_AW-1:0] i_ring_wr_addr,
    input logic [ RING_W-1:0] i_ring_wr_data,
    input logic               i_ring_commit,
    input logic [  RING_AW:0] i_ring_commit_ptr,

    input logic                        i_fb_valid,
    input jr_fb_t                      i_fb,
    input jr_cabac_pkg::jr_coder_obs_t i_coder_obs,
    input logic                 [15:0] i_s3_cycles,
    input jr_tb_pkg::jr_tb_bin_split_t i_bin_split,

    input logic        i_ar_valid,
    input logic        i_ar_ready,
    input logic [ 3:0] i_ar_id,
    input logic [31:0] i_ar_addr,
    input logic        i_r_valid,
    input logic        i_r_ready,
    input logic        i_r_last,
    input logic [ 3:0] i_r_id
);

  localparam int NUM_STAGES = 5;
  localparam int STAGE_FETCH = 0;
  localparam int STAGE_RMD = 1;
  localparam int STAGE_RC = 2;
  localparam int STAGE_S2 = 3;
  localparam int STAGE_LF = 4;

  typedef struct {
    longint in_time;
    longint out_time;
    longint cycles;
    bit     seen;
    bit     from_input;
  } stage_t;

  typedef struct {
    int bits;
    int bin_total;
    int cycles;
    int stage3;
    jr_cabac_pkg::jr_coder_obs_t obs;
    jr_tb_pkg::jr_tb_bin_split_t split;
    int qp;
    logic [QG_PER_CTU-1:0][QP_W-1:0] qg_qp;
    bit floor;
    bit minimal;
    int allowance;
    bit seen;
    longint seen_at;
  } ctu_fb_t;

  // Residual drops, minimal coding and the coder cycles counted by stage 2
  typedef struct {
    int drops;
    bit minimal;
    int cycles;
  } s2_allow_t;

  longint                now = 0;
  stage_t                stages            [NUM_STAGES]                 [int];
  ctu_fb_t               feedback          [int];
  int                    reuse             [int];
  s2_allow_t             allowance         [int];
  longint                bounds            [int];
  string                 records           [int]                        [$];
  int                    record_errors = 0;
  longint                last_out          [NUM_STAGES];
  bit                    out_seen          [NUM_STAGES];
  bit                    last_out_stalled  [NUM_STAGES];
  longint                fetch_handshake;
  bit                    fetch_seen;
  int                    fetch_key = -1;
  int                    handovers         [NUM_STAGES] = '{default: 0};
  int                    commits = 0;
  int                    feedbacks = 0;
  longint                read_times        [         $];
  logic    [       31:0] read_addrs        [         $];
  longint                read_ends         [         $];
  longint                pass_ends         [         $];

  logic    [ RING_W-1:0] ring              [RING_DEPTH];
  logic    [RING_AW-1:0] read_ptr;

  function automatic int key(logic [FRAME_TAG_W-1:0] tag, logic [CTU_ADDR_W-1:0] addr);
    return int'(tag) * 8192 + int'(addr);
  endfunction

  // Clears every figure of one frame tag, before the frame runs
  function automatic void clear_tag(int tag);
    for (int s = 0; s < NUM_STAGES; s++) begin
      int keys[$];
      foreach (stages[s][k]) if (k / 8192 == tag) keys.push_back(k);
      foreach (keys[i]) stages[s].delete(keys[i]);
    end
    begin
      int keys[$];
      foreach (feedback[k]) if (k / 8192 == tag) keys.push_back(k);
      foreach (keys[i]) feedback.delete(keys[i]);
    end
    begin
      int keys[$];
      foreach (reuse[k]) if (k / 8192 == tag) keys.push_back(k);
      foreach (keys[i]) reuse.delete(keys[i]);
    end
    begin
      int keys[$];
      foreach (allowance[k]) if (k / 8192 == tag) keys.push_back(k);
      foreach (keys[i]) allowance.delete(keys[i]);
    end
    begin
      int keys[$];
      foreach (bounds[k]) if (k / 8192 == tag) keys.push_back(k);
      foreach (keys[i]) bounds.delete(keys[i]);
    end
    records.delete(tag);
  endfunction

  // Stage timing. A stage starts CTU k when its input has been handed over and its
  // previous output has appeared, and ends when the output for k first shows valid.
  function automatic void stage_in(int stage, int k);
    stages[stage][k].in_time = now;
  endfunction

  function automatic void stage_out(int stage, int k, bit pass1);
    longint start;
    if (pass1) return;
    if (stage == STAGE_FETCH) begin
      if (stages[stage].exists(k)) return;
      start = (fetch_seen && k % 8192 != 0) ? fetch_handshake : now;
    end else begin
      if (!stages[stage].exists(k) || stages[stage][k].seen) return;
      // The stage counts as idle when its input came more than 32 cycles after its previous
      // output, or that output waited more than 32 cycles to be taken
      start = stages[stage][k].in_time;
      stages[stage][k].from_input = !out_seen[stage] || start - last_out[stage] > 32;
      if (out_seen[stage] && last_out[stage] > start) begin
        start = last_out[stage];
        stages[stage][k].from_input = last_out_stalled[stage];
      end
    end
    stages[stage][k].out_time = now;
    stages[stage][k].cycles = now - start;
    stages[stage][k].seen = 1'b1;
    last_out[stage] = now;
    out_seen[stage] = 1'b1;
  endfunction

  always @(posedge i_clk) begin
    now <= now + 1;
    if (!i_rst_n) begin
      read_ptr <= '0;
      while (read_ends.size() < read_times.size()) read_ends.push_back(-1);
      for (int s = 0; s < NUM_STAGES; s++) out_seen[s] = 1'b0;
      fetch_seen = 1'b0;
      fetch_key  = -1;
    end else begin
      // Tags repeat every four frames, so a frame's first CTU clears what its tag held
      if (i_fetch_valid && key(i_fetch_desc.tag, i_fetch_desc.addr) != fetch_key) begin
        fetch_key = key(i_fetch_desc.tag, i_fetch_desc.addr);
        if (i_fetch_desc.last_in_frame) pass_ends.push_back(now);
        if (i_fetch_desc.addr == 0 && !i_fetch_desc.pass1) clear_tag(int'(i_fetch_desc.tag));
      end

      // Fetch has no input handshake, so its time runs from its previous handover
      if (i_fetch_valid)
        stage_out(STAGE_FETCH, key(i_fetch_desc.tag, i_fetch_desc.addr), i_fetch_desc.pass1);
      // An output held more than 32 cycles makes the next figure a latency, not an interval
      if (i_rmd_valid && i_rmd_ready)
        last_out_stalled[STAGE_RMD] = (now - last_out[STAGE_RMD] > 32);
      if (i_rc_valid && i_rc_ready) last_out_stalled[STAGE_RC] = (now - last_out[STAGE_RC] > 32);
      if (i_s2_valid && i_s2_ready) last_out_stalled[STAGE_S2] = (now - last_out[STAGE_S2] > 32);
      if (i_fetch_valid && i_fetch_ready) handovers[STAGE_FETCH]++;
      if (i_rmd_valid && i_rmd_ready) handovers[STAGE_RMD]++;
      if (i_rc_valid && i_rc_ready) handovers[STAGE_RC]++;
      if (i_s2_valid && i_s2_ready) handovers[STAGE_S2]++;
      if (i_ring_commit) commits++;
      if (i_fb_valid) feedbacks++;
      if (i_fetch_valid && i_fetch_ready) begin
        stage_in(STAGE_RMD, key(i_fetch_desc.tag, i_fetch_desc.addr));
        fetch_handshake = now;
        fetch_seen = 1'b1;
      end
      if (i_rmd_valid) stage_out(STAGE_RMD, key(i_rmd_desc.tag, i_rmd_desc.addr), i_rmd_desc.pass1);
      if (i_rmd_valid && i_rmd_ready) stage_in(STAGE_RC, key(i_rmd_desc.tag, i_rmd_desc.addr));
      if (i_rc_valid) stage_out(STAGE_RC, key(i_rc_desc.tag, i_rc_desc.addr), i_rc_desc.pass1);
      if (i_rc_valid && i_rc_ready) begin
        stage_in(STAGE_S2, key(i_rc_desc.tag, i_rc_desc.addr));
        if (!i_rc_desc.pass1) begin
          feedback[key(i_rc_desc.tag, i_rc_desc.addr)].qp = int'(i_rc_qp_set.ctu_qp);
          feedback[key(i_rc_desc.tag, i_rc_desc.addr)].qg_qp = i_rc_qp_set.qg_qp;
          feedback[key(i_rc_desc.tag, i_rc_desc.addr)].floor = i_rc_floor;
          feedback[key(i_rc_desc.tag, i_rc_desc.addr)].minimal = i_rc_qp_set.minimal;
          feedback[key(i_rc_desc.tag, i_rc_desc.addr)].allowance = int'(i_rc_qp_set.allowance);
        end
      end
      if (i_s2_valid) stage_out(STAGE_S2, key(i_s2_desc.tag, i_s2_desc.addr), i_s2_desc.pass1);
      // Blocks the 64x64 reuse saved, held by stage 2 while its CTU is handed on
      if (i_s2_valid && i_s2_ready && !i_s2_desc.pass1)
        reuse[key(i_s2_desc.tag, i_s2_desc.addr)] = i_s2_reuse;
      if (i_s2_valid && i_s2_ready && !i_s2_desc.pass1)
        allowance[key(i_s2_desc.tag, i_s2_desc.addr)] = '{i_s2_drops, i_s2_minimal, i_s2_cycles};

      // The loop filter starts a CTU at its handoff and names it when it finishes
      if (i_s2_valid && i_s2_ready) stage_in(STAGE_LF, key(i_s2_desc.tag, i_s2_desc.addr));
      if (i_lf_done) stage_out(STAGE_LF, key(i_lf_desc.tag, i_lf_desc.addr), i_lf_desc.pass1);

      if (i_fb_valid) begin
        int k;
        k = key(i_fb.tag, i_fb.addr);
        feedback[k].bits = int'(i_fb.bits);
        feedback[k].bin_total = int'(i_fb.bin_count);
        feedback[k].cycles = int'(i_fb.cycles);
        feedback[k].stage3 = int'(i_s3_cycles);
        feedback[k].obs = i_coder_obs;
        feedback[k].split = i_bin_split;
        feedback[k].seen = 1'b1;
        feedback[k].seen_at = now;
      end

      if (i_ar_valid && i_ar_ready && i_ar_id == 4'd0) begin
        read_times.push_back(now);
        read_addrs.push_back(i_ar_addr);
      end
      if (i_r_valid && i_r_ready && i_r_last && i_r_id == 4'd0) read_ends.push_back(now);

      if (i_ring_wr_en) ring[i_ring_wr_addr] = i_ring_wr_data;
      if (i_ring_commit) begin
        decode_ctu(read_ptr, i_ring_commit_ptr[RING_AW-1:0]);
        read_ptr <= i_ring_commit_ptr[RING_AW-1:0];
      end
    end
  end

  // Source reads of one CTU. A frame's reads come after the last CTU of the run before it
  // was fetched, so that a picture coded twice is told apart by time. The fetch works ahead,
  // so its time for a CTU runs from the CTU's first read request to its last read response.
  function automatic longint run_start(longint first_out);
    longint start = -1;
    foreach (pass_ends[i])
    if (pass_ends[i] < first_out && pass_ends[i] > start) start = pass_ends[i];
    return start;
  endfunction

  function automatic longint fetch_cycles(longint from_time, longint to_time, longint luma,
                                          longint chroma, longint stride, int height, int x, int y,
                                          int sample_bytes);
    int low = 0;
    int high = read_times.size();
    longint first = -1;
    longint last = -1;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (read_times[middle] <= from_time) low = middle + 1;
      else high = middle;
    end
    for (int i = low; i < read_times.size() && read_times[i] <= to_time; i++) begin
      longint addr = longint'(read_addrs[i]);
      bit mine = 1'b0;
      if (addr >= luma && addr < luma + stride * height)
        mine = (addr - luma) / stride / 64 == y && (addr - luma) % stride / (64 * sample_bytes) == x;
      if (addr >= chroma && addr < chroma + stride * (height / 2))
        mine = (addr - chroma) / stride / 32 == y &&
            (addr - chroma) % stride / (64 * sample_bytes) == x;
      if (mine) begin
        if (first < 0) first = read_times[i];
        last = (i < read_ends.size()) ? read_ends[i] : to_time;
      end
    end
    if (first < 0) return -1;
    if (last > to_time || last < 0) last = to_time;
    return last - first;
  endfunction

  function automatic string progress();
    return $sformatf(
        "handovers fetch %0d, rough %0d, rc %0d, stage 2 %0d; ring commits %0d; coder feedback %0d",
        handovers[STAGE_FETCH],
        handovers[STAGE_RMD],
        handovers[STAGE_RC],
        handovers[STAGE_S2],
        commits,
        feedbacks
    );
  endfunction

  // Record decoding, into the text of the reference model's records file

  function automatic int unsigned fnv_levels(logic [RING_W-1:0] words[$], int log2_size,
                                             output int count);
    int unsigned hash = 32'd2166136261;
    int size = 1 << log2_size;
    int cgs = size / 4;
    count = 0;
    for (int y = 0; y < size; y++) begin
      for (int x = 0; x < size; x++) begin
        int w = (y / 4) * cgs + (x / 4);
        int e = (y % 4) * 4 + (x % 4);
        logic [15:0] level = (w < words.size()) ? words[w][e*COEF_W+:COEF_W] : 16'd0;
        if (level != 0) count++;
        hash = (hash ^ 32'(level[7:0])) * 32'd16777619;
        hash = (hash ^ 32'(level[15:8])) * 32'd16777619;
      end
    end
    return hash;
  endfunction

  function automatic void decode_ctu(logic [RING_AW-1:0] from, logic [RING_AW-1:0] to);
    logic [RING_W-1:0] words[$];
    jr_rec_ctu_t ctu;
    string line;
    string cus;
    int cu_count;
    int index;
    logic [RING_AW-1:0] ptr = from;

    while (ptr != to) begin
      words.push_back(ring[ptr]);
      ptr = ptr + 1'b1;
    end
    if (words.size() == 0) return;
    if (words[0][RING_KIND_LSB+:2] != REC_CTU) begin
      $display("monitor: committed ring words do not start with a CTU record");
      record_errors++;
      return;
    end
    ctu = words[0][$bits(jr_rec_ctu_t)-1:0];
    if (ctu.pass1) return;
    bounds[key(ctu.tag, ctu.addr)] = longint'(ctu.bound);

    cus = "";
    cu_count = 0;
    index = 1;
    while (index < words.size()) begin
      jr_rec_cu_t cu;
      int log2_size;
      int luma_count;
      int chroma_count;
      string part;
      string field;
      int qp_tu;
      int qp_delta;
      int tb_comp[$];
      int tb_index[$];

      if (words[index][RING_KIND_LSB+:2] != REC_CU) begin
        $display("monitor: CTU %0d word %0d is kind %0d where a CU record was due", ctu.addr,
                 index, words[index][RING_KIND_LSB+:2]);
        record_errors++;
        return;
      end
      cu = words[index][$bits(jr_rec_cu_t)-1:0];
      index++;
      cu_count++;
      log2_size = int'(cu.log2_size_m3) + 3;
      luma_count = (cu.part_nxn || log2_size == 6) ? 4 : 1;
      chroma_count = (log2_size == 6) ? 4 : 1;
      part = cu.part_nxn ? "nxn" : "2nx2n";
      field =
          $sformatf(" | cu %0d %0d %0d %s", int'(cu.x8) * 8, int'(cu.y8) * 8, 1 << log2_size, part);
      if (cu.part_nxn)
        field = {
          field,
          $sformatf(
              " luma %0d,%0d,%0d,%0d",
              cu.luma_mode[0],
              cu.luma_mode[1],
              cu.luma_mode[2],
              cu.luma_mode[3]
          )
        };
      else field = {field, $sformatf(" luma %0d", cu.luma_mode[0])};
      field = {field, $sformatf(" chroma %0d/%0d cbf ", cu.chroma_pred_mode, cu.chroma_mode)};
      for (int t = 0; t < luma_count; t++) field = {field, $sformatf("%0d", cu.cbf_luma[t])};
      field = {field, ","};
      for (int t = 0; t < chroma_count; t++) field = {field, $sformatf("%0d", cu.cbf_cb[t])};
      field = {field, ","};
      for (int t = 0; t < chroma_count; t++) field = {field, $sformatf("%0d", cu.cbf_cr[t])};
      field = {field, $sformatf(" qpy %0d", cu.qpy)};

      // The delta rides in the first TU with any cbf. Chroma of an NxN CU counts for TU 0.
      qp_delta = int'($signed(cu.qp_delta));
      qp_tu = -1;
      for (int t = 0; t < luma_count && qp_tu < 0; t++) begin
        int c = (log2_size == 6) ? t : 0;
        if (cu.cbf_luma[t] || cu.cbf_cb[c] || cu.cbf_cr[c]) qp_tu = t;
      end
      if (cu.qp_delta_coded) field = {field, $sformatf(" dqp %0d@%0d", qp_delta, qp_tu)};
      else field = {field, " dqp -"};

      // Coded TBs in ring order
      for (int t = 0; t < luma_count; t++) begin
        if (cu.cbf_luma[t]) begin
          tb_comp.push_back(0);
          tb_index.push_back(t);
        end
        if (log2_size == 6 || !cu.part_nxn || t == 3) begin
          int c = (log2_size == 6) ? t : 0;
          if (cu.cbf_cb[c]) begin
            tb_comp.push_back(1);
            tb_index.push_back(c);
          end
          if (cu.cbf_cr[c]) begin
            tb_comp.push_back(2);
            tb_index.push_back(c);
          end
        end
      end

      foreach (tb_comp[i]) begin
        jr_rec_tu_t tu;
        logic [RING_W-1:0] tb_words[$];
        int cg_count;
        int nonzero;
        int unsigned hash;
        string name;

        if (index >= words.size() || words[index][RING_KIND_LSB+:2] != REC_TU) begin
          $display("monitor: CTU %0d CU at %0d,%0d lacks a TU record for TB %0d", ctu.addr,
                   int'(cu.x8) * 8, int'(cu.y8) * 8, i);
          record_errors++;
          return;
        end
        tu = words[index][RING_TU_LSB+:$bits(jr_rec_tu_t)];
        if (int'(tu.comp) != tb_comp[i]) begin
          $display("monitor: CTU %0d TU component %0d, expected %0d from the cbf flags", ctu.addr,
                   tu.comp, tb_comp[i]);
          record_errors++;
        end
        cg_count = 1 << (2 * (int'(tu.log2_size) - 2));
        for (int w = 0; w < cg_count; w++) begin
          if (index + w >= words.size() ||
              (w > 0 && words[index+w][RING_KIND_LSB+:2] != REC_CG)) begin
            $display("monitor: CTU %0d TB with %0d CG words is cut short", ctu.addr, cg_count);
            record_errors++;
            return;
          end
          tb_words.push_back(words[index+w]);
        end
        index += cg_count;
        hash  = fnv_levels(tb_words, int'(tu.log2_size), nonzero);
        name  = (tb_comp[i] == 0) ? "y" : (tb_comp[i] == 1) ? "cb" : "cr";
        field = {field, $sformatf(" %s%0d=%08x/%0d", name, tb_index[i], hash, nonzero)};
      end
      cus = {cus, field};
    end

    line = $sformatf("ctu %0d x %0d y %0d qp %0d cus %0d%s", ctu.addr, ctu.x, ctu.y, ctu.ctu_qp,
                     cu_count, cus);
    if (ctu.addr == 0) records.delete(int'(ctu.tag));
    records[int'(ctu.tag)].push_back(line);
  endfunction

endmodule
