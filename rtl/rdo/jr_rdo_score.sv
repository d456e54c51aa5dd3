// Scoring side of the decision pass. Evaluations retire in issue order once their
// rate and SSE are both back: stage A adds up the rates (the mode rate reads the best
// modes already chosen for the left and above PUs of the same size), stage B scales
// them by lambda and stage C keeps each PU's best candidate, compares every level
// with the sum of its children and sums the 64x64 costs. Chroma modes are compared
// per CU the same way.
module jr_rdo_score
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rdo_dec_pkg::*;
  import jr_pred_pkg::jr_sd_best_t;
#(
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTU setup
    input logic                               i_start,
    input jr_ctx_set_t                        i_ctx,
    input logic                               i_bd10,
    input logic        [     3:0]             i_lim8_x,
    input logic        [     3:0]             i_lim8_y,
    input logic        [QP_W-1:0]             i_qp0,
    input logic                               i_left_avail,
    input logic                               i_above_avail,
    input logic        [    15:0][MODE_W-1:0] i_left_modes,
    input logic        [     7:0][       1:0] i_left_depth,
    input logic        [     7:0][       1:0] i_above_depth,

    // Evaluations as issued
    input logic       i_issue,
    input logic       i_issue_chroma,
    input logic [1:0] i_issue_quad,

    // 64x64 candidates that the work plan keeps
    input logic [RDO_CAND-1:0] i_keep64,

    // Walk state of the issue side
    input logic       i_luma_wait,
    input logic       i_chroma_wait,
    input logic       i_chroma_walk_end,
    input logic       i_chroma_all,
    input logic [1:0] i_chroma_q,

    // Heads of the evaluation, rate and SSE queues
    input  eval_t            i_eval_head,
    input  logic             i_eval_empty,
    input  logic  [RATE_W:0] i_rate_head,
    input  logic             i_rate_empty,
    input  logic  [    31:0] i_sse_head,
    input  logic             i_sse_empty,
    output logic             o_take,

    // Best candidate of each decided luma PU, for the same-depth references
    output logic        o_sd_best_valid,
    output jr_sd_best_t o_sd_best,

    // Decision
    output logic                          o_luma_done,
    output logic                          o_chroma_done,
    output logic [       3:0][       9:0] o_quad_pending,
    output logic                          o_done,
    output logic [       3:0]             o_quad_ready,
    output logic                          o_win64,
    output logic [      20:0]             o_split,
    output logic [      63:0]             o_nxn,
    output logic [     255:0][MODE_W-1:0] o_map4,
    output logic [      63:0][MODE_W-1:0] o_map8,
    output logic [      15:0][MODE_W-1:0] o_map16,
    output logic [       3:0][MODE_W-1:0] o_map32,
    output logic [MODE_W-1:0]             o_mode64,
    output logic [      63:0][       2:0] o_chroma_pm
);

  logic  [       9:0]      luma_pending_r;
  logic                    luma_issue;
  logic                    luma_retire;
  logic  [      20:0]      split_r;
  logic  [       3:0][9:0] quad_pending_r;
  logic                    luma_done_r;
  logic                    chroma_done_r;

  // Stage A: rates of one evaluation. A PU end in B, P or C holds the next PU back,
  // because its mode rate reads the best modes that C writes.
  logic                    a_busy;
  logic                    b_valid_r;
  logic                    c_valid_r;
  eval_t                   b_eval_r;
  eval_t                   c_eval_r;
  eval_t                   p_eval_r;
  logic                    p_valid_r;

  // Only the PU just before in z-order can still be open, and only as a left or
  // above neighbour. In B and P the PU waits. In C its best mode is either the
  // one held so far or the candidate in C, so we work out the mode rate for both and
  // let C's compare pick one at the end of the stage, to keep that compare off the
  // mode-rate path.
  logic  [MODE_W-1:0]      c_best_mode;
  logic  [       3:0]      c_best_slot;
  logic  [       3:0]      best_slot_r;
  logic                    c_take;
  logic  [MODE_W-1:0]      best_mode_r;
  logic  [       7:0]      a_left_pu;
  logic  [       7:0]      a_above_pu;
  logic                    a_has_left;
  logic                    a_has_above;
  logic                    b_open;
  logic                    p_open;
  logic                    c_open;
  logic                    fwd_left;
  logic                    fwd_above;

  always_comb begin
    a_left_pu = 8'(zorder16(
      x4_of(
        z4_of(i_eval_head.level, i_eval_head.pu)
      ) - 4'd1,
      y4_of(
        z4_of(i_eval_head.level, i_eval_head.pu))
    ) >> (2 * i_eval_head.level));
    a_above_pu = 8'(zorder16(
      x4_of(
        z4_of(i_eval_head.level, i_eval_head.pu)
      ),
      y4_of(
        z4_of(i_eval_head.level, i_eval_head.pu)) - 4'd1
    ) >> (2 * i_eval_head.level));
    a_has_left = (x4_of(z4_of(i_eval_head.level, i_eval_head.pu)) != '0);
    a_has_above = (y4_of(z4_of(i_eval_head.level, i_eval_head.pu)) != '0);
    b_open = b_valid_r && b_eval_r.last_of_pu && !b_eval_r.chroma && !i_eval_head.chroma &&
        b_eval_r.level == i_eval_head.level && b_eval_r.level != 3'(LVL_64);
    p_open = p_valid_r && p_eval_r.last_of_pu && !p_eval_r.chroma && !i_eval_head.chroma &&
        p_eval_r.level == i_eval_head.level && p_eval_r.level != 3'(LVL_64);
    c_open = c_valid_r && c_eval_r.last_of_pu && !c_eval_r.chroma && !i_eval_head.chroma &&
        c_eval_r.level == i_eval_head.level && c_eval_r.level != 3'(LVL_64);
    a_busy = (b_open && ((a_has_left && b_eval_r.pu == a_left_pu) ||
                         (a_has_above && b_eval_r.pu == a_above_pu))) ||
        (p_open && ((a_has_left && p_eval_r.pu == a_left_pu) ||
                    (a_has_above && p_eval_r.pu == a_above_pu)));
    fwd_left = c_open && a_has_left && c_eval_r.pu == a_left_pu;
    fwd_above = c_open && a_has_above && c_eval_r.pu == a_above_pu;
  end

  assign o_take = !i_eval_empty && !i_rate_empty && !i_sse_empty && !a_busy;

  // Bin costs of the CTU's context snapshot. The snapshot holds still for the whole
  // pass, so we look the costs up once at the start and keep the table off stage A.
  logic [1:0][       1:0][RATE_W-1:0] cost_cbf_luma_r;
  logic [1:0][RATE_W-1:0]             cost_prev_intra_r;
  logic [1:0][RATE_W-1:0]             cost_part_mode_r;
  logic [2:0][       1:0][RATE_W-1:0] cost_split_r;
  logic [1:0][RATE_W-1:0]             cost_cbf_chroma_r;
  logic [1:0][RATE_W-1:0]             cost_chroma_mode_r;

  // cbf_cb or cbf_cr of a 64x64 CU by the number of its four TUs with a cbf: the flag
  // at depth 0, then one flag per TU when any is set
  logic [4:0][RATE_W-1:0]             cost_cbf_chroma64_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int b = 0; b < 2; b++) begin
        cost_cbf_luma_r[0][b] <= bin_cost(i_ctx[CTX_CBF_LUMA], 1'(b));
        cost_cbf_luma_r[1][b] <= bin_cost(i_ctx[CTX_CBF_LUMA+1], 1'(b));
        cost_prev_intra_r[b]  <= bin_cost(i_ctx[CTX_PREV_INTRA], 1'(b));
        cost_part_mode_r[b]   <= bin_cost(i_ctx[CTX_PART_MODE], 1'(b));
        cost_cbf_chroma_r[b]  <= bin_cost(i_ctx[CTX_CBF_CHROMA], 1'(b));
        for (int c = 0; c < 3; c++) cost_split_r[c][b] <= bin_cost(i_ctx[CTX_SPLIT_CU+c], 1'(b));
      end
      cost_chroma_mode_r[0]  <= bin_cost(i_ctx[CTX_CHROMA_MODE], 1'b0);
      cost_chroma_mode_r[1]  <= bin_cost(i_ctx[CTX_CHROMA_MODE], 1'b1) + RATE_W'(2 * 32768);
      cost_cbf_chroma64_r[0] <= bin_cost(i_ctx[CTX_CBF_CHROMA], 1'b0);
      for (int n = 1; n < 5; n++) begin
        cost_cbf_chroma64_r[n] <= bin_cost(i_ctx[CTX_CBF_CHROMA], 1'b1) +
            RATE_W'(n) * bin_cost(i_ctx[CTX_CBF_CHROMA+1], 1'b1) +
            RATE_W'(4 - n) * bin_cost(i_ctx[CTX_CBF_CHROMA+1], 1'b0);
      end
    end
  end

  // A split context never passes 2 and a cbf count never passes 4, so the last entry of
  // each table also answers the values above, which keeps every read inside its table
  function automatic logic [1:0][RATE_W-1:0] split_costs(input logic [1:0] ctx_inc,
                                                         input logic [2:0][1:0][RATE_W-1:0] costs);
    case (ctx_inc)
      2'd0: return costs[0];
      2'd1: return costs[1];
      default: return costs[2];
    endcase
  endfunction

  function automatic logic [RATE_W-1:0] cbf_chroma64_cost(input logic [2:0] count,
                                                          input logic [4:0][RATE_W-1:0] costs);
    case (count)
      3'd0: return costs[0];
      3'd1: return costs[1];
      3'd2: return costs[2];
      3'd3: return costs[3];
      default: return costs[4];
    endcase
  endfunction

  // Decided state
  logic [     255:0][MODE_W-1:0] map4_r;
  logic [      63:0][MODE_W-1:0] map8_r;
  logic [      15:0][MODE_W-1:0] map16_r;
  logic [       3:0][MODE_W-1:0] map32_r;

  logic [MODE_W-1:0]             a_left;
  logic [MODE_W-1:0]             a_above;
  logic [MODE_W-1:0]             a_left_keep;
  logic [MODE_W-1:0]             a_above_keep;
  logic [MODE_W-1:0]             a_left_new;
  logic [MODE_W-1:0]             a_above_new;
  logic [RATE_W-1:0]             a_rate_luma;
  logic [RATE_W-1:0]             a_rate_keep;
  logic [RATE_W-1:0]             a_rate_new;
  logic [       7:0]             a_z4;
  logic [       3:0]             a_x4;
  logic [       3:0]             a_y4;
  logic [       7:0]             a_left_z4;
  logic [       7:0]             a_above_z4;
  logic [RATE_W-1:0]             a_resid;
  logic                          a_cbf;
  logic [RATE_W-1:0]             a_rate_main;
  logic [RATE_W-1:0]             a_rate64;
  logic [RATE_W-1:0]             a_rate_struct0;
  logic [RATE_W-1:0]             a_rate_struct1;
  logic [RATE_W-1:0]             a_mode64;
  logic [       1:0]             a_depth;
  logic [       1:0]             a_split_ctx;
  logic [       7:0]             cbf_mask_r;
  logic [       7:0]             a_cbf_mask;
  logic [RATE_W-1:0]             racc_r;
  logic [RATE_W-1:0]             a_racc;
  logic [RATE_W-1:0]             a_cbf_chroma;
  logic [       2:0]             a_cbf_count_cb;
  logic [       2:0]             a_cbf_count_cr;
  logic [RATE_W-1:0]             a_cmode_rate;
  logic [       1:0]             a_split_ctx_64;
  logic [COST_W-1:0]             s64_split0_r;
  logic [COST_W-1:0]             s64_split1_r;

  always_comb begin
    a_z4 = z4_of(i_eval_head.level, i_eval_head.pu);
    a_x4 = x4_of(a_z4);
    a_y4 = y4_of(a_z4);
    a_left_z4 = zorder16(a_x4 - 4'd1, a_y4);
    a_above_z4 = zorder16(a_x4, a_y4 - 4'd1);
    if (a_x4 != '0) begin
      a_left = map_at(i_eval_head.level, a_left_z4, map4_r, map8_r, map16_r, map32_r);
    end else begin
      a_left = i_left_avail ? i_left_modes[a_y4] : MODE_W'(MODE_DC);
    end
    a_above = (a_y4 != '0) ?
        map_at(i_eval_head.level, a_above_z4, map4_r, map8_r, map16_r, map32_r) : MODE_W'(MODE_DC);
    a_left_keep = fwd_left ? best_mode_r : a_left;
    a_above_keep = fwd_above ? best_mode_r : a_above;
    a_left_new = fwd_left ? c_eval_r.mode : a_left;
    a_above_new = fwd_above ? c_eval_r.mode : a_above;
    a_resid = i_rate_head[RATE_W-1:0];
    a_cbf = i_rate_head[RATE_W];

    // Split flag context: only neighbours outside the CTU can be deeper
    a_depth = (i_eval_head.level == 3'(LVL_32)) ? 2'd1 : 2'd2;
    a_split_ctx = '0;
    if (a_x4 == '0 && i_left_avail && i_left_depth[a_y4[3:1]] > a_depth) a_split_ctx += 2'd1;
    if (a_y4 == '0 && i_above_avail && i_above_depth[a_x4[3:1]] > a_depth) a_split_ctx += 2'd1;

    a_rate_luma = a_resid + cost_cbf_luma_r[i_eval_head.level!=3'(LVL_4)][a_cbf];
    a_rate_keep = a_rate_luma +
        mode_rate(a_left_keep, a_above_keep, i_eval_head.mode, cost_prev_intra_r);
    a_rate_new = a_rate_luma +
        mode_rate(a_left_new, a_above_new, i_eval_head.mode, cost_prev_intra_r);
    a_rate_main = ((fwd_left || fwd_above) && c_take) ? a_rate_new : a_rate_keep;

    // Structure rates, kept apart from the candidate and converted on their own
    a_rate_struct0 = '0;
    a_rate_struct1 = '0;
    case (i_eval_head.level)
      3'(LVL_8): begin
        a_rate_struct0 = cost_part_mode_r[1];
        a_rate_struct1 = cost_part_mode_r[0];
      end
      3'(LVL_16), 3'(LVL_32): begin
        a_rate_struct0 = split_costs(a_split_ctx, cost_split_r) [0];
        a_rate_struct1 = split_costs(a_split_ctx, cost_split_r) [1];
      end
      default: ;
    endcase

    // 64x64 share of a quadrant; the mode rate is converted once for the whole CU
    a_mode64 = mode_rate(
      i_left_avail ? i_left_modes[0] : MODE_W'(MODE_DC),
      MODE_W'(MODE_DC),
      i_eval_head.mode,
      cost_prev_intra_r
    );
    a_rate64 = a_resid + cost_cbf_luma_r[0][a_cbf];

    // Chroma: residual rates add up over the TUs of one mode
    a_racc = (i_eval_head.comp == COMP_CB && i_eval_head.tu == 2'd0 ? '0 : racc_r) + a_resid;
    a_cbf_mask = (i_eval_head.comp == COMP_CB && i_eval_head.tu == 2'd0) ? '0 : cbf_mask_r;
    a_cbf_mask[{i_eval_head.comp==COMP_CR, i_eval_head.tu}] = a_cbf;
    a_cbf_count_cb = '0;
    a_cbf_count_cr = '0;
    for (int t = 0; t < 4; t++) begin
      a_cbf_count_cb += 3'(a_cbf_mask[t]);
      a_cbf_count_cr += 3'(a_cbf_mask[4+t]);
    end
    if (i_eval_head.cu_log2m3 == 2'd3) begin
      a_cbf_chroma = cbf_chroma64_cost(a_cbf_count_cb, cost_cbf_chroma64_r) +
          cbf_chroma64_cost(a_cbf_count_cr, cost_cbf_chroma64_r);
    end else begin
      a_cbf_chroma = cost_cbf_chroma_r[a_cbf_mask[0]] + cost_cbf_chroma_r[a_cbf_mask[4]];
    end
    a_cmode_rate = cost_chroma_mode_r[i_eval_head.cmode!=3'd0];
    if (i_eval_head.chroma) begin
      a_rate_main = a_racc + a_cbf_chroma + a_cmode_rate;
    end
  end

  // Split context of the 64x64 node: depth 0, left and above CTUs
  always_comb begin
    a_split_ctx_64 = '0;
    if (i_left_avail && i_left_depth[0] != 2'd0) a_split_ctx_64 += 2'd1;
    if (i_above_avail && i_above_depth[0] != 2'd0) a_split_ctx_64 += 2'd1;
  end

  always_ff @(posedge i_clk) begin
    if (o_take && i_eval_head.chroma) begin
      racc_r     <= a_racc;
      cbf_mask_r <= a_cbf_mask;
    end
  end

  // Stage B: lambda products
  logic [       RATE_W-1:0] b_rate_main_r;
  logic [       RATE_W-1:0] b_rate64_r;
  logic [       RATE_W-1:0] b_rate_mode64_r;
  logic [       RATE_W-1:0] b_rate_s0_r;
  logic [       RATE_W-1:0] b_rate_s1_r;
  logic [       RATE_W-1:0] b_rate_s64_0_r;
  logic [       RATE_W-1:0] b_rate_s64_1_r;
  logic [             31:0] b_sse_r;
  logic [LAMBDA_FULL_W-1:0] b_lambda_r;
  logic [LAMBDA_FULL_W-1:0] b_lambda0_r;
  logic [LAMBDA_FULL_W-1:0] b_lambda_pu_r;
  logic [       COST_W-1:0] b_sse_acc_r;
  logic [       COST_W-1:0] sse_acc_r;
  logic [       COST_W-1:0] a_sse_acc;

  always_comb begin
    a_sse_acc = ((i_eval_head.comp == COMP_CB && i_eval_head.tu == 2'd0) ? '0 : sse_acc_r) + COST_W'(i_sse_head);
  end

  always_ff @(posedge i_clk) begin
    if (o_take && i_eval_head.chroma) begin
      sse_acc_r <= a_sse_acc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= o_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_take) begin
      b_eval_r        <= i_eval_head;
      b_rate_main_r   <= a_rate_main;
      b_rate64_r      <= a_rate64;
      b_rate_mode64_r <= a_mode64;
      b_rate_s0_r     <= a_rate_struct0;
      b_rate_s1_r     <= a_rate_struct1;
      b_rate_s64_0_r  <= split_costs(a_split_ctx_64, cost_split_r) [0];
      b_rate_s64_1_r  <= split_costs(a_split_ctx_64, cost_split_r) [1];
      b_sse_r         <= i_sse_head;
      b_sse_acc_r     <= a_sse_acc;
      b_lambda_r      <= lambda_of(i_eval_head.qp, i_bd10);
      b_lambda0_r     <= lambda_of(i_qp0, i_bd10);
      b_lambda_pu_r   <= lambda_of(i_eval_head.pu_qp, i_bd10);
    end
  end

  // Stage P: the two large products in halves, the small ones whole
  logic [PRODUCT_HALF_W-1:0] p_main_lo_r;
  logic [PRODUCT_HALF_W-1:0] p_main_hi_r;
  logic [PRODUCT_HALF_W-1:0] p_r64_lo_r;
  logic [PRODUCT_HALF_W-1:0] p_r64_hi_r;
  logic [        COST_W-1:0] p_sse16_r;
  logic [        COST_W-1:0] p_sse16_64_r;
  logic [        COST_W-1:0] p_m64_r;
  logic [        COST_W-1:0] p_s0_r;
  logic [        COST_W-1:0] p_s1_r;
  logic [        COST_W-1:0] p_s64_0_r;
  logic [        COST_W-1:0] p_s64_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_valid_r <= 1'b0;
    end else begin
      p_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      p_eval_r     <= b_eval_r;
      p_main_lo_r  <= product_half(b_lambda_r, b_rate_main_r[RATE_HALF_W-1:0]);
      p_main_hi_r  <= product_half(b_lambda_r, b_rate_main_r[RATE_W-1:RATE_HALF_W]);
      p_r64_lo_r   <= product_half(b_lambda0_r, b_rate64_r[RATE_HALF_W-1:0]);
      p_r64_hi_r   <= product_half(b_lambda0_r, b_rate64_r[RATE_W-1:RATE_HALF_W]);
      p_sse16_r    <= b_eval_r.chroma ? (b_sse_acc_r << 4) : (COST_W'(b_sse_r) << 4);
      p_sse16_64_r <= COST_W'(b_sse_r) << 4;
      p_m64_r      <= scale_small(b_lambda0_r, b_rate_mode64_r[SMALL_RATE_W-1:0]);
      p_s0_r       <= scale_small(b_lambda_pu_r, b_rate_s0_r[SMALL_RATE_W-1:0]);
      p_s1_r       <= scale_small(b_lambda_pu_r, b_rate_s1_r[SMALL_RATE_W-1:0]);
      p_s64_0_r    <= scale_small(b_lambda0_r, b_rate_s64_0_r[SMALL_RATE_W-1:0]);
      p_s64_1_r    <= scale_small(b_lambda0_r, b_rate_s64_1_r[SMALL_RATE_W-1:0]);
    end
  end

  // Stage C: costs and decisions
  logic [COST_W-1:0] c_j_r;
  logic [COST_W-1:0] c_j64_r;
  logic [COST_W-1:0] c_m64_r;
  logic [COST_W-1:0] c_s0_r;
  logic [COST_W-1:0] c_s1_r;
  logic [COST_W-1:0] c_s64_0_r;
  logic [COST_W-1:0] c_s64_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= p_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_valid_r) begin
      c_eval_r  <= p_eval_r;
      c_j_r     <= cost_of(p_sse16_r, p_main_lo_r, p_main_hi_r);
      c_j64_r   <= cost_of(p_sse16_64_r, p_r64_lo_r, p_r64_hi_r);
      c_m64_r   <= p_m64_r;
      c_s0_r    <= p_s0_r;
      c_s1_r    <= p_s1_r;
      c_s64_0_r <= p_s64_0_r;
      c_s64_1_r <= p_s64_1_r;
    end
  end

  // PU best, children sums and level decisions
  logic [  COST_W-1:0]             best_cost_r;
  logic [  COST_W-1:0]             c_best_cost;
  logic [        63:0][COST_W-1:0] sum4_r;
  logic [        63:0][COST_W-1:0] cost8_r;
  logic [        15:0][COST_W-1:0] cost16_r;
  logic [         3:0][COST_W-1:0] cost32_r;
  logic [RDO_CAND-1:0][COST_W-1:0] part64_r;
  logic [RDO_CAND-1:0][MODE_W-1:0] mode64_r;
  logic [         5:0]             c_z8;
  logic [         3:0]             c_z16;
  logic [         1:0]             c_q;
  logic [  COST_W-1:0]             c_children;
  logic [  COST_W-1:0]             c_whole;
  logic                            c_take_split;
  logic [         7:0]             c_z4;

  always_comb begin
    c_take = (c_eval_r.is32 || c_eval_r.level != 3'(LVL_32)) &&
        (c_eval_r.first_of_pu || c_j_r < best_cost_r);
    c_best_cost = c_take ? c_j_r : best_cost_r;
    c_best_mode = c_take ? c_eval_r.mode : best_mode_r;
    c_best_slot = c_take ? c_eval_r.slot : best_slot_r;
    c_z4 = z4_of(c_eval_r.level, c_eval_r.pu);
    c_z8 = c_z4[7:2];
    c_z16 = c_z4[7:4];
    c_q = c_z4[7:6];
    case (c_eval_r.level)
      3'(LVL_8): c_children = sum4_r[c_z8];
      3'(LVL_16):
      c_children = cost8_r[{c_z16, 2'd0}] + cost8_r[{c_z16, 2'd1}] + cost8_r[{c_z16, 2'd2}] +
          cost8_r[{c_z16, 2'd3}];
      default:
      c_children = cost16_r[{c_q, 2'd0}] + cost16_r[{c_q, 2'd1}] + cost16_r[{c_q, 2'd2}] +
          cost16_r[{c_q, 2'd3}];
    endcase
    // NxN and a split need strictly lower, so ties stay unsplit
    c_whole = c_best_cost + c_s0_r;
    c_take_split = (c_children + c_s1_r) < c_whole;
  end

  // Chroma best
  logic [COST_W-1:0]      cbest_cost_r;
  logic [       2:0]      cbest_mode_r;

  // Per-level bookkeeping; a crossing node is split and a node outside is never read
  logic [      63:0]      nxn_r;
  logic [MODE_W-1:0]      mode64_best_r;
  logic [      63:0][2:0] chroma_pm_r;

  logic [COST_W-1:0]      best64;
  logic [MODE_W-1:0]      best64_mode;
  logic                   any64;
  logic [COST_W-1:0]      quads_sum;

  // With no 64x64 candidate left the CTU is split
  always_comb begin
    best64      = '0;
    best64_mode = mode64_r[0];
    any64       = 1'b0;
    for (int k = 0; k < RDO_CAND; k++) begin
      if (i_keep64[k] && (!any64 || part64_r[k] < best64)) begin
        best64      = part64_r[k];
        best64_mode = mode64_r[k];
        any64       = 1'b1;
      end
    end
    quads_sum = cost32_r[0] + cost32_r[1] + cost32_r[2] + cost32_r[3];
  end

  // Implicit splits of the CTU
  logic [20:0] edge_split;

  always_comb begin
    edge_split[0] = !(i_lim8_x == 4'd8 && i_lim8_y == 4'd8);
    for (int q = 0; q < 4; q++) begin
      edge_split[1+q] = !((4 * (q % 2) + 4 <= int'(i_lim8_x)) && (4 * (q / 2) + 4 <= int'(i_lim8_y)));
    end
    for (int i = 0; i < 16; i++) begin
      edge_split[5+i] = !((4 * ((i >> 2) & 1) + 2 * (i & 1) + 2 <= int'(i_lim8_x)) &&
          (4 * ((i >> 3) & 1) + 2 * ((i >> 1) & 1) + 2 <= int'(i_lim8_y)));
    end
  end

  // Evaluations outstanding per quadrant; a quadrant is ready for reconstruction
  // once its chroma walk has been issued and every chroma evaluation of it is back
  logic [3:0][9:0] chroma_pend_r;
  logic [3:0]      chroma_walked_r;
  logic [3:0]      quad_ready_r;
  logic            chroma_issue;
  logic            chroma_retire;
  logic            win64;

  assign chroma_issue  = i_issue && i_issue_chroma;
  assign chroma_retire = c_valid_r && c_eval_r.chroma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_pending_r  <= '0;
      chroma_pend_r   <= '0;
      chroma_walked_r <= '0;
      quad_ready_r    <= '0;
      o_win64         <= 1'b0;
    end else begin
      o_win64 <= win64;
      if (i_start) begin
        chroma_walked_r <= '0;
        quad_ready_r    <= '0;
      end else if (win64) begin
        chroma_walked_r <= '0;
        quad_ready_r    <= '0;
      end else begin
        if (i_chroma_walk_end) begin
          if (i_chroma_all) chroma_walked_r <= 4'b1111;
          else chroma_walked_r[i_chroma_q] <= 1'b1;
        end
        if (i_chroma_all) begin
          if (chroma_walked_r == 4'b1111 && chroma_pend_r == '0) quad_ready_r <= 4'b1111;
        end else begin
          for (int q = 0; q < 4; q++) begin
            if (chroma_walked_r[q] && chroma_pend_r[q] == '0) quad_ready_r[q] <= 1'b1;
          end
        end
      end
      for (int q = 0; q < 4; q++) begin
        if ((luma_issue && i_issue_quad == 2'(q)) != (luma_retire && c_eval_r.quad == 2'(q))) begin
          quad_pending_r[q] <= (luma_issue && i_issue_quad == 2'(q)) ? quad_pending_r[q] + 1'b1 :
              quad_pending_r[q] - 1'b1;
        end
        if ((chroma_issue && i_issue_quad == 2'(q)) != (chroma_retire && c_eval_r.quad == 2'(q))) begin
          chroma_pend_r[q] <= (chroma_issue && i_issue_quad == 2'(q)) ? chroma_pend_r[q] + 1'b1 :
              chroma_pend_r[q] - 1'b1;
        end
      end
    end
  end

  assign o_quad_ready = quad_ready_r;

  assign win64 = i_luma_wait && luma_pending_r == '0 && !luma_issue && !luma_done_r &&
      !edge_split[0] && any64 && (best64 + s64_split0_r <= quads_sum + s64_split1_r);

  // Luma evaluations still outstanding

  assign luma_issue = i_issue && !i_issue_chroma;
  assign luma_retire = c_valid_r && !c_eval_r.chroma;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_pending_r <= '0;
    end else if (luma_issue != luma_retire) begin
      luma_pending_r <= luma_issue ? luma_pending_r + 1'b1 : luma_pending_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_done_r   <= 1'b0;
      chroma_done_r <= 1'b0;
      o_done        <= 1'b0;
      split_r       <= '0;
      nxn_r         <= '0;
    end else if (i_start) begin
      luma_done_r   <= 1'b0;
      chroma_done_r <= 1'b0;
      o_done        <= 1'b0;
      split_r       <= edge_split | 21'd1;
      nxn_r         <= '0;
    end else begin
      // Luma is settled once every evaluation has retired after the walk ended
      if (i_luma_wait && luma_pending_r == '0 && !luma_issue && !luma_done_r) begin
        luma_done_r <= 1'b1;
        // A tie goes to the 64x64 CU
        if (win64) begin
          split_r <= '0;
        end
      end
      if (i_chroma_wait && !b_valid_r && !c_valid_r && i_eval_empty) begin
        chroma_done_r <= 1'b1;
        o_done <= 1'b1;
      end
      if (c_valid_r && !c_eval_r.chroma && c_eval_r.last_of_pu) begin
        case (c_eval_r.level)
          3'(LVL_8): if (c_take_split) nxn_r[c_z8] <= 1'b1;
          3'(LVL_16): split_r[5+c_z16] <= c_take_split;
          3'(LVL_32): begin
            split_r[1+c_q] <= c_take_split;
            // Nodes inside a CU carry no split
            if (!c_take_split) begin
              for (int i = 0; i < 4; i++) split_r[5+4*c_q+i] <= 1'b0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && !c_eval_r.chroma) begin
      best_cost_r <= c_best_cost;
      best_mode_r <= c_best_mode;
      best_slot_r <= c_best_slot;
      if (c_eval_r.in64) begin
        for (int k = 0; k < RDO_CAND; k++) begin
          if (c_eval_r.k64 == 2'(k)) begin
            part64_r[k] <= (c_eval_r.pu[1:0] == 2'd0 ? c_m64_r : part64_r[k]) + c_j64_r;
            mode64_r[k] <= c_eval_r.mode;
          end
        end
        s64_split0_r <= c_s64_0_r;
        s64_split1_r <= c_s64_1_r;
      end
      if (c_eval_r.last_of_pu) begin
        case (c_eval_r.level)
          3'(LVL_4): begin
            map4_r[c_z4] <= c_best_mode;
            sum4_r[c_z8] <= ((c_z4[1:0] == 2'd0) ? '0 : sum4_r[c_z8]) + c_best_cost;
          end
          3'(LVL_8): begin
            map8_r[c_z8]  <= c_best_mode;
            cost8_r[c_z8] <= c_take_split ? c_children + c_s1_r : c_whole;
          end
          3'(LVL_16): begin
            map16_r[c_z16]  <= c_best_mode;
            cost16_r[c_z16] <= c_take_split ? c_children + c_s1_r : c_whole;
          end
          default: begin
            map32_r[c_q]  <= c_best_mode;
            cost32_r[c_q] <= c_take_split ? c_children + c_s1_r : c_whole;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_luma_wait && luma_pending_r == '0 && !luma_issue && !luma_done_r) begin
      mode64_best_r <= best64_mode;
    end
  end

  // Chroma decision per CU, the earlier mode on a tie
  logic [COST_W-1:0] c_cbest_cost;
  logic [       2:0] c_cbest_mode;

  always_comb begin
    c_cbest_cost = cbest_cost_r;
    c_cbest_mode = cbest_mode_r;
    if (c_eval_r.cmode == 3'd0 || c_j_r < cbest_cost_r) begin
      c_cbest_cost = c_j_r;
      c_cbest_mode = c_eval_r.cmode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && c_eval_r.chroma && c_eval_r.last_tu) begin
      cbest_cost_r <= c_cbest_cost;
      cbest_mode_r <= c_cbest_mode;
      if (c_eval_r.last_mode) begin
        chroma_pm_r[c_eval_r.cu_z8] <= (c_cbest_mode == 3'd0) ? 3'd4 : c_cbest_mode - 3'd1;
      end
    end
  end

  assign o_split     = split_r;
  assign o_nxn       = nxn_r;
  assign o_map4      = map4_r;
  assign o_map8      = map8_r;
  assign o_map16     = map16_r;
  assign o_map32     = map32_r;
  assign o_mode64    = mode64_best_r;
  assign o_chroma_pm = chroma_pm_r;

  // Best of each decided luma PU to reconstruction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sd_best_valid <= 1'b0;
    end else begin
      o_sd_best_valid <= c_valid_r && !c_eval_r.chroma && c_eval_r.last_of_pu;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r && !c_eval_r.chroma && c_eval_r.last_of_pu) begin
      o_sd_best.log2_size <= c_eval_r.level + 3'd2;
      o_sd_best.x4        <= x4_of(c_z4);
      o_sd_best.y4        <= y4_of(c_z4);
      o_sd_best.slot      <= 3'(c_best_slot);
      o_sd_best.ctx       <= c_eval_r.ctx;
    end
  end

  assign o_luma_done    = luma_done_r;
  assign o_chroma_done  = chroma_done_r;
  assign o_quad_pending = quad_pending_r;

`ifndef SYNTHESIS
  a_small_rates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> ((b_rate_mode64_r | b_rate_s0_r | b_rate_s1_r | b_rate_s64_0_r |
                      b_rate_s64_1_r) >> SMALL_RATE_W) == '0)
  else $error("jr_rdo_score: a single-bin or mode rate does not fit the small product");
`endif
endmodule
