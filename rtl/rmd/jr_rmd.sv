// Rough mode decision, nine lanes over four batches
//
// A CTU takes 4,096 slots: for each PU size from 4x4 to 32x32 the 256 4x4
// blocks in z-order, each with four batches of nine modes. A master counter
// issues one slot per cycle, and every stage downstream is a plain pipeline
// on the slot number, so the next CTU follows the last slot of this one
// without a gap. References outside the CTU come from our own source line
// buffer and a copy of the left CTU's last column. The candidate lists go
// into a two-slot RAM that stage 2 reads.
module jr_rmd
  import jr_pkg::*;
  import jr_rmd_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096,
    parameter int RDO_CAND = 3
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input  logic         i_desc_valid,
    output logic         o_desc_ready,
    input  jr_ctu_desc_t i_desc,

    output logic                                       o_src_rd_en,
    output logic [      SRC_SLOT_W-1:0]                o_src_rd_slot,
    output logic [      SRC_ADDR_W-1:0]                o_src_rd_addr,
    input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] i_src_rd_data,

    output logic                                o_desc_valid,
    input  logic                                i_desc_ready,
    output jr_ctu_desc_t                        o_desc,
    output logic         [          31:0]       o_satd_ctu,
    output logic         [QG_PER_CTU-1:0][23:0] o_satd_qg,

    // Candidate lists, read by stage 2 with one cycle latency
    input  logic                            i_cand_rd_en,
    input  logic                            i_cand_rd_slot,
    input  logic [PU_IDX_W-1:0]             i_cand_rd_pu,
    output logic [RDO_CAND-1:0][MODE_W-1:0] o_cand_rd_modes,
    input  logic                            i_cand_release,

    output logic o_idle
);

  localparam int CTU_SLOTS = 4096;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CTU_SLOTS - 1);
  // The last gather of a CTU is at slot 3,840, so the next CTU's row-above
  // and left-column copies may be loaded from the slot after it
  localparam logic [SLOT_W-1:0] SETUP_SLOT = SLOT_W'(3841);
  localparam int LINE_WORDS = MAX_PIC_WIDTH / SRC_TILE_W;
  localparam int LINE_ADDR_W = $clog2(LINE_WORDS);
  localparam int LINE_W = SRC_TILE_W * BIT_DEPTH;
  localparam int CAND_DEPTH = 2 * PU_PER_CTU;
  localparam int CAND_ADDR_W = $clog2(CAND_DEPTH);
  localparam int CAND_W = RDO_CAND * MODE_W;
  // Entry s of the slot pipeline holds the slot s + 1 cycles after its gather
  localparam int STAGES = STAGE_ACC;
  localparam int TOK_LANE = 0;
  localparam int TOK_SELECT = STAGE_SELECT - 1;
  localparam int TOK_ORIG = STAGE_SELECT;
  localparam int TOK_SATD = STAGE_SELECT + 1;
  localparam int TOK_ACC = STAGE_ACC - 1;
  localparam int SQRT_W = jr_lambda_pkg::SQRT_LAMBDA_W + 2;
  localparam int SETUP_WORDS = 16;

  typedef logic [BIT_DEPTH-1:0] sample_t;

  // Frame parameters
  logic                  bd10;
  logic [ PIC_DIM_W-1:0] pic_w8;
  logic [ PIC_DIM_W-1:0] pic_h8;
  logic [COST_ADD_W-1:0] cost_mpm0_r;
  logic [COST_ADD_W-1:0] cost_mpm12_r;
  logic [COST_ADD_W-1:0] cost_other_r;
  logic [    SQRT_W-1:0] sqrt_lambda;

  assign bd10 = (BIT_DEPTH == 10) && i_cfg.fmt_p010;
  assign pic_w8 = (i_cfg.pic_w + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
  assign pic_h8 = (i_cfg.pic_h + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
  assign sqrt_lambda = SQRT_W'(jr_lambda_pkg::sqrt_lambda_q8({1'b0, i_cfg.qp})) << (bd10 ? 2 : 0);

  // Bit cost of MPM 0, MPM 1 and 2, and other modes: 2, 3 and 6 bits
  function automatic logic [COST_ADD_W-1:0] bit_cost(input logic [SQRT_W-1:0] sql,
                                                     input logic [2:0] bits);
    logic [SQRT_W+3:0] product;
    product = (SQRT_W + 4)'(sql) * (SQRT_W + 4)'(bits) + (SQRT_W + 4)'(128);
    return COST_ADD_W'(product >> 8);
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      cost_mpm0_r  <= bit_cost(sqrt_lambda, 3'd2);
      cost_mpm12_r <= bit_cost(sqrt_lambda, 3'd3);
      cost_other_r <= bit_cost(sqrt_lambda, 3'd6);
    end
  end

  // Frame activity
  logic frame_active_r;
  logic out_pop;
  jr_ctu_desc_t out_desc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      frame_active_r <= 1'b0;
    end else if (i_frame_start) begin
      frame_active_r <= 1'b1;
    end else if (out_pop && out_desc.last_in_frame) begin
      frame_active_r <= 1'b0;
    end
  end

  // Candidate slots: one per CTU from its setup to its release
  logic [1:0] held_r;
  logic       alloc_slot_r;
  logic       accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      held_r       <= '0;
      alloc_slot_r <= 1'b0;
    end else begin
      if (accept) begin
        alloc_slot_r <= ~alloc_slot_r;
      end
      if (accept && !(i_cand_release && held_r != '0)) begin
        held_r <= held_r + 1'b1;
      end else if (!accept && i_cand_release && held_r != '0) begin
        held_r <= held_r - 1'b1;
      end
    end
  end

  // CTU contexts; the tail of one CTU overlaps the head of the next
  jr_ctu_desc_t                                ctx_desc_r    [2];
  logic         [          1:0][PIC_DIM_W-1:0] ctx_x0_r;
  logic         [          1:0][PIC_DIM_W-1:0] ctx_y0_r;
  logic                                        ctx_next_r;
  logic                                        ctx_cur_r;

  // Setup and schedule
  logic                                        run_r;
  logic         [   SLOT_W-1:0]                cnt_r;
  logic                                        setup_busy_r;
  logic         [          4:0]                setup_word_r;
  logic                                        next_ready_r;
  logic                                        start;
  logic                                        setup_allowed;
  logic                                        setup_read;
  logic         [PIC_DIM_W-1:0]                setup_x0;
  logic         [PIC_DIM_W-1:0]                setup_y0;
  logic                                        above_wr_r;
  logic         [          3:0]                above_word_r;

  assign setup_allowed = !run_r || (cnt_r >= SETUP_SLOT);
  assign o_desc_ready = frame_active_r && !setup_busy_r && !next_ready_r && (held_r != 2'd2) &&
    setup_allowed;
  assign accept = i_desc_valid && o_desc_ready;
  assign start = next_ready_r && (!run_r || cnt_r == LAST_SLOT);

  logic ctx_clk;

  jr_clk_gate u_ctx_cg (
      .i_clk    (i_clk),
      .i_en     (accept),
      .i_test_en(1'b0),
      .o_clk    (ctx_clk)
  );

  always_ff @(posedge ctx_clk) begin
    if (accept) begin
      ctx_desc_r[ctx_next_r]           <= i_desc;
      ctx_desc_r[ctx_next_r].cand_slot <= alloc_slot_r;
      ctx_x0_r[ctx_next_r]             <= PIC_DIM_W'({i_desc.x, 6'd0});
      ctx_y0_r[ctx_next_r]             <= PIC_DIM_W'({i_desc.y, 6'd0});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      ctx_next_r   <= 1'b0;
      setup_busy_r <= 1'b0;
      setup_word_r <= '0;
      next_ready_r <= 1'b0;
    end else begin
      if (accept) begin
        ctx_next_r   <= ~ctx_next_r;
        setup_busy_r <= 1'b1;
        setup_word_r <= '0;
      end else if (setup_busy_r) begin
        setup_word_r <= setup_word_r + 1'b1;
        // Start the CTU while the row above is still being copied. Word w lands
        // three cycles after the accept plus w, and no gather needs it before
        // slot w (a_above_copied).
        if (setup_word_r == '0) begin
          next_ready_r <= 1'b1;
        end
        if (setup_word_r == 5'(SETUP_WORDS)) begin
          setup_busy_r <= 1'b0;
        end
      end
      if (start) begin
        next_ready_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r <= 1'b0;
      cnt_r <= '0;
    end else if (start) begin
      run_r <= 1'b1;
      cnt_r <= '0;
    end else if (run_r) begin
      cnt_r <= cnt_r + 1'b1;
      if (cnt_r == LAST_SLOT) begin
        run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      ctx_cur_r <= 1'b0;
    end else if (start) begin
      ctx_cur_r <= ~ctx_next_r;
    end
  end

  // Row above: 16 words of the line buffer, none on the top CTU row or
  // right of the picture
  assign setup_x0 = ctx_x0_r[~ctx_next_r];
  assign setup_y0 = ctx_y0_r[~ctx_next_r];
  assign setup_read = setup_busy_r && (setup_word_r < 5'(SETUP_WORDS)) && (setup_y0 != '0) &&
    (setup_x0 + PIC_DIM_W'({setup_word_r[3:0], 3'd0}) < pic_w8);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      above_wr_r <= 1'b0;
    end else begin
      above_wr_r <= setup_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_read) begin
      above_word_r <= setup_word_r[3:0];
    end
  end

  // Slot pipeline
  logic [STAGES-1:0] tok_valid_r;
  logic [STAGES-1:0] tok_ctx_r;
  logic [SLOT_W-1:0] tok_slot_r  [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tok_valid_r <= '0;
    end else begin
      tok_valid_r <= {tok_valid_r[STAGES-2:0], run_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_r) begin
      tok_slot_r[0] <= cnt_r;
      tok_ctx_r[0]  <= ctx_cur_r;
    end
  end

  for (genvar s = 1; s < STAGES; s++) begin : g_tok
    always_ff @(posedge i_clk) begin
      if (tok_valid_r[s-1]) begin
        tok_slot_r[s] <= tok_slot_r[s-1];
        tok_ctx_r[s]  <= tok_ctx_r[s-1];
      end
    end
  end

  // Gather request for the PU that starts at this slot
  slot_info_t run_info;
  logic       gather;

  assign run_info = slot_decode(cnt_r);
  assign gather   = run_r && run_info.pu_first;

  // Source reads for the reference commits. A 4x4 block is read in its own
  // third slot, in time for the next block's gather. A larger PU reads its
  // bottom-row tiles, then its right-column tiles, on even slot offsets; the
  // lanes read on odd cycles there, so the two never meet.
  logic             commit_rd;
  logic [      1:0] commit_kind;
  logic [      2:0] commit_tx;
  logic [      3:0] commit_ty;
  logic             commit_half;
  logic             commit_corner;
  logic             commit_r;
  logic [      1:0] commit_kind_r;
  logic [      2:0] commit_tx_r;
  logic [      3:0] commit_ty_r;
  logic             commit_half_r;
  logic             commit_corner_r;
  logic [POS_W-1:0] commit_corner_row_r;

  always_comb begin
    logic [9:0] offset;
    logic [9:0] mask;
    logic [4:0] read;
    logic [4:0] reads;
    logic [4:0] bottom_tiles;
    logic [POS_W:0] size4;
    commit_rd     = 1'b0;
    commit_kind   = COMMIT_BLOCK;
    commit_half   = run_info.bx[0];
    commit_corner = 1'b0;
    commit_tx     = run_info.bx[3:1];
    commit_ty     = run_info.by;
    size4         = (POS_W + 1)'(1) << run_info.level;
    mask          = (10'd16 << (2 * (run_info.level - 2'd1))) - 10'd1;
    offset        = cnt_r[9:0] & mask;
    read          = 5'(offset[9:1] - 9'd1);
    bottom_tiles  = 5'd1 << (run_info.level - 2'd1);
    reads         = 5'd3 << (run_info.level - 2'd1);
    if (run_info.level == 2'd0) begin
      commit_rd = run_r && (cnt_r[1:0] == 2'd2);
    end else if (run_r && !offset[0] && offset >= 10'd2 && offset[9:1] <= 9'(reads)) begin
      commit_rd = 1'b1;
      if (read < bottom_tiles) begin
        commit_kind   = COMMIT_BOTTOM;
        commit_tx     = 3'(run_info.pu_x[3:1] + 3'(read));
        commit_ty     = run_info.pu_y + 4'(size4) - 4'd1;
        commit_corner = (read == bottom_tiles - 5'd1);
      end else begin
        commit_kind = COMMIT_RIGHT;
        commit_tx   = 3'((5'(run_info.pu_x) + 5'(size4) - 5'd1) >> 1);
        commit_ty   = run_info.pu_y + 4'(read - bottom_tiles);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      commit_r <= 1'b0;
    end else begin
      commit_r <= commit_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_rd) begin
      commit_kind_r       <= commit_kind;
      commit_tx_r         <= commit_tx;
      commit_ty_r         <= commit_ty;
      commit_half_r       <= commit_half;
      commit_corner_r     <= commit_corner;
      commit_corner_row_r <= run_info.pu_y;
    end
  end

  // Lane reads: a new tile every second block at 4x4, every second slot above
  slot_info_t                                       select_info;
  slot_info_t                                       orig_info;
  logic                                             lane_rd;
  logic                                             lane_rd_r;
  logic       [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] tile_hold_r;
  logic       [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] tile;
  logic       [                15:0][BIT_DEPTH-1:0] orig_r;

  assign select_info = slot_decode(tok_slot_r[TOK_SELECT]);
  assign orig_info = slot_decode(tok_slot_r[TOK_ORIG]);
  assign lane_rd = tok_valid_r[TOK_SELECT] && ((select_info.level == 2'd0) ?
    (tok_slot_r[TOK_SELECT][2:0] == 3'd0) : !tok_slot_r[TOK_SELECT][0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      lane_rd_r <= 1'b0;
    end else begin
      lane_rd_r <= lane_rd;
    end
  end

  assign tile = lane_rd_r ? i_src_rd_data : tile_hold_r;

  logic tile_clk;

  jr_clk_gate u_tile_cg (
      .i_clk    (i_clk),
      .i_en     (lane_rd_r),
      .i_test_en(1'b0),
      .o_clk    (tile_clk)
  );

  always_ff @(posedge tile_clk) begin
    if (lane_rd_r) begin
      tile_hold_r <= i_src_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_valid_r[TOK_ORIG]) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          orig_r[4*r+c] <= tile[SRC_TILE_W*r+4*int'(orig_info.bx[0])+c];
        end
      end
    end
  end

  // Source store port
  always_comb begin
    o_src_rd_en   = lane_rd || commit_rd;
    o_src_rd_slot = ctx_desc_r[ctx_cur_r].src_slot;
    o_src_rd_addr = SRC_ADDR_W'({commit_ty, commit_tx});
    if (lane_rd) begin
      o_src_rd_slot = ctx_desc_r[tok_ctx_r[TOK_SELECT]].src_slot;
      o_src_rd_addr = SRC_ADDR_W'({select_info.by, select_info.bx[3:1]});
    end
  end

  // Line buffer: bottom row of each CTU, read back by the CTU below
  logic                   line_wr;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [     LINE_W-1:0] line_wdata;
  logic [     LINE_W-1:0] line_rdata;

  assign line_wr = commit_r && commit_kind_r == COMMIT_BLOCK && commit_ty_r == 4'd15 && commit_half_r;
  assign line_wdata = i_src_rd_data[3*SRC_TILE_W+:SRC_TILE_W];

  always_comb begin
    if (line_wr) begin
      line_addr = LINE_ADDR_W'(ctx_x0_r[ctx_cur_r] >> 3) + LINE_ADDR_W'(commit_tx_r);
    end else begin
      line_addr = LINE_ADDR_W'(setup_x0 >> 3) + LINE_ADDR_W'(setup_word_r[3:0]);
    end
  end

  jr_ram_sp #(
      .DEPTH(LINE_WORDS),
      .WIDTH(LINE_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_en   (line_wr || setup_read),
      .i_we   (line_wr),
      .i_addr (line_addr),
      .i_wdata(line_wdata),
      .o_rdata(line_rdata)
  );

  // References
  logic [    REF_N-1:0][BIT_DEPTH-1:0] ref_plain;
  logic [    REF_N-1:0][BIT_DEPTH-1:0] ref_filt;
  logic [BIT_DEPTH-1:0]                ref_dc;

  jr_rmd_ref #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_ref (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_abort            (i_abort),
      .i_bd10             (bd10),
      .i_pic_w8           (pic_w8),
      .i_pic_h8           (pic_h8),
      .i_setup_start      (accept),
      .i_above_wr         (above_wr_r),
      .i_above_word       (above_word_r),
      .i_above_data       (line_rdata),
      .i_gather           (gather),
      .i_level            (run_info.level),
      .i_pu_x             (run_info.pu_x),
      .i_pu_y             (run_info.pu_y),
      .i_ctu_x0           (ctx_x0_r[ctx_cur_r]),
      .i_ctu_y0           (ctx_y0_r[ctx_cur_r]),
      .i_commit           (commit_r),
      .i_commit_kind      (commit_kind_r),
      .i_commit_tx        (commit_tx_r),
      .i_commit_ty        (commit_ty_r),
      .i_commit_half      (commit_half_r),
      .i_commit_corner    (commit_corner_r),
      .i_commit_corner_row(commit_corner_row_r),
      .i_commit_tile      (i_src_rd_data),
      .o_ref              (ref_plain),
      .o_ref_filt         (ref_filt),
      .o_dc               (ref_dc)
  );

  // Lanes
  slot_info_t                            lane_info;
  slot_info_t                            satd_info;
  logic       [LANES-1:0]                pred_valid;
  logic       [     15:0][BIT_DEPTH-1:0] pred       [LANES];
  logic       [LANES-1:0]                satd_valid;
  logic       [LANES-1:0][   SATD_W-1:0] satd;

  assign lane_info = slot_decode(tok_slot_r[TOK_LANE]);
  assign satd_info = slot_decode(tok_slot_r[TOK_SATD]);

  for (genvar l = 0; l < LANE_DIR; l++) begin : g_lane
    jr_rmd_lane_ang #(
        .BIT_DEPTH(BIT_DEPTH),
        .LANE     (l)
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_abort   (i_abort),
        .i_valid   (tok_valid_r[TOK_LANE]),
        .i_info    (lane_info),
        .i_ref     (ref_plain),
        .i_ref_filt(ref_filt),
        .o_valid   (pred_valid[l]),
        .o_pred    (pred[l])
    );
  end

  jr_rmd_lane_dir #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_lane_dir (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (i_abort),
      .i_bd10    (bd10),
      .i_valid   (tok_valid_r[TOK_LANE]),
      .i_info    (lane_info),
      .i_ref     (ref_plain),
      .i_ref_filt(ref_filt),
      .i_dc      (ref_dc),
      .o_valid   (pred_valid[LANE_DIR]),
      .o_pred    (pred[LANE_DIR])
  );

  for (genvar l = 0; l < LANES; l++) begin : g_satd
    jr_rmd_satd #(
        .BIT_DEPTH(BIT_DEPTH)
    ) u_satd (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_abort (i_abort),
        .i_valid (pred_valid[l]),
        .i_block8(satd_info.level != 2'd0),
        .i_sub   (satd_info.sub),
        .i_pred  (pred[l]),
        .i_orig  (orig_r),
        .o_valid (satd_valid[l]),
        .o_satd  (satd[l])
    );
  end

  // Decision
  logic                              cand_wr;
  logic                              cand_ctx;
  logic [  PU_IDX_W-1:0]             cand_pu;
  logic [  RDO_CAND-1:0][MODE_W-1:0] cand_modes;
  logic                              ctu_done;
  logic                              ctu_done_ctx;
  logic [          31:0]             satd_ctu;
  logic [QG_PER_CTU-1:0][      23:0] satd_qg;

  jr_rmd_decide #(
      .RDO_CAND(RDO_CAND)
  ) u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_pic_w8      (pic_w8),
      .i_pic_h8      (pic_h8),
      .i_cost_mpm0   (cost_mpm0_r),
      .i_cost_mpm12  (cost_mpm12_r),
      .i_cost_other  (cost_other_r),
      .i_ctu_x0      (ctx_x0_r),
      .i_ctu_y0      (ctx_y0_r),
      .i_valid       (tok_valid_r[TOK_ACC]),
      .i_ctx         (tok_ctx_r[TOK_ACC]),
      .i_info        (slot_decode(tok_slot_r[TOK_ACC])),
      .i_satd        (satd),
      .o_cand_wr     (cand_wr),
      .o_cand_ctx    (cand_ctx),
      .o_cand_pu     (cand_pu),
      .o_cand_modes  (cand_modes),
      .o_ctu_done    (ctu_done),
      .o_ctu_done_ctx(ctu_done_ctx),
      .o_satd_ctu    (satd_ctu),
      .o_satd_qg     (satd_qg)
  );

  // Candidate RAM, slot 1 above slot 0
  logic [CAND_ADDR_W-1:0] cand_wr_addr;
  logic [CAND_ADDR_W-1:0] cand_rd_addr;

  assign cand_wr_addr = CAND_ADDR_W'(cand_pu) +
    (ctx_desc_r[cand_ctx].cand_slot ? CAND_ADDR_W'(PU_PER_CTU) : '0);
  assign cand_rd_addr = CAND_ADDR_W'(i_cand_rd_pu) +
    (i_cand_rd_slot ? CAND_ADDR_W'(PU_PER_CTU) : '0);

  jr_ram_1r1w #(
      .DEPTH(CAND_DEPTH),
      .WIDTH(CAND_W)
  ) u_cand (
      .i_clk    (i_clk),
      .i_wr_en  (cand_wr),
      .i_wr_addr(cand_wr_addr),
      .i_wr_data(cand_modes),
      .i_rd_en  (i_cand_rd_en),
      .i_rd_addr(cand_rd_addr),
      .o_rd_data(o_cand_rd_modes)
  );

  // Output queue. Each entry holds a candidate slot, so two entries are enough.
  typedef struct packed {
    jr_ctu_desc_t                desc;
    logic [31:0]                 satd_ctu;
    logic [QG_PER_CTU-1:0][23:0] satd_qg;
  } out_entry_t;

  out_entry_t       out_r          [2];
  logic             out_head_r;
  logic             out_tail_r;
  logic       [1:0] out_count_r;
  out_entry_t       out_push_entry;

  assign out_pop = o_desc_valid && i_desc_ready;
  assign out_push_entry = '{
          desc: ctx_desc_r[ctu_done_ctx],
          satd_ctu: satd_ctu,
          satd_qg: satd_qg
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      out_head_r  <= 1'b0;
      out_tail_r  <= 1'b0;
      out_count_r <= '0;
    end else begin
      if (ctu_done) begin
        out_tail_r <= ~out_tail_r;
      end
      if (out_pop) begin
        out_head_r <= ~out_head_r;
      end
      if (ctu_done && !out_pop) begin
        out_count_r <= out_count_r + 1'b1;
      end else if (!ctu_done && out_pop) begin
        out_count_r <= out_count_r - 1'b1;
      end
    end
  end

  logic queue_clk;

  jr_clk_gate u_queue_cg (
      .i_clk    (i_clk),
      .i_en     (ctu_done),
      .i_test_en(1'b0),
      .o_clk    (queue_clk)
  );

  always_ff @(posedge queue_clk) begin
    if (ctu_done) begin
      out_r[out_tail_r] <= out_push_entry;
    end
  end

  assign o_desc_valid = (out_count_r != '0);
  assign out_desc     = out_r[out_head_r].desc;
  assign o_desc       = out_desc;
  assign o_satd_ctu   = out_r[out_head_r].satd_ctu;
  assign o_satd_qg    = out_r[out_head_r].satd_qg;

  // CTUs from their acceptance to the end of the decision pipeline
  logic [1:0] open_ctus_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      open_ctus_r <= '0;
    end else if (accept && !ctu_done) begin
      open_ctus_r <= open_ctus_r + 1'b1;
    end else if (!accept && ctu_done) begin
      open_ctus_r <= open_ctus_r - 1'b1;
    end
  end

  // Stage 2 reads the candidate RAM on our clock while it is busy, and the top
  // level opens our gate for those reads, so held slots do not keep us busy
  assign o_idle = (open_ctus_r == '0) && (out_count_r == '0) && !above_wr_r;

  logic unused;
  assign unused = ^{i_cfg, satd_valid, run_info, select_info, orig_info, satd_info};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lane_rd && commit_rd));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(line_wr && setup_read));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctu_done |-> out_count_r != 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_pop |-> out_count_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready && !i_abort |=> $stable(
      o_desc
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_release |-> held_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> held_r != 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctu_done |-> open_ctus_r != '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_busy_r || next_ready_r || run_r || (tok_valid_r != '0) |-> !o_idle);

  // A gather on the top row finds every word of the row above it reads
  logic [4:0] above_last_word;

  assign above_last_word = 5'(({run_info.pu_x, 2'b00} + (7'd8 << run_info.level) - 7'd1) >> 3);

  a_above_copied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gather && run_info.pu_y == '0 && setup_busy_r |-> setup_word_r >= above_last_word + 5'd2);

  // The lanes' valid chains open their stage clock gates, so each must follow
  // the slot tokens exactly, also after reset and abort
  slot_info_t             acc_info;
  logic       [LANES-1:0] pred_expected;
  logic       [LANES-1:0] satd_expected;
  logic                   unused_acc_info;

  assign acc_info = slot_decode(tok_slot_r[TOK_ACC]);
  assign unused_acc_info = ^acc_info;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      pred_expected[l] = tok_valid_r[TOK_SATD] &&
          (l == LANE_DIR || lane_active(l, int'(satd_info.batch)));
      satd_expected[l] = tok_valid_r[TOK_ACC] && acc_info.satd_out &&
          (l == LANE_DIR || lane_active(l, int'(acc_info.batch)));
    end
  end

  a_pred_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_valid == pred_expected);

  a_satd_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) satd_valid == satd_expected);
`endif
endmodule
