// One separable pass of the 2D transform at 16 samples per cycle. We queue
// the blocks of each TU in a ring; a row pass works strip by strip, and a
// column pass starts once the TU's first column group is complete, so the
// blocks of a TU must arrive on consecutive cycles. The ring absorbs the
// backlog when a smaller TU follows a larger one, which keeps TU order. A row
// pass keeps its ring in flops, a column pass in the banked RAM store. LANE
// limits the pass to the TB sizes of its lane, so the small lane carries no
// 16- or 32-point products.
module jr_xfm_pass
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int PASS = PASS_FWD_ROW,
    parameter int LANE = LANE_LARGE,
    parameter int BIT_DEPTH = 10,
    parameter int IN_W = 16,
    parameter int OUT_W = 16,
    parameter int DEPTH = 32,
    parameter bit OUT_REG = 1'b1
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                         i_valid,
    input jr_blk_cmd_t                  i_cmd,
    input logic signed [15:0][IN_W-1:0] i_data,

    output logic                          o_valid,
    output jr_blk_cmd_t                   o_cmd,
    output logic signed [15:0][OUT_W-1:0] o_data,
    output jr_qstep_t                     o_step,

    output logic o_idle
);
  localparam bit COLUMN = (PASS == PASS_FWD_COL) || (PASS == PASS_INV_COL);
  localparam bit INVERSE = (PASS == PASS_INV_COL) || (PASS == PASS_INV_ROW);
  localparam int AW = $clog2(DEPTH);
  localparam int CMD_W = $bits(jr_blk_cmd_t);
  localparam int SIDE_W = CMD_W + 16 * IN_W;
  // The forward butterfly goes two stages deep, so its sums gain two bits
  localparam int MAT_W = INVERSE ? IN_W : IN_W + 2;
  localparam int PART_W = MAT_W + XFM_COEF_W + 3;
  localparam int PARTS = XFM_TAPS / 8;
  localparam int VALUE_W = XFM_ACC_W + 9;
  localparam int MAX_N = 1 << lane_max_log2(LANE);
  localparam int READS = MAX_N / 4;
  // Forward slots: the even part of the second butterfly stage, the odd parts
  // of the first and second stages, and four taps for the DST in a lane that
  // takes 4x4 TBs
  localparam int FWD_ODD1 = (MAX_N / 2 > 4) ? MAX_N / 2 : 4;
  localparam int FWD_EVEN2 = (MAX_N / 4 > 4 || lane_min_log2(LANE) > 2) ? MAX_N / 4 : 4;

  // Ring of queued blocks
  logic        [ DEPTH-1:0][         2:0]                             ring_log2n_r;
  logic        [    AW-1:0]                                           wr_ptr_r;
  logic        [    AW-1:0]                                           rd_ptr_r;
  logic        [      AW:0]                                           count_r;
  logic        [      AW:0]                                           count_nxt;

  // Job state
  logic                                                               active_r;
  logic        [       5:0]                                           step_r;
  logic        [       6:0]                                           len_r;
  logic        [       2:0]                                           log2n_r;
  logic                                                               job_last;
  logic        [       6:0]                                           prev_pop;
  logic        [       6:0]                                           pop;
  logic        [    AW-1:0]                                           head;
  logic        [    AW+1:0]                                           avail;
  logic        [       2:0]                                           head_log2n;
  logic        [       6:0]                                           head_len;
  logic        [       6:0]                                           need;
  logic                                                               start;
  logic                                                               immediate;

  // Issue side
  logic                                                               issue;
  logic        [    AW-1:0]                                           cur_ptr;
  logic        [       5:0]                                           cur_step;
  logic        [       2:0]                                           cur_log2n;
  logic        [       2:0]                                           step_i;
  logic        [       2:0]                                           step_j;
  logic        [       2:0]                                           group;
  logic                                                               dst;
  logic                                                               op_valid;
  logic signed [       3:0][XFM_TAPS-1:0][      IN_W-1:0]             op_data;
  jr_blk_cmd_t                                                        op_cmd;
  logic        [       2:0]                                           op_group;
  logic        [       2:0]                                           op_log2n;
  logic signed [      15:0][    IN_W-1:0]                             op_raw;
  logic signed [       3:0][         3:0][  XFM_TAPS-1:0][ MAT_W-1:0] mat_data;
  logic        [       5:0]                                           size;
  logic signed [       3:0][XFM_TAPS-1:0][XFM_COEF_W-1:0]             mat_coef;
  logic        [SIDE_W-1:0]                                           mat_side;

  logic                                                               part_valid;
  logic signed [       3:0][         3:0][     PARTS-1:0][PART_W-1:0] part;
  logic        [SIDE_W-1:0]                                           part_side;
  logic                                                               mat_busy;

  jr_blk_cmd_t                                                        fin_cmd;
  logic signed [      15:0][    IN_W-1:0]                             fin_raw;
  logic        [       3:0]                                           bd;
  jr_qstep_t                                                          fin_step;
  logic signed [      15:0][   OUT_W-1:0]                             out_nxt;

  // TU sizes of the queued blocks
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ring_log2n_r[wr_ptr_r] <= lane_log2n(LANE, i_cmd.log2_size);
    end
  end

  // Job start
  always_comb begin
    job_last = active_r && ({1'b0, step_r} == len_r - 7'd1);
    prev_pop = job_last ? len_r : 7'd0;
    head     = rd_ptr_r + AW'(prev_pop);
    avail    = {1'b0, count_r} + (AW + 2)'(i_valid) - (AW + 2)'(prev_pop);
    if (count_r == (AW + 1)'(prev_pop)) begin
      head_log2n = lane_log2n(LANE, i_cmd.log2_size);
    end else begin
      head_log2n = ring_log2n_r[head];
    end
    if (COLUMN) begin
      head_len = 7'd1 << (2 * (head_log2n - 3'd2));
      need     = head_len - (7'd1 << (head_log2n - 3'd2)) + 7'd1;
    end else begin
      head_len = 7'd1 << (head_log2n - 3'd2);
      need     = head_len;
    end
    start     = (!active_r || job_last) && avail != '0 && 10'(avail) >= 10'(need);
    immediate = start && !active_r;
    pop       = prev_pop + ((immediate && head_len == 7'd1) ? 7'd1 : 7'd0);
    count_nxt = (AW + 1)'({1'b0, count_r} + (AW + 2)'(i_valid) - (AW + 2)'(pop));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      active_r <= 1'b0;
      step_r   <= '0;
      len_r    <= '0;
      log2n_r  <= 3'd2;
    end else begin
      if (i_valid) begin
        wr_ptr_r <= wr_ptr_r + AW'(1);
      end
      if (i_valid || pop != '0) begin
        count_r <= count_nxt;
      end
      if (start) begin
        len_r   <= head_len;
        log2n_r <= head_log2n;
      end
      if (immediate) begin
        active_r <= head_len != 7'd1;
        step_r   <= 6'd1;
        rd_ptr_r <= (head_len == 7'd1) ? head + AW'(1) : head;
      end else if (start) begin
        active_r <= 1'b1;
        step_r   <= '0;
        rd_ptr_r <= head;
      end else if (job_last) begin
        active_r <= 1'b0;
        rd_ptr_r <= head;
      end else if (active_r) begin
        step_r <= step_r + 6'd1;
      end
    end
  end

  // Issue position
  always_comb begin
    issue     = active_r || immediate;
    cur_ptr   = active_r ? rd_ptr_r : head;
    cur_step  = active_r ? step_r : 6'd0;
    cur_log2n = active_r ? log2n_r : head_log2n;
    step_i    = 3'((cur_step >> (cur_log2n - 3'd2)));
    step_j    = 3'(cur_step & ((6'd1 << (cur_log2n - 3'd2)) - 6'd1));
    group     = COLUMN ? step_i : cur_step[2:0];
  end

  if (COLUMN) begin : g_store
    // A column pass reads the up to eight blocks of one block column from
    // the banked store. The store's read register stands in for the operand
    // stage, so the forward butterfly and the inverse products follow it.
    localparam int WORD_W = CMD_W + 16 * IN_W;

    logic [READS-1:0]             rd_lanes;
    logic [READS-1:0][    AW-1:0] rd_index;
    logic [READS-1:0][WORD_W-1:0] rd_word;
    logic                   store_valid_r;
    logic [2:0]             store_group_r;
    logic [2:0]             store_log2n_r;
    logic [5:0]             store_step_r;

    always_comb begin
      for (int e = 0; e < READS; e++) begin
        rd_lanes[e] = e < (1 << (cur_log2n - 3'd2));
        rd_index[e] = cur_ptr + AW'(e << (cur_log2n - 3'd2)) + AW'(step_j);
      end
    end

    jr_xfm_tstore #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W),
        .BANKS(READS)
    ) u_store (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_en   (i_valid),
        .i_wr_index(wr_ptr_r),
        .i_wr_data ({i_cmd, i_data}),
        .i_rd_en   (issue),
        .i_rd_lanes(rd_lanes),
        .i_rd_index(rd_index),
        .o_rd_data (rd_word)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        store_valid_r <= 1'b0;
      end else begin
        store_valid_r <= issue;
      end
    end

    always_ff @(posedge i_clk) begin
      if (issue) begin
        store_group_r <= group;
        store_log2n_r <= cur_log2n;
        store_step_r  <= cur_step;
      end
    end

    // Lane 0 holds the TU's block at the top of the column, whose command
    // only needs the block index of this step
    always_comb begin
      logic signed [15:0][IN_W-1:0] block;
      op_valid   = store_valid_r;
      op_group   = store_group_r;
      op_log2n   = store_log2n_r;
      op_cmd     = jr_blk_cmd_t'(rd_word[0][WORD_W-1-:CMD_W]);
      op_cmd.blk = store_step_r;
      op_raw     = rd_word[0][16*IN_W-1:0];
      op_data    = '0;
      for (int e = 0; e < READS; e++) begin
        block = rd_word[e][16*IN_W-1:0];
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            op_data[c][e*4+r] = block[r*4+c];
          end
        end
      end
    end
  end else begin : g_ring
    logic signed [DEPTH-1:0][        15:0][IN_W-1:0] ring_data_r;
    jr_blk_cmd_t [DEPTH-1:0]                         ring_cmd_r;
    jr_blk_cmd_t                                     rd_cmd;
    logic signed [      3:0][XFM_TAPS-1:0][IN_W-1:0] lane_data;
    logic signed [     15:0][    IN_W-1:0]           gath_raw;

    function automatic logic signed [15:0][IN_W-1:0] entry_data(input logic [AW-1:0] index);
      if (i_valid && index == wr_ptr_r) begin
        return i_data;
      end
      return ring_data_r[index];
    endfunction

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        ring_data_r[wr_ptr_r] <= i_data;
        ring_cmd_r[wr_ptr_r]  <= i_cmd;
      end
    end

    // Operand gather of one strip
    always_comb begin
      if (i_valid && cur_ptr + AW'(cur_step) == wr_ptr_r) begin
        rd_cmd = i_cmd;
      end else begin
        rd_cmd = ring_cmd_r[cur_ptr+AW'(cur_step)];
      end
      lane_data = '0;
      for (int e = 0; e < READS; e++) begin
        logic signed [15:0][IN_W-1:0] block;
        block = entry_data(cur_ptr + AW'(e));
        for (int r = 0; r < 4; r++) begin
          for (int c = 0; c < 4; c++) begin
            lane_data[r][e*4+c] = block[r*4+c];
          end
        end
      end
      gath_raw = entry_data(cur_ptr);
    end

    assign op_valid = issue;
    assign op_data  = lane_data;
    assign op_cmd   = rd_cmd;
    assign op_group = group;
    assign op_log2n = cur_log2n;
    assign op_raw   = gath_raw;
  end

  // Butterfly and coefficient selection
  always_comb begin
    dst = use_dst(op_cmd.comp, op_cmd.log2_size, op_cmd.ts);
    for (int lane = 0; lane < 4; lane++) begin
      for (int out = 0; out < 4; out++) begin
        mat_data[lane][out] = '0;
      end
    end
    mat_coef = '0;
    if (INVERSE) begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int tap = 0; tap < XFM_TAPS; tap++) begin
          mat_data[lane][0][tap] = MAT_W'($signed(op_data[lane][tap]));
        end
      end
      for (int out = 0; out < 4; out++) begin
        for (int tap = 0; tap < XFM_TAPS; tap++) begin
          if (tap < (1 << op_log2n)) begin
            mat_coef[out][tap] = xfm_coef(op_log2n, dst, 5'(tap), {op_group, 2'(out)});
          end
        end
      end
    end else begin
      // Butterfly split of each lane for the forward transform. Slots 1 and 3
      // (odd frequencies) take the odd part of the first stage, slot 2 that of
      // the second stage, and slot 0 the even part of the second stage, which
      // every frequency 4g needs. The DST takes the samples as they are.
      for (int lane = 0; lane < 4; lane++) begin
        logic signed [31:0][MAT_W-1:0] x;
        logic signed [15:0][MAT_W-1:0] even1;
        logic signed [15:0][MAT_W-1:0] odd1;
        logic signed [ 7:0][MAT_W-1:0] even2;
        logic signed [ 7:0][MAT_W-1:0] odd2;
        for (int tap = 0; tap < XFM_TAPS; tap++) begin
          x[tap] = MAT_W'($signed(op_data[lane][tap]));
        end
        even1 = '0;
        odd1  = '0;
        even2 = '0;
        odd2  = '0;
        for (int log2n = 2; log2n <= 5; log2n++) begin
          if (op_log2n == 3'(log2n)) begin
            for (int n = 0; n < (1 << (log2n - 1)); n++) begin
              odd1[n]  = x[n] - x[(1 << log2n) - 1 - n];
              even1[n] = x[n] + x[(1 << log2n) - 1 - n];
            end
            for (int n = 0; n < (1 << (log2n - 2)); n++) begin
              odd2[n]  = even1[n] - even1[(1 << (log2n - 1)) - 1 - n];
              even2[n] = even1[n] + even1[(1 << (log2n - 1)) - 1 - n];
            end
          end
        end

        for (int tap = 0; tap < 16; tap++) begin
          mat_data[lane][1][tap] = odd1[tap];
          mat_data[lane][3][tap] = odd1[tap];
        end
        for (int tap = 0; tap < 8; tap++) begin
          mat_data[lane][0][tap] = even2[tap];
          mat_data[lane][2][tap] = odd2[tap];
        end
        if (dst) begin
          for (int out = 0; out < 4; out++) begin
            for (int tap = 0; tap < 4; tap++) begin
              mat_data[lane][out][tap] = x[tap];
            end
          end
        end
      end

      // Coefficients of the first half of each basis row, or of its first
      // quarter for frequency 4g, whose rows repeat within each half
      for (int out = 0; out < 4; out++) begin
        case (out)
          0, 2: size = 6'(6'd32 >> (5'd5 - 5'(op_log2n))) >> 2;
          default: size = 6'(6'd32 >> (5'd5 - 5'(op_log2n))) >> 1;
        endcase
        if (dst) begin
          size = 6'd4;
        end
        for (int tap = 0; tap < 16; tap++) begin
          if (tap < size) begin
            mat_coef[out][tap] = xfm_coef(op_log2n, dst, {op_group, 2'(out)}, 5'(tap));
          end
        end
      end
    end
    mat_side = {op_cmd, op_raw};
  end

  jr_xfm_mat #(
      .IN_W(MAT_W),
      .SIDE_W(SIDE_W),
      .SHARED(INVERSE),
      .OPERAND_REG(!(INVERSE && COLUMN)),
      .PART_REG(MAX_N > 8),
      .TAPS0(INVERSE ? MAX_N : FWD_EVEN2),
      .TAPS1(INVERSE ? MAX_N : FWD_ODD1),
      .TAPS2(INVERSE ? MAX_N : FWD_EVEN2),
      .TAPS3(INVERSE ? MAX_N : FWD_ODD1)
  ) u_mat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(op_valid),
      .i_data (mat_data),
      .i_coef (mat_coef),
      .i_side (mat_side),
      .o_valid(part_valid),
      .o_part (part),
      .o_side (part_side),
      .o_busy (mat_busy)
  );

  // Final sum with the rounding, shifts and clipping of the pass
  always_comb begin
    logic signed [VALUE_W-1:0] value;
    logic signed [VALUE_W-1:0] round;
    logic signed [VALUE_W-1:0] raw;
    logic signed [   IN_W-1:0] raw_in;
    logic [4:0] shift;
    fin_cmd = jr_blk_cmd_t'(part_side[SIDE_W-1-:CMD_W]);
    fin_raw = part_side[16*IN_W-1:0];
    bd      = bit_depth(i_cfg.fmt_p010, BIT_DEPTH);
    case (PASS)
      PASS_FWD_ROW: shift = 5'(fin_cmd.log2_size) - 5'd1 + 5'(bd) - 5'd8;
      PASS_FWD_COL: shift = 5'(fin_cmd.log2_size) + 5'd6;
      PASS_INV_COL: shift = 5'd7;
      default: shift = 5'd20 - 5'(bd);
    endcase
    round = 1;
    round = round <<< (shift - 5'd1);
    for (int e = 0; e < 16; e++) begin
      value = round;
      for (int p = 0; p < PARTS; p++) begin
        if (COLUMN) begin
          value = value + VALUE_W'($signed(part[e%4][e/4][p]));
        end else begin
          value = value + VALUE_W'($signed(part[e/4][e%4][p]));
        end
      end
      value  = value >>> shift;
      raw_in = fin_raw[e];
      raw    = VALUE_W'(raw_in);
      case (PASS)
        PASS_FWD_ROW: begin
          if (fin_cmd.ts) begin
            value = raw;
          end
        end
        PASS_FWD_COL: begin
          if (fin_cmd.ts) begin
            value = raw <<< (5'd13 - 5'(bd));
          end
        end
        PASS_INV_COL: begin
          if (value > 32767) begin
            value = 32767;
          end else if (value < -32768) begin
            value = -32768;
          end
          if (fin_cmd.ts) begin
            value = raw;
          end
        end
        default: begin
          if (fin_cmd.ts) begin
            value = ((raw <<< 7) + round) >>> shift;
          end
        end
      endcase
      out_nxt[e] = OUT_W'(value);
    end
  end

  // The forward column pass also gives the quantizer step of its block, so
  // that the quantizer can multiply in its first stage
  always_comb begin
    fin_step = '0;
    if (PASS == PASS_FWD_COL) begin
      fin_step = quant_step(
        qp_prime(
          fin_cmd.qp, fin_cmd.comp, i_cfg.cb_qp_offset, i_cfg.cr_qp_offset, bd
        ),
        fin_cmd.log2_size,
        bd
      );
    end
  end

  // Without OUT_REG the final sum goes straight to the next pass, which
  // registers it on entry
  if (OUT_REG) begin : g_out_reg
    logic                          out_valid_r;
    jr_blk_cmd_t                   out_cmd_r;
    logic signed [15:0][OUT_W-1:0] out_data_r;
    jr_qstep_t                     out_step_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
      end else begin
        out_valid_r <= part_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (part_valid) begin
        out_cmd_r <= fin_cmd;
      end
    end

    // The forward column pass clears its coefficients and step outside its
    // block's cycle, so that the quantizer can OR them with those of the
    // direct path instead of selecting
    if (PASS == PASS_FWD_COL) begin : g_clear
      always_ff @(posedge i_clk) begin
        out_data_r <= part_valid ? out_nxt : '0;
      end
    end else begin : g_hold
      always_ff @(posedge i_clk) begin
        if (part_valid) begin
          out_data_r <= out_nxt;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      out_step_r <= part_valid ? fin_step : '0;
    end

    assign o_valid = out_valid_r;
    assign o_cmd   = out_cmd_r;
    assign o_data  = out_data_r;
    assign o_step  = out_step_r;
  end else begin : g_out_wire
    assign o_valid = part_valid;
    assign o_cmd   = fin_cmd;
    assign o_data  = out_nxt;
    assign o_step  = fin_step;
  end

  assign o_idle = count_r == '0 && !active_r && (!COLUMN || !op_valid) && !mat_busy &&
      !(OUT_REG && o_valid);

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  logic [AW+1:0] present;
  logic [6:0] last_entry;
  always_comb begin
    present = {1'b0, count_r} + (AW + 2)'(i_valid) - (AW + 2)'(cur_ptr - rd_ptr_r);
    if (COLUMN) begin
      last_entry = 7'(((7'd1 << (cur_log2n - 3'd2)) - 7'd1) << (cur_log2n - 3'd2)) + 7'(step_j);
    end else begin
      last_entry = (7'd1 << (cur_log2n - 3'd2)) - 7'd1;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= (AW + 1)'(DEPTH));
  // A column pass reads ahead of the TU's last blocks, which must therefore
  // arrive on consecutive cycles
  a_operands_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 10'(present) > 10'(last_entry));
`endif

endmodule
