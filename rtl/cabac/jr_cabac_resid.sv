// Residual binarizer of the coder (residual_coding, H.265 clause 7.3.8.11)
//
// We take one TB at a time: the header comes from the walker, the CG words are
// read from the ring in reverse CG scan order, and the word of the next CG is
// read while the current one is coded. Per CG the CSBF, significance,
// greater-1 and greater-2 flags go out one regular bin a cycle. The signs and
// escape codes of the CG form one bypass string (jr_cabac_cg_bypass), whose first
// four bins ride with the last greater-1 or the greater-2 bin and the rest go out
// four a cycle.
module jr_cabac_resid
  import jr_pkg::*;
  import jr_cabac_pkg::*;
  import jr_cabac_bin_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sdh_en,
    input logic i_ts_en,

    input  logic                     i_start,
    input  jr_rec_tu_t               i_hdr,
    input  logic       [RING_AW-1:0] i_base,
    output logic                     o_done,
    output logic                     o_busy,
    output logic                     o_port_free,

    // Ring reads
    output logic                      o_rd_en,
    output logic [       RING_AW-1:0] o_rd_addr,
    input  logic [RING_PAYLOAD_W-1:0] i_rd_data,

    // Coder ops
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output jr_bin_op_t o_op
);

  typedef enum logic [3:0] {
    R_IDLE,
    R_TS,
    R_LAST_X,
    R_LAST_Y,
    R_CG_LOAD,
    R_SIG,
    R_GT1,
    R_GT2,
    R_STRING,
    R_BYPASS
  } resid_state_e;

  resid_state_e state_r, state_nxt;
  resid_state_e bs_ret_r, bs_ret_nxt;
  jr_rec_tu_t hdr_r;
  logic [RING_AW-1:0] base_r;
  logic [5:0] last_cg_r;
  logic [3:0] last_pos_r;
  logic [5:0] cg_r;
  logic [3:0] step_r, step_nxt;
  logic [BS_W-1:0] bs_bits_r, bs_bits_nxt;
  logic [BS_LEN_W-1:0] bs_len_r, bs_len_nxt;
  logic [7:0][7:0] csbf_map_r;
  logic [15:0][15:0] abs_r;
  logic [15:0] sig_r;
  logic [2:0] xs_r;
  logic [2:0] ys_r;
  logic right_r;
  logic below_r;
  logic infer_dc_r, infer_dc_nxt;
  logic [15:0] pending_r, pending_nxt;
  logic [1:0] c1_r, c1_nxt;
  logic [1:0] ctx_set_r, ctx_set_nxt;
  logic first_set_r, first_set_nxt;
  logic g1_found_r, g1_found_nxt;
  logic [3:0] g1_pos_r, g1_pos_nxt;
  logic [3:0] count_r, count_nxt;
  logic [15:0] neg_r;

  // CG words: the ring output holds the word of held_cg_r until it is loaded
  logic held_valid_r;
  logic [5:0] held_cg_r;
  logic [5:0] read_cg_r;
  logic read_more_r;
  logic read_issue;

  logic start;
  resid_state_e start_state;
  logic load_cg;
  logic take_last;
  logic finish_cg;
  jr_bin_op_t op;
  logic op_valid;

  logic is_luma;
  logic [2:0] log2_size;
  logic [1:0] cg_log2;
  logic [3:0] cg_w;

  assign start = i_start && (state_r == R_IDLE || o_done);
  assign start_state = (i_ts_en && i_hdr.log2_size == 3'd2) ? R_TS : R_LAST_X;
  assign is_luma = hdr_r.comp == COMP_Y;
  assign log2_size = hdr_r.log2_size;
  assign cg_log2 = 2'(log2_size - 3'd2);
  assign cg_w = 4'd1 << cg_log2;

  // Last position in scan terms, from the header at start
  logic [1:0] start_cg_log2;
  logic [5:0] find_cg;
  logic [3:0] find_pos;

  always_comb begin
    start_cg_log2 = 2'(i_hdr.log2_size - 3'd2);
    find_cg = '0;
    find_pos = '0;
    for (int i = 0; i < 64; i++) begin
      if (cg_pos(
              i_hdr.scan_idx, start_cg_log2, 6'(i)
          ) == {3'(i_hdr.last_y[4:2]), 3'(i_hdr.last_x[4:2])} &&
              i < (1 << (2 * int'(start_cg_log2)))) begin
        find_cg = 6'(i);
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (coef_pos(i_hdr.scan_idx, 4'(n)) == {i_hdr.last_y[1:0], i_hdr.last_x[1:0]}) begin
        find_pos = 4'(n);
      end
    end
  end

  // Last position prefixes and suffixes; vertical scans code it transposed
  logic [4:0] last_col;
  logic [4:0] last_row;
  logic [3:0] prefix_x;
  logic [3:0] prefix_y;
  logic [3:0] prefix_max;
  logic [3:0] prefix_now;
  logic [3:0] last_offset;
  logic [2:0] last_shift;
  logic [BS_W-1:0] suffix_bits;
  logic [BS_LEN_W-1:0] suffix_len;

  always_comb begin
    last_col   = (hdr_r.scan_idx == 2'd2) ? hdr_r.last_y : hdr_r.last_x;
    last_row   = (hdr_r.scan_idx == 2'd2) ? hdr_r.last_x : hdr_r.last_y;
    prefix_x   = last_group(last_col);
    prefix_y   = last_group(last_row);
    prefix_max = 4'((log2_size << 1) - 3'd1);
    prefix_now = (state_r == R_LAST_X) ? prefix_x : prefix_y;
    if (is_luma) begin
      last_offset = 4'(3 * (int'(log2_size) - 2) + ((int'(log2_size) - 1) >> 2));
      last_shift  = 3'((log2_size + 3'd1) >> 2);
    end else begin
      last_offset = 4'd15;
      last_shift  = log2_size - 3'd2;
    end
    suffix_bits = '0;
    suffix_len  = '0;
    if (prefix_x > 4'd3) begin
      suffix_bits = BS_W'(last_col - group_min(prefix_x));
      suffix_len  = BS_LEN_W'(prefix_x[3:1] - 3'd1);
    end
    if (prefix_y > 4'd3) begin
      suffix_bits = (suffix_bits << (prefix_y[3:1] - 3'd1)) | BS_W'(last_row - group_min(prefix_y));
      suffix_len = suffix_len + BS_LEN_W'(prefix_y[3:1] - 3'd1);
    end
    suffix_bits = suffix_bits << (BS_W - int'(suffix_len));
  end

  // CG word in scan order, its position and CSBF context
  logic [5:0] held_yx;
  logic [5:0] read_yx;
  logic [15:0][15:0] load_abs;
  logic [15:0] load_neg;
  logic [15:0] load_sig;
  logic load_right;
  logic load_below;
  logic [3:0] sign_first;
  logic [3:0] sign_last;
  logic sign_hidden;
  logic [BS_W-1:0] sign_bits;
  logic [4:0] sign_len;

  always_comb begin
    held_yx = cg_pos(hdr_r.scan_idx, cg_log2, held_cg_r);
    read_yx = cg_pos(hdr_r.scan_idx, cg_log2, read_cg_r);
    for (int n = 0; n < 16; n++) begin
      logic signed [COEF_W-1:0] level;
      level = i_rd_data[int'(coef_pos(hdr_r.scan_idx, 4'(n)))*COEF_W+:COEF_W];
      load_neg[n] = level[COEF_W-1];
      load_abs[n] = level[COEF_W-1] ? 16'(-level) : 16'(level);
      load_sig[n] = level != '0;
    end
    load_right = (4'(held_yx[2:0]) + 4'd1 < cg_w) && csbf_map_r[held_yx[5:3]][held_yx[2:0]+3'd1];
    load_below = (4'(held_yx[5:3]) + 4'd1 < cg_w) && csbf_map_r[held_yx[5:3]+3'd1][held_yx[2:0]];
  end

  // Signs of the CG in scan order, with the first one hidden when the CG qualifies.
  // They come from the registered levels to keep the ring output path short.
  always_comb begin
    sign_first = low16(sig_r);
    sign_last = top16(sig_r);
    sign_hidden = i_sdh_en && (sign_last - sign_first > 4'd3);
    sign_bits = '0;
    sign_len = '0;
    for (int n = 15; n >= 0; n--) begin
      if (sig_r[n] && !(sign_hidden && 4'(n) == sign_first)) begin
        sign_bits = (sign_bits << 1) | BS_W'(neg_r[n]);
        sign_len  = sign_len + 1'b1;
      end
    end
    sign_bits = sign_bits << (BS_W - int'(sign_len));
  end

  // Significance context of a position, from its CG and the CSBF of the CGs right and below
  function automatic logic [5:0] sig_context(
      input logic [3:0] yx, input logic [2:0] xs, input logic [2:0] ys, input logic right,
      input logic below, input logic [2:0] size_log2, input logic [1:0] scan, input logic luma);
    logic [1:0] pattern;
    logic [2:0] local_sum;
    logic [5:0] ctx;
    pattern   = {below, right};
    local_sum = 3'(yx[1:0]) + 3'(yx[3:2]);
    if (size_log2 == 3'd2) begin
      ctx = 6'(SIG_MAP_4X4[yx]);
    end else if (xs == '0 && ys == '0 && yx == '0) begin
      ctx = '0;
    end else begin
      case (pattern)
        2'd0: ctx = (local_sum == '0) ? 6'd2 : (local_sum < 3'd3) ? 6'd1 : 6'd0;
        2'd1: ctx = (yx[3:2] == '0) ? 6'd2 : (yx[3:2] == 2'd1) ? 6'd1 : 6'd0;
        2'd2: ctx = (yx[1:0] == '0) ? 6'd2 : (yx[1:0] == 2'd1) ? 6'd1 : 6'd0;
        default: ctx = 6'd2;
      endcase
      if (luma) begin
        if (xs != '0 || ys != '0) ctx = ctx + 6'd3;
        if (size_log2 == 3'd3) begin
          ctx = ctx + ((scan == 2'd0) ? 6'd9 : 6'd15);
        end else begin
          ctx = ctx + 6'd21;
        end
      end else begin
        ctx = ctx + ((size_log2 == 3'd3) ? 6'd9 : 6'd12);
      end
    end
    if (!luma) ctx = ctx + 6'd27;
    return ctx;
  endfunction

  // Position step_r of the current CG, and position 15 of the held CG as it is loaded
  logic [5:0] sig_ctx;
  logic [5:0] load_sig_ctx;

  assign sig_ctx = sig_context(
      coef_pos(
          hdr_r.scan_idx, step_r
      ),
      xs_r,
      ys_r,
      right_r,
      below_r,
      log2_size,
      hdr_r.scan_idx,
      is_luma
  );
  assign load_sig_ctx = sig_context(
      coef_pos(
          hdr_r.scan_idx, 4'd15
      ),
      held_yx[2:0],
      held_yx[5:3],
      load_right,
      load_below,
      log2_size,
      hdr_r.scan_idx,
      is_luma
  );

  // ctxSet of a CG from its index and the last greater1Ctx of the previous coded CG
  function automatic logic [1:0] first_ctx_set(input logic cg_zero, input logic luma,
                                               input logic first_set, input logic [1:0] c1);
    logic [1:0] set;
    set = (cg_zero || !luma) ? 2'd0 : 2'd2;
    if (!first_set && c1 == '0) set = set + 1'b1;
    return set;
  endfunction

  // Greater-1 bin of the highest pending position
  logic [3:0] gt1_pos;
  logic gt1_bin;

  assign gt1_pos = top16(pending_r);
  assign gt1_bin = abs_r[gt1_pos] > 16'd1;

  // Signs and escape codes of the CG
  logic string_take;
  logic [BYPASS_CNT_W-1:0] string_count;
  logic [BYPASS_MAX-1:0] string_bits;
  logic string_last;

  jr_cabac_cg_bypass u_cg_bypass (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (load_cg),
      .i_load_abs (load_abs),
      .i_load_sig (load_sig),
      .i_abs      (abs_r),
      .i_sign_bits(sign_bits),
      .i_sign_len (sign_len),
      .i_take     (string_take),
      .o_count    (string_count),
      .o_bits     (string_bits),
      .o_last     (string_last)
  );

  // Next state and ops
  logic gt1_last;
  resid_state_e finish_state;

  assign finish_state = (cg_r == '0) ? R_IDLE : R_CG_LOAD;

  always_comb begin
    state_nxt = state_r;
    bs_ret_nxt = bs_ret_r;
    step_nxt = step_r;
    bs_bits_nxt = bs_bits_r;
    bs_len_nxt = bs_len_r;
    infer_dc_nxt = infer_dc_r;
    pending_nxt = pending_r;
    c1_nxt = c1_r;
    ctx_set_nxt = ctx_set_r;
    first_set_nxt = first_set_r;
    g1_found_nxt = g1_found_r;
    g1_pos_nxt = g1_pos_r;
    count_nxt = count_r;

    op = '0;
    op.op = OP_BINS;
    op_valid = 1'b0;
    o_done = 1'b0;
    load_cg = 1'b0;
    take_last = 1'b0;
    finish_cg = 1'b0;
    gt1_last = 1'b0;
    string_take = 1'b0;

    case (state_r)
      R_IDLE: begin
        step_nxt = '0;
        c1_nxt = 2'd1;
        first_set_nxt = 1'b1;
      end

      R_TS: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_TS_FLAG) + CTX_IDX_W'(!is_luma);
        op.bin = hdr_r.ts;
        if (i_op_ready) state_nxt = R_LAST_X;
      end

      // The last prefix bin of y carries the first suffix bins
      R_LAST_X, R_LAST_Y: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'((state_r == R_LAST_X) ? CTX_LAST_X : CTX_LAST_Y) +
            CTX_IDX_W'(last_offset) + CTX_IDX_W'(step_r >> last_shift);
        op.bin = step_r < prefix_now;
        if (step_r == prefix_now || step_r + 1'b1 == prefix_max) begin
          if (state_r == R_LAST_Y) begin
            op.byp_count = chunk_count(suffix_len);
            op.byp_bits  = chunk_bits(suffix_bits[BS_W-1-:BYPASS_MAX], op.byp_count);
          end
          if (i_op_ready) begin
            step_nxt = '0;
            if (state_r == R_LAST_X) begin
              state_nxt = R_LAST_Y;
            end else if (suffix_len > BS_LEN_W'(BYPASS_MAX)) begin
              bs_bits_nxt = suffix_bits << BYPASS_MAX;
              bs_len_nxt  = suffix_len - BS_LEN_W'(BYPASS_MAX);
              bs_ret_nxt  = R_CG_LOAD;
              state_nxt   = R_BYPASS;
            end else if (held_valid_r) begin
              take_last = 1'b1;
            end else begin
              state_nxt = R_CG_LOAD;
            end
          end
        end else if (i_op_ready) begin
          step_nxt = step_r + 1'b1;
        end
      end

      // CG start, with its coded_sub_block_flag when it has one
      R_CG_LOAD: begin
        if (held_valid_r) begin
          if (held_cg_r != last_cg_r && held_cg_r != '0) begin
            op_valid = 1'b1;
            op.regular = 1'b1;
            op.ctx = CTX_IDX_W'(CTX_CSBF) + CTX_IDX_W'(load_right || load_below) +
                CTX_IDX_W'(is_luma ? 0 : 2);
            op.bin = load_sig != '0;
            if (i_op_ready) begin
              load_cg = 1'b1;
              step_nxt = 4'd15;
              infer_dc_nxt = 1'b1;
              if (load_sig != '0) begin
                state_nxt = R_SIG;
              end else begin
                state_nxt = R_CG_LOAD;
              end
            end
          end else if (held_cg_r == last_cg_r) begin
            load_cg = 1'b1;
            step_nxt = last_pos_r - 1'b1;
            infer_dc_nxt = 1'b0;
            if (last_pos_r == '0) begin
              state_nxt = R_GT1;
              ctx_set_nxt = first_ctx_set(held_cg_r == '0, is_luma, first_set_r, c1_r);
              first_set_nxt = 1'b0;
              c1_nxt = 2'd1;
              pending_nxt = load_sig;
              g1_found_nxt = 1'b0;
              count_nxt = '0;
            end else begin
              state_nxt = R_SIG;
            end
          end else begin
            // CG 0 has no coded_sub_block_flag, so its first significance bin goes now
            op_valid = 1'b1;
            op.regular = 1'b1;
            op.ctx = CTX_IDX_W'(CTX_SIG) + CTX_IDX_W'(load_sig_ctx);
            op.bin = load_sig[15];
            if (i_op_ready) begin
              load_cg = 1'b1;
              step_nxt = 4'd14;
              infer_dc_nxt = 1'b0;
              state_nxt = R_SIG;
            end
          end
        end
      end

      // A DC that will be inferred ends the CG with the bin at position 1
      R_SIG: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_SIG) + CTX_IDX_W'(sig_ctx);
        op.bin = sig_r[step_r];
        if (i_op_ready) begin
          if (sig_r[step_r]) infer_dc_nxt = 1'b0;
          step_nxt = step_r - 1'b1;
          if (step_r == '0 || (step_r == 4'd1 && infer_dc_r && !sig_r[1])) begin
            if (sig_r == '0) begin
              finish_cg = 1'b1;
            end else begin
              state_nxt = R_GT1;
              ctx_set_nxt = first_ctx_set(cg_r == '0, is_luma, first_set_r, c1_r);
              first_set_nxt = 1'b0;
              c1_nxt = 2'd1;
              pending_nxt = sig_r;
              g1_found_nxt = 1'b0;
              count_nxt = '0;
            end
          end
        end
      end

      // The last greater-1 bin carries the first signs when no greater-2 bin follows
      R_GT1: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_GT1) + CTX_IDX_W'(is_luma ? 0 : 16) + CTX_IDX_W'({ctx_set_r, c1_r});
        op.bin = gt1_bin;
        if (gt1_bin) begin
          c1_nxt = '0;
          if (!g1_found_r) begin
            g1_found_nxt = 1'b1;
            g1_pos_nxt   = gt1_pos;
          end
        end else if (c1_r != '0 && c1_r != 2'd3) begin
          c1_nxt = c1_r + 1'b1;
        end
        pending_nxt[gt1_pos] = 1'b0;
        count_nxt = count_r + 1'b1;
        gt1_last = count_r == 4'd7 || pending_nxt == '0;
        if (gt1_last && !g1_found_nxt) begin
          op.byp_count = string_count;
          op.byp_bits  = string_bits;
        end
        if (!i_op_ready) begin
          c1_nxt = c1_r;
          g1_found_nxt = g1_found_r;
          g1_pos_nxt = g1_pos_r;
          pending_nxt = pending_r;
          count_nxt = count_r;
        end else if (gt1_last && g1_found_nxt) begin
          state_nxt = R_GT2;
        end else if (gt1_last) begin
          string_take = 1'b1;
          if (string_last) begin
            finish_cg = 1'b1;
          end else begin
            state_nxt = R_STRING;
          end
        end
      end

      R_GT2: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_GT2) + CTX_IDX_W'(ctx_set_r) + CTX_IDX_W'(is_luma ? 0 : 4);
        op.bin = abs_r[g1_pos_r] > 16'd2;
        op.byp_count = string_count;
        op.byp_bits = string_bits;
        if (i_op_ready) begin
          string_take = 1'b1;
          if (string_last) begin
            finish_cg = 1'b1;
          end else begin
            state_nxt = R_STRING;
          end
        end
      end

      // The rest of the string, four bins a cycle
      R_STRING: begin
        op_valid = 1'b1;
        op.byp_count = string_count;
        op.byp_bits = string_bits;
        if (i_op_ready) begin
          string_take = 1'b1;
          if (string_last) finish_cg = 1'b1;
        end
      end

      R_BYPASS: begin
        op_valid = 1'b1;
        op.byp_count = chunk_count(bs_len_r);
        op.byp_bits = chunk_bits(bs_bits_r[BS_W-1-:BYPASS_MAX], op.byp_count);
        if (i_op_ready) begin
          bs_bits_nxt = bs_bits_r << BYPASS_MAX;
          bs_len_nxt  = bs_len_r - BS_LEN_W'(op.byp_count);
          if (bs_len_r <= BS_LEN_W'(BYPASS_MAX)) begin
            if (bs_ret_r == R_CG_LOAD && held_valid_r && held_cg_r == last_cg_r) begin
              take_last = 1'b1;
            end else begin
              state_nxt = bs_ret_r;
            end
          end
        end
      end

      default: state_nxt = R_IDLE;
    endcase

    // The last CG is loaded with the last bin before it when its word is in
    if (take_last) begin
      load_cg = 1'b1;
      infer_dc_nxt = 1'b0;
      step_nxt = last_pos_r - 1'b1;
      if (last_pos_r == '0) begin
        state_nxt = R_GT1;
        ctx_set_nxt = first_ctx_set(held_cg_r == '0, is_luma, first_set_r, c1_r);
        first_set_nxt = 1'b0;
        c1_nxt = 2'd1;
        pending_nxt = load_sig;
        g1_found_nxt = 1'b0;
        count_nxt = '0;
      end else begin
        state_nxt = R_SIG;
      end
    end

    if (finish_cg) begin
      state_nxt = finish_state;
      o_done = cg_r == '0;

      // CG 0 has no coded_sub_block_flag, so it is loaded as the CG before it ends
      if (cg_r != '0 && held_valid_r && held_cg_r == '0 && last_cg_r != '0) begin
        load_cg = 1'b1;
        step_nxt = 4'd15;
        infer_dc_nxt = 1'b0;
        state_nxt = R_SIG;
      end
    end

  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= R_IDLE;
      bs_ret_r    <= R_IDLE;
      step_r      <= '0;
      bs_len_r    <= '0;
      infer_dc_r  <= 1'b0;
      pending_r   <= '0;
      c1_r        <= 2'd1;
      ctx_set_r   <= '0;
      first_set_r <= 1'b1;
      g1_found_r  <= 1'b0;
      g1_pos_r    <= '0;
      count_r     <= '0;
    end else begin
      state_r     <= state_nxt;
      bs_ret_r    <= bs_ret_nxt;
      step_r      <= step_nxt;
      bs_len_r    <= bs_len_nxt;
      infer_dc_r  <= infer_dc_nxt;
      pending_r   <= pending_nxt;
      c1_r        <= c1_nxt;
      ctx_set_r   <= ctx_set_nxt;
      first_set_r <= first_set_nxt;
      g1_found_r  <= g1_found_nxt;
      g1_pos_r    <= g1_pos_nxt;
      count_r     <= count_nxt;

      // The next TB may start in the cycle this one ends
      if (start) begin
        state_r     <= start_state;
        step_r      <= '0;
        c1_r        <= 2'd1;
        first_set_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    // Enabled by the current state only, to keep the CG word out of the enable path
    if (state_r == R_LAST_Y || state_r == R_BYPASS) begin
      bs_bits_r <= bs_bits_nxt;
    end
  end

  // TB header and last position
  always_ff @(posedge i_clk) begin
    if (start) begin
      hdr_r      <= i_hdr;
      base_r     <= i_base;
      last_cg_r  <= find_cg;
      last_pos_r <= find_pos;
    end
  end

  // CG word reads, one ahead of the CG being coded
  assign read_issue = read_more_r && (!held_valid_r || load_cg);
  assign o_rd_en = read_issue;
  // The walker may read in the cycle the last CG word is taken
  assign o_port_free = state_r == R_IDLE || (!read_more_r && (!held_valid_r || load_cg));
  assign o_busy = state_r != R_IDLE;
  assign o_rd_addr = base_r + (RING_AW'(read_yx[5:3]) << cg_log2) + RING_AW'(read_yx[2:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_cg_r    <= '0;
      read_cg_r    <= '0;
      read_more_r  <= 1'b0;
    end else if (start) begin
      held_valid_r <= 1'b0;
      read_cg_r    <= find_cg;
      read_more_r  <= 1'b1;
    end else begin
      if (read_issue) begin
        held_valid_r <= 1'b1;
        held_cg_r    <= read_cg_r;
        read_cg_r    <= read_cg_r - 1'b1;
        read_more_r  <= read_cg_r != '0;
      end else if (load_cg) begin
        held_valid_r <= 1'b0;
      end
    end
  end

  // Current CG in scan order and the CSBF map of the TB
  always_ff @(posedge i_clk) begin
    if (load_cg) begin
      cg_r    <= held_cg_r;
      abs_r   <= load_abs;
      sig_r   <= load_sig;
      xs_r    <= held_yx[2:0];
      ys_r    <= held_yx[5:3];
      right_r <= load_right;
      below_r <= load_below;
      neg_r   <= load_neg;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csbf_map_r <= '0;
    end else if (start) begin
      csbf_map_r <= '0;
    end else if (load_cg) begin
      csbf_map_r[held_yx[5:3]][held_yx[2:0]] <= load_sig != '0;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{hdr_r.x4, hdr_r.y4, hdr_r.num_cg};

  assign o_op_valid = op_valid;
  assign o_op = op;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == R_IDLE || o_done);

  a_last_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load_cg && held_cg_r == last_cg_r) |-> load_sig[last_pos_r]);

  a_bypass_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == R_BYPASS |-> bs_len_r != '0);

  a_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_cg |-> (held_cg_r == last_cg_r || held_cg_r + 1'b1 == cg_r));
`endif

endmodule
