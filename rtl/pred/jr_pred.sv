// Intra prediction for stage 2, one 4x4 block per cycle.
// The first block of a TU fetches the TU's references (own source edge store in
// the decision pass, jr_recon otherwise), works out availability and
// substitution, filters them and leaves a TU context that the block engine
// reads for every block of the TU. Every block leaves PRED_LAT cycles after its
// command (PRED_LAT_SHORT for a 4x4 TU after an idle cycle) with its source
// block, read from the source store on the way.
module jr_pred
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input logic         i_ctu_start,
    input jr_ctu_desc_t i_ctu,
    input logic         i_cmd_valid,
    input jr_blk_cmd_t  i_cmd,

    // Source store, stage-2 port
    output logic                                       o_src_rd_en,
    output logic [      SRC_SLOT_W-1:0]                o_src_rd_slot,
    output logic [      SRC_ADDR_W-1:0]                o_src_rd_addr,
    input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] i_src_rd_data,

    // Neighbour references from jr_recon, NB_LAT cycles
    output logic                               o_nb_rd_en,
    output logic                               o_nb_rd_sd,
    output logic [         1:0]                o_nb_rd_level,
    output logic [         1:0]                o_nb_rd_comp,
    output logic [         3:0]                o_nb_rd_x4,
    output logic [         3:0]                o_nb_rd_y4,
    input  logic [  REF_SIDE:0][BIT_DEPTH-1:0] i_nb_rd_top,
    input  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] i_nb_rd_left,
    input  logic                               i_nb_busy,

    // Prediction and source block out
    output logic                              o_blk_valid,
    output jr_blk_cmd_t                       o_blk_cmd,
    output logic        [15:0][BIT_DEPTH-1:0] o_blk_pred,
    output logic        [15:0][BIT_DEPTH-1:0] o_blk_src,

    output logic o_idle
);

  localparam int LAST = PRED_LAT - 1;
  localparam int SKIP_STAGE = 5;
  localparam int COORD_W = 16;

  typedef logic signed [COORD_W-1:0] coord_t;

  // Command and source pipeline
  logic [LAST:1] valid_r;
  jr_blk_cmd_t cmd_r[LAST:1];
  logic [LAST:1] first_r;
  logic [SKIP_STAGE-1:1] short_r;
  logic short_in;
  logic short_jump;
  logic [LAST:1] valid_nxt;
  logic [LAST:1] first_nxt;
  logic [15:0][BIT_DEPTH-1:0] src_r[LAST:2];
  logic [3:0] bx0;
  logic [3:0] by0;
  logic [3:0] bx1_r;
  logic [3:0] by1_r;
  logic [15:0][BIT_DEPTH-1:0] src1;

  // CTU state
  logic [CTU_COORD_W-1:0] ctu_x_r;
  logic [CTU_COORD_W-1:0] ctu_y_r;
  logic [CTU_ADDR_W-1:0] ctu_addr_r;
  logic [CTU_ADDR_W-1:0] slice_addr_r;
  logic [SRC_SLOT_W-1:0] src_slot_r;
  logic [PIC_DIM_W-1:0] pic_w8_r;
  logic [PIC_DIM_W-1:0] pic_h8_r;
  logic [CTU_COORD_W:0] ctus_per_row_r;
  logic bd10_r;
  logic ctu_new_r;
  logic left_ok_r;
  logic above_ok_r;
  logic above_left_ok_r;
  logic above_right_ok_r;

  // Availability and substitution
  logic [REF_ALL_UNITS-1:0] avail1;
  logic [REF_ALL_UNITS-1:0] avail2_r;
  logic [REF_ALL_UNITS-1:0] avail3_r;
  logic [REF_ALL_UNITS-1:0][UNIT_IDX_W-1:0] sub_unit2;
  logic [REF_ALL_UNITS-1:0] sub_last2;
  logic [REF_ALL_UNITS-1:0][UNIT_IDX_W-1:0] sub_unit3_r;
  logic [REF_ALL_UNITS-1:0] sub_last3_r;
  logic any_avail2;
  logic any_avail3_r;

  // Own source references
  logic [REF_SIDE:0][BIT_DEPTH-1:0] own_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] own_left;
  logic [REF_SIDE:0][BIT_DEPTH-1:0] own_top3_r;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] own_left3_r;

  // TU context
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] ctx_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] ctx_left;
  logic [BIT_DEPTH-1:0] ctx_corner;
  logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] ctx_proj;
  logic [BIT_DEPTH-1:0] ctx_dc;
  logic ctx_bd10;

  logic block_valid;
  jr_blk_cmd_t block_cmd;
  logic [15:0][BIT_DEPTH-1:0] block_pred;
  logic [15:0][BIT_DEPTH-1:0] block_src;

  // CTU descriptor and per-frame limits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_x_r <= '0;
      ctu_y_r <= '0;
      ctu_addr_r <= '0;
      slice_addr_r <= '0;
      src_slot_r <= '0;
      pic_w8_r <= '0;
      pic_h8_r <= '0;
      ctus_per_row_r <= '0;
      bd10_r <= 1'b0;
    end else if (i_ctu_start) begin
      ctu_x_r <= i_ctu.x;
      ctu_y_r <= i_ctu.y;
      ctu_addr_r <= i_ctu.addr;
      slice_addr_r <= i_ctu.slice_addr;
      src_slot_r <= i_ctu.src_slot;
      pic_w8_r <= (i_cfg.pic_w + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
      pic_h8_r <= (i_cfg.pic_h + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
      ctus_per_row_r <= (CTU_COORD_W + 1)'((i_cfg.pic_w + PIC_DIM_W'(63)) >> CTB_LOG2);
      bd10_r <= (BIT_DEPTH > 8) && i_cfg.fmt_p010;
    end
  end

  // Slice checks of the neighbouring CTUs, one cycle after the descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_new_r <= 1'b0;
      left_ok_r <= 1'b0;
      above_ok_r <= 1'b0;
      above_left_ok_r <= 1'b0;
      above_right_ok_r <= 1'b0;
    end else begin
      ctu_new_r <= i_ctu_start;
      if (ctu_new_r) begin
        left_ok_r <= (ctu_x_r != '0) && (ctu_addr_r - CTU_ADDR_W'(1) >= slice_addr_r);
        above_ok_r <= (ctu_y_r != '0) && (ctu_addr_r - CTU_ADDR_W'(ctus_per_row_r) >= slice_addr_r);
        above_left_ok_r <= (ctu_x_r != '0) && (ctu_y_r != '0) &&
            (ctu_addr_r - CTU_ADDR_W'(ctus_per_row_r) - CTU_ADDR_W'(1) >= slice_addr_r);
        above_right_ok_r <= (ctu_y_r != '0) &&
            ((CTU_COORD_W + 1)'(ctu_x_r) + 1'b1 < ctus_per_row_r) &&
            (ctu_addr_r - CTU_ADDR_W'(ctus_per_row_r) + CTU_ADDR_W'(1) >= slice_addr_r);
      end
    end
  end

  function automatic logic [7:0] morton(input logic [3:0] bx, input logic [3:0] by);
    return {by[3], bx[3], by[2], bx[2], by[1], bx[1], by[0], bx[0]};
  endfunction

  // Availability of the 4x4 luma block holding (xn, yn), CTU-relative. With same-depth
  // references (level_log2 above 0) a sample inside the CTU also needs the block of the
  // current level that holds it to lie inside the picture, since only such a block is decided.
  function automatic logic sample_avail(input coord_t xn, input coord_t yn, input logic [7:0] cur,
                                        input logic [2:0] level_log2);
    coord_t gx;
    coord_t gy;
    coord_t block_mask;
    logic   ok;
    gx = coord_t'({ctu_x_r, 6'd0}) + xn;
    gy = coord_t'({ctu_y_r, 6'd0}) + yn;
    if (gx < 0 || gy < 0 || gx >= coord_t'(pic_w8_r) || gy >= coord_t'(pic_h8_r) || yn >= 64) begin
      ok = 1'b0;
    end else if (xn >= 64) begin
      ok = (yn < 0) && above_right_ok_r;
    end else if (xn < 0 && yn < 0) begin
      ok = above_left_ok_r;
    end else if (xn < 0) begin
      ok = left_ok_r;
    end else if (yn < 0) begin
      ok = above_ok_r;
    end else begin
      ok = morton(xn[5:2], yn[5:2]) < cur;
      if (level_log2 != '0) begin
        block_mask = coord_t'((1 << int'(level_log2)) - 1);
        ok = ok && (gx - (xn & block_mask) + (block_mask + 1) <= coord_t'(pic_w8_r)) &&
            (gy - (yn & block_mask) + (block_mask + 1) <= coord_t'(pic_h8_r));
      end
    end
    return ok;
  endfunction

  // Source read straight from the command, so that a block's edges are in
  // the store before the next command fetches its references
  always_comb begin
    logic [2:0] width_log;
    logic [5:0] col_mask;
    width_log = i_cmd.log2_size - 3'd2;
    col_mask = 6'((1 << width_log) - 1);
    bx0 = i_cmd.x4 + 4'(i_cmd.blk & col_mask);
    by0 = i_cmd.y4 + 4'(i_cmd.blk >> width_log);
  end

  always_comb begin
    o_src_rd_en   = i_cmd_valid;
    o_src_rd_slot = src_slot_r;
    case (i_cmd.comp)
      COMP_CB: o_src_rd_addr = SRC_BASE_CB + SRC_ADDR_W'({by0[2:0], bx0[2:1]});
      COMP_CR: o_src_rd_addr = SRC_BASE_CR + SRC_ADDR_W'({by0[2:0], bx0[2:1]});
      default: o_src_rd_addr = SRC_ADDR_W'({by0, bx0[3:1]});
    endcase
  end

  // Stage 1: availability of every reference unit
  always_comb begin
    logic chroma;
    int unit_count;
    coord_t x0;
    coord_t y0;
    coord_t xn;
    coord_t yn;
    logic [7:0] cur;
    logic [2:0] level_log2;
    chroma = (cmd_r[1].comp != COMP_Y);
    level_log2 = (!chroma && !cmd_r[1].recon) ? cmd_r[1].log2_size : 3'd0;
    unit_count = 1 << (int'(cmd_r[1].log2_size) - 1);
    x0 = coord_t'({cmd_r[1].x4, 2'b00}) <<< chroma;
    y0 = coord_t'({cmd_r[1].y4, 2'b00}) <<< chroma;
    cur = morton(x0[5:2], y0[5:2]);
    avail1 = '0;
    for (int j = 0; j < REF_UNITS; j++) begin
      xn = x0 - 1;
      yn = (coord_t'({cmd_r[1].y4, 2'b00}) + coord_t'(4 * j)) <<< chroma;
      avail1[REF_UNITS-1-j] = (j < unit_count) && sample_avail(xn, yn, cur, level_log2);
      xn = (coord_t'({cmd_r[1].x4, 2'b00}) + coord_t'(4 * j)) <<< chroma;
      yn = y0 - 1;
      avail1[REF_UNITS+1+j] = (j < unit_count) && sample_avail(xn, yn, cur, level_log2);
    end
    avail1[REF_UNITS] = sample_avail(x0 - 1, y0 - 1, cur, level_log2);
  end

  // Command pipeline. A 4x4 TU with no command in the cycle before it skips
  // stage 5, since none of its references are filtered. The gap keeps it
  // clear of the block ahead in the engine and of that TU's context.
  assign short_in   = i_cmd_valid && (i_cmd.log2_size == 3'd2) && !valid_r[1];
  assign short_jump = valid_r[SKIP_STAGE-1] && short_r[SKIP_STAGE-1];

  always_comb begin
    valid_nxt = {valid_r[LAST-1:1], i_cmd_valid};
    first_nxt = {first_r[LAST-1:1], i_cmd_valid && (i_cmd.blk == '0)};
    valid_nxt[SKIP_STAGE] = valid_r[SKIP_STAGE-1] && !short_jump;
    first_nxt[SKIP_STAGE] = first_r[SKIP_STAGE-1] && !short_jump;
    valid_nxt[SKIP_STAGE+1] = valid_r[SKIP_STAGE] || short_jump;
    first_nxt[SKIP_STAGE+1] = first_r[SKIP_STAGE] || short_jump;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
      short_r <= '0;
    end else if (i_abort) begin
      valid_r <= '0;
      first_r <= '0;
      short_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      first_r <= first_nxt;
      short_r <= {short_r[SKIP_STAGE-2:1], short_in};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      cmd_r[1] <= i_cmd;
    end
    for (int s = 2; s <= LAST; s++) begin
      if (valid_r[s-1]) begin
        cmd_r[s] <= cmd_r[s-1];
      end
    end
    if (short_jump) begin
      cmd_r[SKIP_STAGE+1] <= cmd_r[SKIP_STAGE-1];
    end
    if (valid_r[1]) begin
      src_r[2] <= src1;
    end
    for (int s = 3; s <= LAST; s++) begin
      if (valid_r[s-1]) begin
        src_r[s] <= src_r[s-1];
      end
    end
    if (short_jump) begin
      src_r[SKIP_STAGE+1] <= src_r[SKIP_STAGE-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      bx1_r <= bx0;
      by1_r <= by0;
    end
    if (first_r[1]) begin
      avail2_r <= avail1;
    end
  end

  // Stage 1: source block, capture, reference fetch
  always_comb begin
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        src1[r*4+c] = i_src_rd_data[r*SRC_TILE_W+int'({bx1_r[0], 2'(c)})];
      end
    end
  end

  jr_pred_edge_store #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_src_edges (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (valid_r[1]),
      .i_wr_level(1'b0),
      .i_wr_comp (cmd_r[1].comp),
      .i_wr_bx   (bx1_r),
      .i_wr_by   (by1_r),
      .i_wr_blk  (src1),
      .i_rd_en   (first_r[1] && !cmd_r[1].recon && (cmd_r[1].comp != COMP_Y)),
      .i_rd_level(1'b0),
      .i_rd_comp (cmd_r[1].comp),
      .i_rd_bx   (cmd_r[1].x4),
      .i_rd_by   (cmd_r[1].y4),
      .o_top     (own_top),
      .o_left    (own_left)
  );

  // Decision-pass luma reads its references inside the CTU from its own level's edges
  assign o_nb_rd_en    = first_r[1];
  assign o_nb_rd_sd    = !cmd_r[1].recon && (cmd_r[1].comp == COMP_Y);
  assign o_nb_rd_level = 2'(cmd_r[1].log2_size - 3'd2);
  assign o_nb_rd_comp = cmd_r[1].comp;
  assign o_nb_rd_x4   = cmd_r[1].x4;
  assign o_nb_rd_y4   = cmd_r[1].y4;

  // Substitution source of every unit: the nearest available unit before it
  // in substitution order, else the first available one
  always_comb begin
    logic [UNIT_IDX_W-1:0] first_unit;
    logic found;
    any_avail2 = |avail2_r;
    first_unit = '0;
    for (int u = REF_ALL_UNITS - 1; u >= 0; u--) begin
      if (avail2_r[u]) begin
        first_unit = UNIT_IDX_W'(u);
      end
    end
    for (int u = 0; u < REF_ALL_UNITS; u++) begin
      sub_unit2[u] = first_unit;
      found = 1'b0;
      for (int k = 0; k < u; k++) begin
        if (avail2_r[k]) begin
          sub_unit2[u] = UNIT_IDX_W'(k);
          found = 1'b1;
        end
      end
      sub_last2[u] = found;
    end
  end

  // Stage 2: own edge data out of the store
  always_ff @(posedge i_clk) begin
    if (first_r[2]) begin
      avail3_r <= avail2_r;
      sub_unit3_r <= sub_unit2;
      sub_last3_r <= sub_last2;
      any_avail3_r <= any_avail2;
      own_top3_r <= own_top;
      own_left3_r <= own_left;
    end
  end

  // Stages 3 to 5: merge, substitution, filtering and TU context
  jr_pred_ref #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_ref (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bd10      (bd10_r),
      .i_first     (first_r[5:3]),
      .i_short     (short_r[4]),
      .i_cmd3      (cmd_r[3]),
      .i_cmd4      (cmd_r[4]),
      .i_cmd5      (cmd_r[5]),
      .i_avail     (avail3_r),
      .i_sub_unit  (sub_unit3_r),
      .i_sub_last  (sub_last3_r),
      .i_any_avail (any_avail3_r),
      .i_own_top   (own_top3_r),
      .i_own_left  (own_left3_r),
      .i_nb_top    (i_nb_rd_top),
      .i_nb_left   (i_nb_rd_left),
      .o_ctx_top   (ctx_top),
      .o_ctx_left  (ctx_left),
      .o_ctx_corner(ctx_corner),
      .o_ctx_proj  (ctx_proj),
      .o_ctx_dc    (ctx_dc),
      .o_ctx_bd10  (ctx_bd10)
  );

  // Stages 6 to 8: block engine
  // The last stage is held off in the abort cycle, so no block leaves after it
  logic [8:6] engine_valid;

  assign engine_valid = i_abort ? '0 : valid_r[8:6];

  jr_pred_blk #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_blk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (engine_valid),
      .i_cmd6      (cmd_r[6]),
      .i_cmd8      (cmd_r[8]),
      .i_src8      (src_r[8]),
      .i_ctx_top   (ctx_top),
      .i_ctx_left  (ctx_left),
      .i_ctx_corner(ctx_corner),
      .i_ctx_proj  (ctx_proj),
      .i_ctx_dc    (ctx_dc),
      .i_ctx_bd10  (ctx_bd10),
      .o_valid     (block_valid),
      .o_cmd       (block_cmd),
      .o_pred      (block_pred),
      .o_src       (block_src)
  );

  assign o_blk_valid = block_valid;
  assign o_blk_cmd = block_cmd;
  assign o_blk_pred = block_pred;
  assign o_blk_src = block_src;

  assign o_idle = !ctu_new_r && (valid_r == '0) && !block_valid;

  // Fields this unit does not use
  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_frame_start, i_ctu, first_r[LAST], i_nb_busy};

