// Rough decision reference samples
//
// For each PU we gather the 4N+1 source samples around it, substitute the
// unavailable ones and filter them, one stage each, so that the lanes find the
// plain and the filtered line in registers when the PU's first slot arrives.
// Inside the CTU the samples come from a skyline (the bottom row of the last
// PU committed in each column), a left line (the right column of the last PU
// in each row) and one saved corner per row. Outside it they come from the
// CTU's copy of the row above and of the left CTU's last column. The stores
// and each stage have their own clock gate, since they load only on commits
// and gathers.
module jr_rmd_ref
  import jr_pkg::*;
  import jr_rmd_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_abort,
    input logic                 i_bd10,
    input logic [PIC_DIM_W-1:0] i_pic_w8,
    input logic [PIC_DIM_W-1:0] i_pic_h8,

    // CTU setup: row above from the line buffer, left column from the last CTU
    input logic                                 i_setup_start,
    input logic                                 i_above_wr,
    input logic [           3:0]                i_above_word,
    input logic [SRC_TILE_W-1:0][BIT_DEPTH-1:0] i_above_data,

    // Gather request, one per PU, three cycles before its first slot
    input logic                 i_gather,
    input logic [          1:0] i_level,
    input logic [    POS_W-1:0] i_pu_x,
    input logic [    POS_W-1:0] i_pu_y,
    input logic [PIC_DIM_W-1:0] i_ctu_x0,
    input logic [PIC_DIM_W-1:0] i_ctu_y0,

    // Source tiles of committed PUs
    input logic                                       i_commit,
    input logic [                 1:0]                i_commit_kind,
    input logic [                 2:0]                i_commit_tx,
    input logic [                 3:0]                i_commit_ty,
    input logic                                       i_commit_half,
    input logic                                       i_commit_corner,
    input logic [           POS_W-1:0]                i_commit_corner_row,
    input logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] i_commit_tile,

    output logic [    REF_N-1:0][BIT_DEPTH-1:0] o_ref,
    output logic [    REF_N-1:0][BIT_DEPTH-1:0] o_ref_filt,
    output logic [BIT_DEPTH-1:0]                o_dc
);

  localparam int GROUP_W = BIT_DEPTH + 4;
  localparam int DC_SUM_W = BIT_DEPTH + 7;
  localparam int COORD_W = PIC_DIM_W + 2;

  typedef logic [BIT_DEPTH-1:0] sample_t;
  typedef logic signed [COORD_W-1:0] coord_t;

  // Reference stores
  sample_t skyline_r[CTB_SIZE];
  sample_t leftline_r[CTB_SIZE];
  sample_t corner_r[16];
  sample_t above_r[REF_N];
  sample_t left_r[CTB_SIZE];
  sample_t left_next_r[CTB_SIZE];

  // The stores load only on setup and commit slots, so they get their own clock gate
  logic store_clk_en;
  logic store_clk;

  assign store_clk_en = i_setup_start || i_above_wr || i_commit;

  jr_clk_gate u_store_cg (
      .i_clk    (i_clk),
      .i_en     (store_clk_en),
      .i_test_en(1'b0),
      .o_clk    (store_clk)
  );

  // Setup copies. The left CTU has already written its bottom row over the
  // line buffer at x0 - 1, so the corner comes from that CTU's own copy of
  // the row above.
  always_ff @(posedge store_clk) begin
    if (i_setup_start) begin
      above_r[0] <= above_r[REF_CORNER];
    end
  end

  for (genvar i = 0; i < CTB_SIZE; i++) begin : g_setup_left
    always_ff @(posedge store_clk) begin
      if (i_setup_start) begin
        left_r[i] <= left_next_r[i];
      end
    end
  end

  for (genvar i = 1; i < REF_N; i++) begin : g_setup_above
    always_ff @(posedge store_clk) begin
      if (i_above_wr && i_above_word == 4'((i - 1) / SRC_TILE_W)) begin
        above_r[i] <= i_above_data[(i-1)%SRC_TILE_W];
      end
    end
  end

  // Commits
  for (genvar x = 0; x < CTB_SIZE; x++) begin : g_skyline
    logic write;
    sample_t data;
    always_comb begin
      write = 1'b0;
      data  = i_commit_tile[3*SRC_TILE_W+x%SRC_TILE_W];
      if (i_commit && x / SRC_TILE_W == int'(i_commit_tx)) begin
        if (i_commit_kind == COMMIT_BOTTOM) begin
          write = 1'b1;
        end else if (i_commit_kind == COMMIT_BLOCK) begin
          write = ((x % SRC_TILE_W) / 4 == int'(i_commit_half));
        end
      end
    end
    always_ff @(posedge store_clk) begin
      if (write) begin
        skyline_r[x] <= data;
      end
    end
  end

  for (genvar y = 0; y < CTB_SIZE; y++) begin : g_leftline
    logic write;
    logic write_next;
    sample_t data;
    always_comb begin
      write = i_commit && (i_commit_kind != COMMIT_BOTTOM) && (y / SRC_TILE_H == int'(i_commit_ty));
      write_next = write && (i_commit_kind == COMMIT_BLOCK) && (i_commit_tx == 3'd7) && i_commit_half;
      if (i_commit_kind == COMMIT_BLOCK) begin
        data = i_commit_tile[(y%SRC_TILE_H)*SRC_TILE_W+4*int'(i_commit_half)+3];
      end else begin
        data = i_commit_tile[(y%SRC_TILE_H)*SRC_TILE_W+SRC_TILE_W-1];
      end
    end
    always_ff @(posedge store_clk) begin
      if (write) begin
        leftline_r[y] <= data;
      end
    end
    always_ff @(posedge store_clk) begin
      if (write_next) begin
        left_next_r[y] <= data;
      end
    end
  end

  // The corner of the next PU in the row is overwritten by this commit, so
  // save it first
  logic [POS_W-1:0] corner_row;
  logic [5:0] corner_col;
  logic corner_write;
  always_comb begin
    corner_write = 1'b0;
    corner_row   = i_commit_ty;
    corner_col   = {i_commit_tx, 3'd7};
    if (i_commit && i_commit_kind == COMMIT_BLOCK) begin
      corner_write = 1'b1;
      corner_col   = {i_commit_tx, i_commit_half, 2'd3};
    end else if (i_commit && i_commit_kind == COMMIT_BOTTOM && i_commit_corner) begin
      corner_write = 1'b1;
      corner_row   = i_commit_corner_row;
    end
  end

  always_ff @(posedge store_clk) begin
    if (corner_write) begin
      corner_r[corner_row] <= skyline_r[corner_col];
    end
  end

  // Gather stage
  logic                    gather_valid_r;
  logic    [          1:0] gather_level_r;
  sample_t                 gather_raw_r   [REF_N];
  logic    [REF_UNITS-1:0] gather_avail_r;

  logic    [REF_UNITS-1:0] avail;
  sample_t                 raw            [REF_N];
  logic    [          5:0] xp;
  logic    [          5:0] yp;
  logic    [          6:0] span;
  coord_t                  x_abs;
  coord_t                  y_abs;
  coord_t                  pic_w;
  coord_t                  pic_h;
  logic    [  2*POS_W-1:0] z_cur;

  always_comb begin
    xp    = {i_pu_x, 2'b00};
    yp    = {i_pu_y, 2'b00};
    span = 7'd2 << i_level;
    x_abs = coord_t'(i_ctu_x0) + coord_t'(xp);
    y_abs = coord_t'(i_ctu_y0) + coord_t'(yp);
    pic_w = coord_t'(i_pic_w8);
    pic_h = coord_t'(i_pic_h8);
    z_cur = zorder(i_pu_x, i_pu_y);
    avail = '0;

    // Left span, R order bottom-up: unit 15 - k holds rows 4k to 4k+3
    for (int k = 0; k < 16; k++) begin
      logic [6:0] y_rel;
      logic order;
      logic [POS_W-1:0] left_x;
      y_rel  = 7'(yp) + 7'(4 * k);
      left_x = i_pu_x - 1'b1;
      if (i_pu_x == '0) begin
        order = (y_rel < 7'd64);
      end else begin
        order = (y_rel < 7'd64) && (zorder(left_x, y_rel[5:2]) < z_cur);
      end
      avail[15-k] = (7'(k) < span) && order && (x_abs >= 1) && (x_abs - 1 < pic_w) &&
        (y_abs + coord_t'(4 * k) < pic_h);
    end

    avail[16] = (x_abs >= 1) && (y_abs >= 1) && (x_abs - 1 < pic_w) && (y_abs - 1 < pic_h);

    for (int k = 0; k < 16; k++) begin
      logic [6:0] x_rel;
      logic order;
      logic [POS_W-1:0] above_y;
      x_rel   = 7'(xp) + 7'(4 * k);
      above_y = i_pu_y - 1'b1;
      if (i_pu_y == '0) begin
        order = 1'b1;
      end else begin
        order = (x_rel < 7'd64) && (zorder(x_rel[5:2], above_y) < z_cur);
      end
      avail[17+k] = (7'(k) < span) && order && (y_abs >= 1) && (y_abs - 1 < pic_h) &&
        (x_abs + coord_t'(4 * k) < pic_w);
    end

    // Samples
    for (int i = 0; i < CTB_SIZE; i++) begin
      logic [6:0] y;
      y = 7'(yp) + 7'(i);
      if (y >= 7'd64) begin
        raw[REF_CORNER-1-i] = '0;
      end else if (i_pu_x == '0) begin
        raw[REF_CORNER-1-i] = left_r[y[5:0]];
      end else begin
        raw[REF_CORNER-1-i] = leftline_r[y[5:0]];
      end
    end

    if (i_pu_y == '0) begin
      raw[REF_CORNER] = above_r[8'(xp)];
    end else if (i_pu_x == '0) begin
      raw[REF_CORNER] = left_r[yp-1'b1];
    end else begin
      raw[REF_CORNER] = corner_r[i_pu_y];
    end

    for (int i = 0; i < CTB_SIZE; i++) begin
      logic [7:0] x;
      x = 8'(xp) + 8'(i);
      if (i_pu_y == '0) begin
        raw[REF_CORNER+1+i] = above_r[x+1'b1];
      end else if (x < 8'd64) begin
        raw[REF_CORNER+1+i] = skyline_r[x[5:0]];
      end else begin
        raw[REF_CORNER+1+i] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      gather_valid_r <= 1'b0;
    end else begin
      gather_valid_r <= i_gather;
    end
  end

  logic gather_clk;

  jr_clk_gate u_gather_cg (
      .i_clk    (i_clk),
      .i_en     (i_gather),
      .i_test_en(1'b0),
      .o_clk    (gather_clk)
  );

  always_ff @(posedge gather_clk) begin
    if (i_gather) begin
      gather_level_r <= i_level;
      gather_avail_r <= avail;
      gather_raw_r   <= raw;
    end
  end

  // Substitution stage (H.265 8.4.4.2.2). Each missing unit takes the last
  // sample of the nearest available unit below it in line order, or the
  // first available sample when there is none below.
  function automatic int unit_first(input int u);
    if (u < 16) return 4 * u;
    if (u == 16) return REF_CORNER;
    return REF_CORNER + 1 + 4 * (u - 17);
  endfunction

  function automatic int unit_last(input int u);
    if (u < 16) return 4 * u + 3;
    if (u == 16) return REF_CORNER;
    return REF_CORNER + 4 + 4 * (u - 17);
  endfunction

  localparam int SCAN_LEVELS = 6;

  logic                    subst_valid_r;
  logic    [          1:0] subst_level_r;
  sample_t                 subst_r       [        REF_N];

  logic    [REF_UNITS-1:0] up_found      [SCAN_LEVELS+1];
  sample_t                 up_value      [SCAN_LEVELS+1] [REF_UNITS];
  logic    [REF_UNITS-1:0] down_found    [SCAN_LEVELS+1];
  sample_t                 down_value    [SCAN_LEVELS+1] [REF_UNITS];
  sample_t                 subst         [        REF_N];
  sample_t                 mid_value;

  always_comb begin
    for (int u = 0; u < REF_UNITS; u++) begin
      up_found[0][u]   = gather_avail_r[u];
      up_value[0][u]   = gather_raw_r[unit_last(u)];
      down_found[0][u] = gather_avail_r[u];
      down_value[0][u] = gather_raw_r[unit_first(u)];
    end
    for (int s = 0; s < SCAN_LEVELS; s++) begin
      for (int u = 0; u < REF_UNITS; u++) begin
        up_found[s+1][u]   = up_found[s][u];
        up_value[s+1][u]   = up_value[s][u];
        down_found[s+1][u] = down_found[s][u];
        down_value[s+1][u] = down_value[s][u];
        if (u >= (1 << s) && !up_found[s][u]) begin
          up_found[s+1][u] = up_found[s][u-(1<<s)];
          up_value[s+1][u] = up_value[s][u-(1<<s)];
        end
        if (u + (1 << s) < REF_UNITS && !down_found[s][u]) begin
          down_found[s+1][u] = down_found[s][u+(1<<s)];
          down_value[s+1][u] = down_value[s][u+(1<<s)];
        end
      end
    end

    mid_value = i_bd10 ? sample_t'(512) : sample_t'(128);
    for (int u = 0; u < REF_UNITS; u++) begin
      for (int i = unit_first(u); i <= unit_last(u); i++) begin
        if (gather_avail_r[u]) begin
          subst[i] = gather_raw_r[i];
        end else if (u > 0 && up_found[SCAN_LEVELS][u-1]) begin
          subst[i] = up_value[SCAN_LEVELS][u-1];
        end else if (down_found[SCAN_LEVELS][0]) begin
          subst[i] = down_value[SCAN_LEVELS][0];
        end else begin
          subst[i] = mid_value;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      subst_valid_r <= 1'b0;
    end else begin
      subst_valid_r <= gather_valid_r;
    end
  end

  logic subst_clk;

  jr_clk_gate u_subst_cg (
      .i_clk    (i_clk),
      .i_en     (gather_valid_r),
      .i_test_en(1'b0),
      .o_clk    (subst_clk)
  );

  always_ff @(posedge subst_clk) begin
    if (gather_valid_r) begin
      subst_level_r <= gather_level_r;
      subst_r       <= subst;
    end
  end

  // Filter stage (H.265 8.4.4.2.3): [1 2 1] and, for 32x32, the strong filter
  localparam int STRONG_W = BIT_DEPTH + 8;

  logic                       filter_valid_r;
  logic    [1:0]              filter_level_r;
  sample_t                    ref_r          [REF_N];
  sample_t                    filt_r         [REF_N];
  logic    [3:0][GROUP_W-1:0] group_left_r;
  logic    [3:0][GROUP_W-1:0] group_top_r;

  sample_t                    smooth         [REF_N];
  sample_t                    bilinear       [REF_N];
  logic                       strong_use;
  logic    [3:0][GROUP_W-1:0] group_left;
  logic    [3:0][GROUP_W-1:0] group_top;

  function automatic int dc_group(input int i);
    return (i < 4) ? 0 : (i < 8) ? 1 : (i < 16) ? 2 : 3;
  endfunction

  function automatic logic signed [BIT_DEPTH+2:0] flatness(input sample_t a, input sample_t b,
                                                           input sample_t mid);
    logic signed [BIT_DEPTH+2:0] d;
    d = $signed({3'b000, a}) + $signed({3'b000, b}) - $signed({2'b00, mid, 1'b0});
    return (d < 0) ? -d : d;
  endfunction

  logic [BIT_DEPTH+1:0] smooth_sum[REF_N];
  logic [STRONG_W-1:0] strong_left[63];
  logic [STRONG_W-1:0] strong_top[63];
  logic signed [BIT_DEPTH+2:0] threshold;
  logic [7:0] edge_low;
  logic [7:0] edge_high;

  always_comb begin
    edge_low  = 8'(REF_CORNER) - (8'd8 << subst_level_r);
    edge_high = 8'(REF_CORNER) + (8'd8 << subst_level_r);
    for (int i = 0; i < REF_N; i++) begin
      smooth_sum[i] = '0;
      smooth[i] = subst_r[i];
      if (i != 0 && i != REF_N - 1 && 8'(i) != edge_low && 8'(i) != edge_high) begin
        smooth_sum[i] = {2'b00, subst_r[i-1]} + {1'b0, subst_r[i], 1'b0} + {2'b00, subst_r[i+1]} +
          (BIT_DEPTH + 2)'(2);
        smooth[i] = smooth_sum[i][BIT_DEPTH+1:2];
      end
    end

    // Bilinear lines from the corner to the two far ends
    for (int i = 0; i < REF_N; i++) begin
      bilinear[i] = subst_r[i];
    end
    for (int y = 0; y < 63; y++) begin
      strong_left[y] = STRONG_W'(63 - y) * STRONG_W'(subst_r[REF_CORNER]) +
        STRONG_W'(y + 1) * STRONG_W'(subst_r[0]) + STRONG_W'(32);
      strong_top[y] = STRONG_W'(63 - y) * STRONG_W'(subst_r[REF_CORNER]) +
        STRONG_W'(y + 1) * STRONG_W'(subst_r[REF_N-1]) + STRONG_W'(32);
      bilinear[REF_CORNER-1-y] = strong_left[y][BIT_DEPTH+5:6];
      bilinear[REF_CORNER+1+y] = strong_top[y][BIT_DEPTH+5:6];
    end
    threshold = i_bd10 ? 32 : 8;
    strong_use = (subst_level_r == 2'd3) &&
        (flatness(subst_r[REF_CORNER], subst_r[REF_N-1], subst_r[REF_CORNER+32]) < threshold) &&
        (flatness(subst_r[REF_CORNER], subst_r[0], subst_r[REF_CORNER-32]) < threshold);

    // DC partial sums over 4, 4, 8 and 16 samples on each side
    group_left = '0;
    group_top = '0;
    for (int i = 0; i < 32; i++) begin
      group_left[dc_group(i)] = group_left[dc_group(i)] + GROUP_W'(subst_r[REF_CORNER-1-i]);
      group_top[dc_group(i)]  = group_top[dc_group(i)] + GROUP_W'(subst_r[REF_CORNER+1+i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      filter_valid_r <= 1'b0;
    end else begin
      filter_valid_r <= subst_valid_r;
    end
  end

  logic filter_clk;

  jr_clk_gate u_filter_cg (
      .i_clk    (i_clk),
      .i_en     (subst_valid_r),
      .i_test_en(1'b0),
      .o_clk    (filter_clk)
  );

  always_ff @(posedge filter_clk) begin
    if (subst_valid_r) begin
      filter_level_r <= subst_level_r;
      ref_r          <= subst_r;
      filt_r         <= strong_use ? bilinear : smooth;
      group_left_r   <= group_left;
      group_top_r    <= group_top;
    end
  end

  // DC value one stage later; lane 8 uses it from the PU's fourth slot on
  logic [BIT_DEPTH-1:0] dc_r;
  logic [ DC_SUM_W-1:0] dc_sum;

  always_comb begin
    dc_sum = DC_SUM_W'(4) << filter_level_r;
    for (int g = 0; g < 4; g++) begin
      if (g <= int'(filter_level_r)) begin
        dc_sum = dc_sum + DC_SUM_W'(group_left_r[g]) + DC_SUM_W'(group_top_r[g]);
      end
    end
    dc_sum = dc_sum >> (3 + filter_level_r);
  end

  always_ff @(posedge i_clk) begin
    if (filter_valid_r) begin
      dc_r <= dc_sum[BIT_DEPTH-1:0];
    end
  end

  for (genvar i = 0; i < REF_N; i++) begin : g_out
    assign o_ref[i]      = ref_r[i];
    assign o_ref_filt[i] = filt_r[i];
  end
  assign o_dc = dc_r;

endmodule
