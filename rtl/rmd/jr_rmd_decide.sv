// Rough decision: SATD collection, mode costs and candidate lists
//
// The lanes' SATDs are summed per PU and mode. When a PU is complete its 35
// SATDs are ranked (mode cost without the MPM bonus), and the MPM list from
// the left and above rough best modes picks the best mode four cycles after
// the PU's MPM list is formed, which is the loop that has to close before the
// next 4x4 PU. The candidate
// list is merged from the ranked modes and the three MPMs afterwards. The
// 64x64 PU is decided from the sum of the four 32x32 SATD sets. A PU ends at
// most every fourth slot, so the data of each stage sits behind a clock gate
// that opens only with the stage's valid.
module jr_rmd_decide
  import jr_pkg::*;
  import jr_rmd_pkg::*;
#(
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic [ PIC_DIM_W-1:0]                i_pic_w8,
    input logic [ PIC_DIM_W-1:0]                i_pic_h8,
    input logic [COST_ADD_W-1:0]                i_cost_mpm0,
    input logic [COST_ADD_W-1:0]                i_cost_mpm12,
    input logic [COST_ADD_W-1:0]                i_cost_other,
    input logic [           1:0][PIC_DIM_W-1:0] i_ctu_x0,
    input logic [           1:0][PIC_DIM_W-1:0] i_ctu_y0,

    // Slot whose lane SATDs arrive
    input logic                               i_valid,
    input logic                               i_ctx,
    input slot_info_t                         i_info,
    input logic       [LANES-1:0][SATD_W-1:0] i_satd,

    output logic                              o_cand_wr,
    output logic                              o_cand_ctx,
    output logic [  PU_IDX_W-1:0]             o_cand_pu,
    output logic [  RDO_CAND-1:0][MODE_W-1:0] o_cand_modes,
    output logic                              o_ctu_done,
    output logic                              o_ctu_done_ctx,
    output logic [          31:0]             o_satd_ctu,
    output logic [QG_PER_CTU-1:0][      23:0] o_satd_qg
);

  localparam int TOP = RDO_CAND + 3;
  localparam int ITEMS = TOP + 3;
  localparam int RANK_W = 6;
  localparam int CTU_SATD_W = 32;
  localparam int QG_SATD_W = 24;

  typedef logic [SATD64_W-1:0] satd_t;
  typedef logic [COST_W-1:0] cost_t;
  typedef logic [MODE_W-1:0] mode_t;

  typedef struct packed {
    logic                ctx;
    logic [1:0]          level;
    logic [PU_IDX_W-1:0] pu;
    logic [POS_W-1:0]    pu_x;
    logic [POS_W-1:0]    pu_y;
    logic                whole;
  } pu_tok_t;

  // Per-mode SATD sums of the current PU
  logic [SATD_W-1:0] acc      [LANES] [BATCHES];
  logic [SATD_W-1:0] acc_new  [LANES];
  logic              acc_load;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (i_info.level == 2'd0 || i_info.region_first) begin
        acc_new[l] = i_satd[l];
      end else begin
        acc_new[l] = acc[l][i_info.batch] + i_satd[l];
      end
    end
  end

  assign acc_load = i_valid && i_info.satd_out;

  // Each batch loads in one slot of four, so each has its own clock gate
  for (genvar b = 0; b < BATCHES; b++) begin : g_acc
    logic              load;
    logic              batch_clk;
    logic [SATD_W-1:0] acc_r     [LANES];

    assign load = acc_load && i_info.batch == 2'(b);

    jr_clk_gate u_cg (
        .i_clk    (i_clk),
        .i_en     (load),
        .i_test_en(1'b0),
        .o_clk    (batch_clk)
    );

    always_ff @(posedge batch_clk) begin
      if (load) begin
        acc_r <= acc_new;
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign acc[l][b] = acc_r[l];
    end
  end

  // Snapshot of a complete PU
  logic    snap_valid_r;
  pu_tok_t snap_tok_r;
  satd_t   snap_r       [MODES];
  logic    snap_load;

  assign snap_load = i_valid && i_info.pu_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      snap_valid_r <= 1'b0;
    end else begin
      snap_valid_r <= snap_load;
    end
  end

  logic snap_clk;

  jr_clk_gate u_snap_cg (
      .i_clk    (i_clk),
      .i_en     (snap_load),
      .i_test_en(1'b0),
      .o_clk    (snap_clk)
  );

  always_ff @(posedge snap_clk) begin
    if (snap_load) begin
      snap_tok_r.ctx   <= i_ctx;
      snap_tok_r.level <= i_info.level;
      snap_tok_r.pu    <= i_info.pu;
      snap_tok_r.pu_x  <= i_info.pu_x;
      snap_tok_r.pu_y  <= i_info.pu_y;
      snap_tok_r.whole <= 1'b0;
      for (int m = 0; m < MODES; m++) begin
        if (mode_batch(m) == BATCHES - 1) begin
          snap_r[m] <= satd_t'(acc_new[mode_lane(m)]);
        end else begin
          snap_r[m] <= satd_t'(acc[mode_lane(m)][mode_batch(m)]);
        end
      end
    end
  end

  // The 64x64 SATD of a mode is the sum of its four 32x32 SATDs
  satd_t whole_r      [MODES];
  logic  whole_next_r;
  logic  whole_ctx_r;
  logic  snap_is32;

  assign snap_is32 = snap_valid_r && snap_tok_r.level == 2'd3;

  logic whole_clk;

  jr_clk_gate u_whole_cg (
      .i_clk    (i_clk),
      .i_en     (snap_is32),
      .i_test_en(1'b0),
      .o_clk    (whole_clk)
  );

  always_ff @(posedge whole_clk) begin
    if (snap_is32) begin
      for (int m = 0; m < MODES; m++) begin
        whole_r[m] <= (snap_tok_r.pu == PU_IDX_W'(PU_BASE_32) ? '0 : whole_r[m]) + snap_r[m];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      whole_next_r <= 1'b0;
    end else begin
      whole_next_r <= snap_is32 && snap_tok_r.pu == PU_IDX_W'(PU_64 - 1);
    end
  end

  always_ff @(posedge whole_clk) begin
    if (snap_is32) begin
      whole_ctx_r <= snap_tok_r.ctx;
    end
  end

  // Rank stage and MPM list
  logic    rank_in_valid;
  pu_tok_t rank_in_tok;
  satd_t   rank_in_satd  [MODES];

  always_comb begin
    rank_in_valid = snap_valid_r || whole_next_r;
    rank_in_tok   = snap_tok_r;
    if (!snap_valid_r) begin
      rank_in_tok.ctx   = whole_ctx_r;
      rank_in_tok.level = 2'd3;
      rank_in_tok.pu    = PU_IDX_W'(PU_64);
      rank_in_tok.pu_x  = '0;
      rank_in_tok.pu_y  = '0;
      rank_in_tok.whole = 1'b1;
    end
    for (int m = 0; m < MODES; m++) begin
      rank_in_satd[m] = snap_valid_r ? snap_r[m] : whole_r[m];
    end
  end

  // Compare stage: mode j beats mode m when its key is lower
  logic                cmp_valid_r;
  pu_tok_t             cmp_tok_r;
  logic    [MODES-1:0] cmp_beats_r [MODES];
  mode_t               cmp_mpm_r   [    3];
  logic    [MODES-1:0] beats       [MODES];

  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      for (int j = 0; j < MODES; j++) begin
        beats[m][j] = (j != m) && ({rank_in_satd[j], MODE_W'(j)} < {rank_in_satd[m], MODE_W'(m)});
      end
    end
  end

  // Rank stage
  logic                 rank_valid_r;
  pu_tok_t              rank_tok_r;
  logic    [RANK_W-1:0] rank_r       [MODES];
  mode_t                mpm_r        [    3];
  logic    [RANK_W-1:0] rank         [MODES];

  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      rank[m] = '0;
      for (int j = 0; j < MODES; j++) begin
        rank[m] = rank[m] + RANK_W'(cmp_beats_r[m][j]);
      end
    end
  end

  // Rough best modes of the last PU in each row and column, per level
  mode_t mode_left_r  [LEVELS] [16];
  mode_t mode_above_r [LEVELS] [16];
  mode_t mode_whole_r;
  mode_t cand_a;
  mode_t cand_b;
  mode_t mpm          [     3];

  always_comb begin
    logic signed [PIC_DIM_W+2:0] x_abs;
    logic signed [PIC_DIM_W+2:0] y_abs;
    logic signed [PIC_DIM_W+2:0] pic_w;
    logic signed [PIC_DIM_W+2:0] pic_h;
    x_abs = (PIC_DIM_W + 3)'(i_ctu_x0[rank_in_tok.ctx]) + (PIC_DIM_W + 3)'({rank_in_tok.pu_x, 2'b00});
    y_abs = (PIC_DIM_W + 3)'(i_ctu_y0[rank_in_tok.ctx]) + (PIC_DIM_W + 3)'({rank_in_tok.pu_y, 2'b00});
    pic_w = (PIC_DIM_W + 3)'(i_pic_w8);
    pic_h = (PIC_DIM_W + 3)'(i_pic_h8);
    cand_a = mode_t'(MODE_DC);
    cand_b = mode_t'(MODE_DC);
    if (rank_in_tok.whole) begin
      if (x_abs >= 1) begin
        cand_a = mode_whole_r;
      end
    end else begin
      if (x_abs >= 1 && x_abs - 1 < pic_w && y_abs < pic_h) begin
        cand_a = mode_left_r[rank_in_tok.level][rank_in_tok.pu_y];
      end
      if (rank_in_tok.pu_y != '0 && x_abs < pic_w && y_abs - 1 < pic_h) begin
        cand_b = mode_above_r[rank_in_tok.level][rank_in_tok.pu_x];
      end
    end

    // H.265 8.4.2
    if (cand_a == cand_b) begin
      if (cand_a < 2) begin
        mpm[0] = mode_t'(MODE_PLANAR);
        mpm[1] = mode_t'(MODE_DC);
        mpm[2] = mode_t'(MODE_VER);
      end else begin
        mpm[0] = cand_a;
        mpm[1] = MODE_W'(2 + ((int'(cand_a) + 29) % 32));
        mpm[2] = MODE_W'(2 + ((int'(cand_a) - 2 + 1) % 32));
      end
    end else begin
      mpm[0] = cand_a;
      mpm[1] = cand_b;
      if (cand_a != mode_t'(MODE_PLANAR) && cand_b != mode_t'(MODE_PLANAR)) begin
        mpm[2] = mode_t'(MODE_PLANAR);
      end else if (cand_a != mode_t'(MODE_DC) && cand_b != mode_t'(MODE_DC)) begin
        mpm[2] = mode_t'(MODE_DC);
      end else begin
        mpm[2] = mode_t'(MODE_VER);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= rank_in_valid;
    end
  end

  logic cmp_clk;

  jr_clk_gate u_cmp_cg (
      .i_clk    (i_clk),
      .i_en     (rank_in_valid),
      .i_test_en(1'b0),
      .o_clk    (cmp_clk)
  );

  always_ff @(posedge cmp_clk) begin
    if (rank_in_valid) begin
      cmp_tok_r   <= rank_in_tok;
      cmp_beats_r <= beats;
      cmp_mpm_r   <= mpm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rank_valid_r <= 1'b0;
    end else begin
      rank_valid_r <= cmp_valid_r;
    end
  end

  logic rank_clk;

  jr_clk_gate u_rank_cg (
      .i_clk    (i_clk),
      .i_en     (cmp_valid_r),
      .i_test_en(1'b0),
      .o_clk    (rank_clk)
  );

  always_ff @(posedge rank_clk) begin
    if (cmp_valid_r) begin
      rank_tok_r <= cmp_tok_r;
      rank_r     <= rank;
      mpm_r      <= cmp_mpm_r;
    end
  end

  // Best non-MPM candidates and the MPM costs
  logic    list_valid_r;
  pu_tok_t list_tok_r;
  mode_t   list_mode_r    [  TOP];
  satd_t   list_satd_r    [  TOP];
  mode_t   list_mpm_r     [    3];
  cost_t   list_mpm_cost_r[    3];
  satd_t   list_mpm_satd_r[    3];
  satd_t   list_satd      [MODES];

  always_comb begin
    for (int m = 0; m < MODES; m++) begin
      list_satd[m] = rank_tok_r.whole ? whole_r[m] : snap_r[m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      list_valid_r <= 1'b0;
    end else begin
      list_valid_r <= rank_valid_r;
    end
  end

  logic list_clk;

  jr_clk_gate u_list_cg (
      .i_clk    (i_clk),
      .i_en     (rank_valid_r),
      .i_test_en(1'b0),
      .o_clk    (list_clk)
  );

  always_ff @(posedge list_clk) begin
    if (rank_valid_r) begin
      list_tok_r <= rank_tok_r;
      for (int p = 0; p < TOP; p++) begin
        mode_t mode;
        satd_t satd;
        mode = '0;
        satd = '0;
        for (int m = 0; m < MODES; m++) begin
          if (rank_r[m] == RANK_W'(p)) begin
            mode = mode | MODE_W'(m);
            satd = satd | list_satd[m];
          end
        end
        list_mode_r[p] <= mode;
        list_satd_r[p] <= satd;
      end
      for (int i = 0; i < 3; i++) begin
        satd_t mpm_satd;
        mpm_satd = (mpm_r[i] <= MODE_W'(MODES - 1)) ? list_satd[mpm_r[i]] : '0;
        list_mpm_r[i] <= mpm_r[i];
        list_mpm_satd_r[i] <= mpm_satd;
        list_mpm_cost_r[i] <= cost_t'(mpm_satd) +
          (i == 0 ? cost_t'(i_cost_mpm0) : cost_t'(i_cost_mpm12));
      end
    end
  end

  // Best mode; closes the loop to the next PU's MPM list
  logic              best_valid_r;
  pu_tok_t           best_tok_r;
  logic    [TOP-1:0] best_other_r;
  satd_t             best_satd_r;
  mode_t             best_list_mode_r[TOP];
  cost_t             best_list_cost_r[TOP];
  mode_t             best_mpm_r      [  3];
  cost_t             best_mpm_cost_r [  3];

  logic    [TOP-1:0] other;
  mode_t             best_mode;
  satd_t             best_satd;

  always_comb begin
    logic  found;
    mode_t first_mode;
    satd_t first_satd;
    cost_t best_cost;
    cost_t cost;
    for (int p = 0; p < TOP; p++) begin
      other[p] = (list_mode_r[p] != list_mpm_r[0]) && (list_mode_r[p] != list_mpm_r[1]) &&
        (list_mode_r[p] != list_mpm_r[2]);
    end
    found = 1'b0;
    first_mode = list_mode_r[0];
    first_satd = list_satd_r[0];
    for (int p = 0; p < 4; p++) begin
      if (!found && other[p]) begin
        found = 1'b1;
        first_mode = list_mode_r[p];
        first_satd = list_satd_r[p];
      end
    end
    best_mode = first_mode;
    best_satd = first_satd;
    best_cost = cost_t'(first_satd) + cost_t'(i_cost_other);
    for (int i = 0; i < 3; i++) begin
      cost = list_mpm_cost_r[i];
      if (cost < best_cost || (cost == best_cost && list_mpm_r[i] < best_mode)) begin
        best_cost = cost;
        best_mode = list_mpm_r[i];
        best_satd = list_mpm_satd_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      best_valid_r <= 1'b0;
    end else begin
      best_valid_r <= list_valid_r;
    end
  end

  logic best_clk;

  jr_clk_gate u_best_cg (
      .i_clk    (i_clk),
      .i_en     (list_valid_r),
      .i_test_en(1'b0),
      .o_clk    (best_clk)
  );

  always_ff @(posedge best_clk) begin
    if (list_valid_r) begin
      best_tok_r       <= list_tok_r;
      best_other_r     <= other;
      best_satd_r      <= best_satd;
      best_list_mode_r <= list_mode_r;
      // The list costs are summed here, a stage ahead of the rank, because the
      // adder and the pairwise compares do not fit one cycle together
      for (int p = 0; p < TOP; p++) begin
        best_list_cost_r[p] <= cost_t'(list_satd_r[p]) + cost_t'(i_cost_other);
      end
      best_mpm_r      <= list_mpm_r;
      best_mpm_cost_r <= list_mpm_cost_r;
    end
  end

  always_ff @(posedge best_clk) begin
    if (list_valid_r) begin
      if (list_tok_r.whole) begin
        mode_whole_r <= best_mode;
      end else begin
        mode_left_r[list_tok_r.level][list_tok_r.pu_y]  <= best_mode;
        mode_above_r[list_tok_r.level][list_tok_r.pu_x] <= best_mode;
      end
    end
  end

  // SATD of the best 8x8 modes for rate control
  logic [CTU_SATD_W-1:0] satd_ctu_r;
  logic [ QG_SATD_W-1:0] satd_qg_r     [QG_PER_CTU];
  logic [           5:0] block8;

  logic                  block8_inside;
  logic [CTU_SATD_W-1:0] block8_satd;

  assign block8 = 6'(best_tok_r.pu - PU_IDX_W'(PU_BASE_8));

  // 8x8 PUs outside the picture add nothing to the sums
  assign block8_inside =
    (i_ctu_x0[best_tok_r.ctx] + PIC_DIM_W'({best_tok_r.pu_x, 2'b00}) < i_pic_w8) &&
    (i_ctu_y0[best_tok_r.ctx] + PIC_DIM_W'({best_tok_r.pu_y, 2'b00}) < i_pic_h8);
  assign block8_satd = block8_inside ? CTU_SATD_W'(best_satd_r) : '0;

  logic sum_load;

  assign sum_load = best_valid_r && best_tok_r.level == 2'd1;

  logic sum_clk;

  jr_clk_gate u_sum_cg (
      .i_clk    (i_clk),
      .i_en     (sum_load),
      .i_test_en(1'b0),
      .o_clk    (sum_clk)
  );

  always_ff @(posedge sum_clk) begin
    if (sum_load) begin
      satd_ctu_r <= (block8 == 6'd0 ? '0 : satd_ctu_r) + block8_satd;
      satd_qg_r[block8[5:2]] <= (block8[1:0] == 2'd0 ? '0 : satd_qg_r[block8[5:2]]) +
        QG_SATD_W'(block8_satd);
    end
  end

  // Candidate order: rank the non-MPM modes and the MPMs by cost, ties to the
  // lower mode
  logic                merge_valid_r;
  pu_tok_t             merge_tok_r;
  mode_t               merge_mode_r  [ITEMS];
  logic    [ITEMS-1:0] merge_use_r;
  logic    [      3:0] merge_rank_r  [ITEMS];

  mode_t               item_mode     [ITEMS];
  cost_t               item_cost     [ITEMS];
  logic    [ITEMS-1:0] item_use;
  logic    [      3:0] item_rank     [ITEMS];

  always_comb begin
    for (int p = 0; p < TOP; p++) begin
      item_mode[p] = best_list_mode_r[p];
      item_cost[p] = best_list_cost_r[p];
      item_use[p]  = best_other_r[p];
    end
    for (int i = 0; i < 3; i++) begin
      item_mode[TOP+i] = best_mpm_r[i];
      item_cost[TOP+i] = best_mpm_cost_r[i];
      item_use[TOP+i]  = 1'b1;
    end
    for (int a = 0; a < ITEMS; a++) begin
      item_rank[a] = '0;
      for (int b = 0; b < ITEMS; b++) begin
        if (b != a && item_use[b] && (item_cost[b] < item_cost[a] ||
            (item_cost[b] == item_cost[a] && item_mode[b] < item_mode[a]))) begin
          item_rank[a] = item_rank[a] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      merge_valid_r <= 1'b0;
    end else begin
      merge_valid_r <= best_valid_r;
    end
  end

  logic merge_clk;

  jr_clk_gate u_merge_cg (
      .i_clk    (i_clk),
      .i_en     (best_valid_r),
      .i_test_en(1'b0),
      .o_clk    (merge_clk)
  );

  always_ff @(posedge merge_clk) begin
    if (best_valid_r) begin
      merge_tok_r  <= best_tok_r;
      merge_mode_r <= item_mode;
      merge_use_r  <= item_use;
      merge_rank_r <= item_rank;
    end
  end

  // Candidate list
  logic                               out_valid_r;
  pu_tok_t                            out_tok_r;
  logic    [RDO_CAND-1:0][MODE_W-1:0] out_modes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= merge_valid_r;
    end
  end

  logic out_clk;

  jr_clk_gate u_out_cg (
      .i_clk    (i_clk),
      .i_en     (merge_valid_r),
      .i_test_en(1'b0),
      .o_clk    (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (merge_valid_r) begin
      out_tok_r <= merge_tok_r;
      for (int k = 0; k < RDO_CAND; k++) begin
        mode_t mode;
        mode = '0;
        for (int i = 0; i < ITEMS; i++) begin
          if (merge_use_r[i] && merge_rank_r[i] == 4'(k)) begin
            mode = mode | merge_mode_r[i];
          end
        end
        out_modes_r[k] <= mode;
      end
    end
  end

  logic unused_info;
  assign unused_info = ^{i_info.pu_x, i_info.pu_y, i_info.sub, i_info.pu_first, i_info.bx,
                         i_info.by, i_info.region_last, out_tok_r.level, out_tok_r.pu_x,
                         out_tok_r.pu_y};

  assign o_cand_wr = out_valid_r;
  assign o_cand_ctx = out_tok_r.ctx;
  assign o_cand_pu = out_tok_r.pu;
  assign o_cand_modes = out_modes_r;
  assign o_ctu_done = out_valid_r && out_tok_r.whole;
  assign o_ctu_done_ctx = out_tok_r.ctx;
  assign o_satd_ctu = satd_ctu_r;
  for (genvar q = 0; q < QG_PER_CTU; q++) begin : g_qg
    assign o_satd_qg[q] = satd_qg_r[q];
  end

`ifndef SYNTHESIS
  // The 64x64 PU must not meet another PU in the rank stage
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(snap_valid_r && whole_next_r));
`endif
endmodule