`ifndef SYNTHESIS
  // Decision-pass edges inside the CTU must have passed as blocks before
  logic [2:0][255:0] seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctu_start) begin
      seen_r <= '0;
    end else if (valid_r[1]) begin
      seen_r[cmd_r[1].comp][{by1_r, bx1_r}] <= 1'b1;
    end
  end

  function automatic logic edges_seen(input logic [1:0] comp, input logic [3:0] x4,
                                      input logic [3:0] y4, input logic [2:0] log2_size,
                                      input logic [REF_ALL_UNITS-1:0] avail);
    logic ok;
    int   unit_count;
    int   bx;
    int   by;
    ok = 1'b1;
    unit_count = 1 << (int'(log2_size) - 1);
    for (int j = 0; j < REF_UNITS; j++) begin
      if (j < unit_count) begin
        bx = int'(x4) - 1;
        by = int'(y4) + j;
        if (avail[REF_UNITS-1-j] && bx >= 0) ok &= seen_r[comp][by*16+bx];
        bx = int'(x4) + j;
        by = int'(y4) - 1;
        if (avail[REF_UNITS+1+j] && by >= 0) ok &= seen_r[comp][by*16+bx];
      end
    end
    return ok;
  endfunction

  a_decision_edges_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_r[1] && !cmd_r[1].recon |->
        edges_seen(
      cmd_r[1].comp, cmd_r[1].x4, cmd_r[1].y4, cmd_r[1].log2_size, avail1
  ));

  a_ctu_start_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctu_start |-> (valid_r == '0));

  a_cmd_not_with_ctu_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctu_start |-> !i_cmd_valid);

  a_no_block_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_blk_valid);

  a_short_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short_jump |-> !valid_r[SKIP_STAGE]);

  a_tu_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> (i_cmd.log2_size >= 3'd2) && (i_cmd.log2_size <= 3'd5));
`endif

endmodule
