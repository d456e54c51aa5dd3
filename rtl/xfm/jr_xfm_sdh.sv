// Sign data hiding and level output. We keep quantized groups in a ring until
// the whole TU is in, because the group holding the TU's last significant
// coefficient is searched only up to that coefficient. The TU then goes
// through the cost search one group per cycle, on consecutive cycles.
module jr_xfm_sdh
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int DEPTH = 128
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                                i_valid,
    input jr_blk_cmd_t                         i_cmd,
    input logic        [15:0]                  i_sign,
    input logic        [15:0][  XFM_MAG_W-1:0] i_mag,
    input logic signed [15:0][XFM_DELTA_W-1:0] i_delta,

    output logic                           o_valid,
    output jr_blk_cmd_t                    o_cmd,
    output logic        [15:0][COEF_W-1:0] o_lvl,

    output logic o_idle
);
  localparam int AW = $clog2(DEPTH);
  localparam int CMD_W = $bits(jr_blk_cmd_t);
  localparam int COEF_BITS = 1 + XFM_MAG_W + XFM_DELTA_W;
  localparam int WORD_W = CMD_W + 16 * COEF_BITS;
  localparam int COST_W = 11;
  localparam logic signed [COST_W-1:0] COST_INF = 11'sd1023;

  typedef struct packed {
    logic          any;
    logic [5:0]    blk;
    logic [3:0]    pos;
    logic [2:0]    log2n;
    logic [AW-1:0] head;
  } jr_tu_last_t;

  typedef struct packed {
    logic                   sign;
    logic [XFM_MAG_W-1:0]   mag;
    logic [XFM_DELTA_W-1:0] delta;
  } jr_sdh_coef_t;

  // Last significant position of the TU
  logic         [       1:0]                wr_scan;
  logic                                     wr_nz;
  logic         [       3:0]                wr_pos;
  logic         [      10:0]                wr_key;
  logic                                     wr_tu_end;
  logic                                     best_any_r;
  logic         [      10:0]                best_key_r;
  logic         [       5:0]                best_blk_r;
  logic         [       3:0]                best_pos_r;
  jr_tu_last_t                              push_info;

  jr_tu_last_t  [ DEPTH-1:0]                info_r;
  logic         [    AW-1:0]                info_wr_r;
  logic         [    AW-1:0]                info_rd_r;
  logic         [      AW:0]                info_count_r;
  logic                                     info_pop;

  // Level ring
  logic         [    AW-1:0]                wr_ptr_r;
  logic         [WORD_W-1:0]                wr_word;
  logic                                     rd_en;
  logic         [    AW-1:0]                rd_addr;
  logic         [WORD_W-1:0]                rd_word;

  // Read job
  logic                                     active_r;
  logic         [    AW-1:0]                rd_ptr_r;
  logic         [       5:0]                step_r;
  logic         [       6:0]                len_r;
  logic                                     job_any_r;
  logic         [       5:0]                job_blk_r;
  logic         [       3:0]                job_pos_r;
  logic                                     job_last;
  logic                                     start;
  logic                                     immediate;
  logic         [       6:0]                head_len;
  logic                                     rd_last_cg;
  logic         [       3:0]                rd_pos;
  logic                                     rd_bypass;
  logic                                     rd_bypass_r;
  logic         [WORD_W-1:0]                bypass_word_r;
  logic         [WORD_W-1:0]                rd_data;
  logic                                     direct;
  logic                                     ram_rd_en;
  logic                                     src_last_cg;
  logic         [       3:0]                src_pos;
  jr_tu_last_t                              head_info;
  logic         [    AW-1:0]                tu_head_r;

  // Cost stage
  logic                                     rd_valid_r;
  logic                                     rd_last_cg_r;
  logic         [       3:0]                rd_last_pos_r;
  jr_blk_cmd_t                              cost_cmd;
  jr_sdh_coef_t [      15:0]                cost_coef;
  logic         [       1:0]                cost_scan;
  logic                                     cost_hide;
  logic signed  [      15:0][   COST_W-1:0] cost_nxt;
  logic         [      15:0]                up_nxt;

  logic                                     cost_valid_r;
  jr_blk_cmd_t                              cost_cmd_r;
  logic         [      15:0]                cost_sign_r;
  logic         [      15:0][XFM_MAG_W-1:0] cost_mag_r;
  logic                                     cost_hide_r;
  logic signed  [      15:0][   COST_W-1:0] cost_r;
  logic         [      15:0]                cost_up_r;

  // Minimum search
  logic signed  [       3:0][   COST_W-1:0] quad_cost_nxt;
  logic         [       3:0][          3:0] quad_pos_nxt;

  logic         [       3:0]                win_pos_nxt;
  logic                                     win_valid_r;
  jr_blk_cmd_t                              win_cmd_r;
  logic         [      15:0]                win_sign_r;
  logic         [      15:0][XFM_MAG_W-1:0] win_mag_r;
  logic                                     win_hide_r;
  logic         [       3:0]                win_pos_r;
  logic                                     win_up_r;

  logic         [      15:0][   COEF_W-1:0] lvl_nxt;
  logic                                     out_valid_r;
  jr_blk_cmd_t                              out_cmd_r;
  logic         [      15:0][   COEF_W-1:0] out_lvl_r;

  // Write side
  always_comb begin
    wr_scan = scan_idx(i_cmd.log2_size, i_cmd.comp, i_cmd.mode);
    wr_nz   = |i_mag;
    wr_pos  = '0;
    for (int n = 0; n < 16; n++) begin
      if (i_mag[scan_pos(wr_scan, 4'(n))] != '0) begin
        wr_pos = 4'(n);
      end
    end
    wr_key = {cg_scan_key(wr_scan, i_cmd.log2_size, i_cmd.blk), wr_pos};
    wr_tu_end = i_cmd.blk == 6'((7'd1 << (2 * (i_cmd.log2_size - 3'd2))) - 7'd1);
    push_info = '{
        any: best_any_r,
        blk: best_blk_r,
        pos: best_pos_r,
        log2n: i_cmd.log2_size,
        head: tu_head_r
    };
    if (wr_nz && (!best_any_r || wr_key > best_key_r)) begin
      push_info.any = 1'b1;
      push_info.blk = i_cmd.blk;
      push_info.pos = wr_pos;
    end
    for (int e = 0; e < 16; e++) begin
      wr_word[e*COEF_BITS+:COEF_BITS] = {i_sign[e], i_mag[e], i_delta[e]};
    end
    wr_word[WORD_W-1-:CMD_W] = i_cmd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_any_r <= 1'b0;
      best_key_r <= '0;
      best_blk_r <= '0;
      best_pos_r <= '0;
      wr_ptr_r   <= '0;
      info_wr_r  <= '0;
    end else if (i_valid) begin
      wr_ptr_r <= wr_ptr_r + AW'(1);
      if (wr_tu_end) begin
        best_any_r <= 1'b0;
        info_wr_r  <= info_wr_r + AW'(1);
      end else if (wr_nz && (!best_any_r || wr_key > best_key_r)) begin
        best_any_r <= 1'b1;
        best_key_r <= wr_key;
        best_blk_r <= i_cmd.blk;
        best_pos_r <= wr_pos;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && wr_tu_end) begin
      info_r[info_wr_r] <= push_info;
    end
  end

  jr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (i_valid),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_word)
  );

  // TU start, taking a TU whose last group is being written this cycle
  always_comb begin
    job_last  = active_r && ({1'b0, step_r} == len_r - 7'd1);
    head_info = (info_count_r == '0) ? push_info : info_r[info_rd_r];
    start     = (!active_r || job_last) && (info_count_r != '0 || (i_valid && wr_tu_end));
    immediate = start && !active_r;
    head_len  = 7'd1 << (2 * (head_info.log2n - 3'd2));
    info_pop  = start;
    rd_en     = active_r || immediate;
    if (active_r) begin
      rd_addr    = rd_ptr_r + AW'(step_r);
      rd_last_cg = job_any_r && job_blk_r == step_r;
      rd_pos     = job_pos_r;
    end else begin
      rd_addr    = head_info.head;
      rd_last_cg = head_info.any && head_info.blk == '0;
      rd_pos     = head_info.pos;
    end
    rd_bypass = i_valid && rd_addr == wr_ptr_r;
    direct    = immediate && head_len == 7'd1 && rd_bypass && !rd_valid_r;
    ram_rd_en = rd_en && !direct;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tu_head_r <= '0;
    end else if (i_valid && wr_tu_end) begin
      tu_head_r <= wr_ptr_r + AW'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      rd_ptr_r     <= '0;
      step_r       <= '0;
      len_r        <= '0;
      job_any_r    <= 1'b0;
      job_blk_r    <= '0;
      job_pos_r    <= '0;
      info_rd_r    <= '0;
      info_count_r <= '0;
    end else begin
      info_count_r <= info_count_r + (AW + 1)'(i_valid && wr_tu_end) - (AW + 1)'(info_pop);
      if (start) begin
        active_r  <= !immediate || head_len != 7'd1;
        step_r    <= immediate ? 6'd1 : 6'd0;
        job_any_r <= head_info.any;
        job_blk_r <= head_info.blk;
        job_pos_r <= head_info.pos;
        info_rd_r <= info_rd_r + AW'(1);
        len_r     <= head_len;
        rd_ptr_r  <= head_info.head;
      end else if (job_last) begin
        active_r <= 1'b0;
      end else if (active_r) begin
        step_r <= step_r + 6'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= ram_rd_en;
    end
  end

  // A group written in the cycle it is read is taken from the write port. A
  // lone 4x4 group that finds the read stage empty goes straight on to the
  // cost stage.
  always_ff @(posedge i_clk) begin
    if (ram_rd_en) begin
      rd_last_cg_r  <= rd_last_cg;
      rd_last_pos_r <= rd_pos;
      rd_bypass_r   <= rd_bypass;
    end
    if (ram_rd_en && rd_bypass) begin
      bypass_word_r <= wr_word;
    end
  end

  always_comb begin
    if (direct) begin
      rd_data     = wr_word;
      src_last_cg = rd_last_cg;
      src_pos     = rd_pos;
    end else begin
      rd_data     = rd_bypass_r ? bypass_word_r : rd_word;
      src_last_cg = rd_last_cg_r;
      src_pos     = rd_last_pos_r;
    end
  end

  // Costs in scan order
  always_comb begin
    logic         [3:0] first;
    logic         [3:0] last;
    logic               parity;
    logic               sign_first;
    logic               found;
    logic         [3:0] limit;
    jr_sdh_coef_t       coef;
    cost_cmd = jr_blk_cmd_t'(rd_data[WORD_W-1-:CMD_W]);
    for (int e = 0; e < 16; e++) begin
      cost_coef[e] = rd_data[e*COEF_BITS+:COEF_BITS];
    end
    cost_scan = scan_idx(cost_cmd.log2_size, cost_cmd.comp, cost_cmd.mode);
    first     = '0;
    last      = '0;
    found     = 1'b0;
    parity    = 1'b0;
    for (int n = 15; n >= 0; n--) begin
      if (cost_coef[scan_pos(cost_scan, 4'(n))].mag != '0) begin
        first = 4'(n);
      end
    end
    for (int n = 0; n < 16; n++) begin
      if (cost_coef[scan_pos(cost_scan, 4'(n))].mag != '0) begin
        last  = 4'(n);
        found = 1'b1;
      end
      parity = parity ^ cost_coef[n].mag[0];
    end
    sign_first = cost_coef[scan_pos(cost_scan, first)].sign;
    cost_hide  = i_cfg.sdh_en && found && (last - first >= 4'd4) && (parity != sign_first);
    limit      = src_last_cg ? src_pos : 4'd15;
    for (int n = 0; n < 16; n++) begin
      coef = cost_coef[scan_pos(cost_scan, 4'(n))];
      up_nxt[n] = 1'b1;
      cost_nxt[n] = -COST_W'($signed(coef.delta));
      if (coef.mag != '0) begin
        if ($signed(coef.delta) <= 0) begin
          up_nxt[n]   = 1'b0;
          cost_nxt[n] = COST_W'($signed(coef.delta));
          if (4'(n) == first && coef.mag == 16'd1) begin
            cost_nxt[n] = COST_INF;
          end
        end
      end else if (4'(n) < first && coef.sign != sign_first) begin
        cost_nxt[n] = COST_INF;
      end
      if (4'(n) > limit) begin
        cost_nxt[n] = COST_INF;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_valid_r <= 1'b0;
    end else begin
      cost_valid_r <= rd_valid_r || direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r || direct) begin
      cost_cmd_r  <= cost_cmd;
      cost_hide_r <= cost_hide;
      cost_r      <= cost_nxt;
      cost_up_r   <= up_nxt;
      for (int e = 0; e < 16; e++) begin
        cost_sign_r[e] <= cost_coef[e].sign;
        cost_mag_r[e]  <= cost_coef[e].mag;
      end
    end
  end

  // Lowest cost, the higher scan position on a tie
  always_comb begin
    logic signed [COST_W-1:0] best;
    for (int q = 0; q < 4; q++) begin
      quad_cost_nxt[q] = cost_r[q*4+3];
      quad_pos_nxt[q]  = 4'(q * 4 + 3);
      for (int n = 2; n >= 0; n--) begin
        if ($signed(cost_r[q*4+n]) < $signed(quad_cost_nxt[q])) begin
          quad_cost_nxt[q] = cost_r[q*4+n];
          quad_pos_nxt[q]  = 4'(q * 4 + n);
        end
      end
    end
    best        = quad_cost_nxt[3];
    win_pos_nxt = quad_pos_nxt[3];
    for (int q = 2; q >= 0; q--) begin
      if ($signed(quad_cost_nxt[q]) < best) begin
        best        = quad_cost_nxt[q];
        win_pos_nxt = quad_pos_nxt[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= 1'b0;
    end else begin
      win_valid_r <= cost_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cost_valid_r) begin
      win_cmd_r <= cost_cmd_r;
      win_sign_r <= cost_sign_r;
      win_mag_r <= cost_mag_r;
      win_hide_r <= cost_hide_r;
      win_pos_r <= scan_pos(
          scan_idx(cost_cmd_r.log2_size, cost_cmd_r.comp, cost_cmd_r.mode), win_pos_nxt
      );
      win_up_r <= cost_up_r[win_pos_nxt];
    end
  end

  // Apply the change, away from the clip limit
  always_comb begin
    logic [XFM_MAG_W-1:0] mag;
    logic                 at_limit;
    for (int e = 0; e < 16; e++) begin
      mag      = win_mag_r[e];
      at_limit = 1'b0;
      if (win_hide_r && 4'(e) == win_pos_r) begin
        at_limit = win_sign_r[e] ? (mag == 16'd32768) : (mag == 16'd32767);
        if (win_up_r && !at_limit) begin
          mag = mag + 16'd1;
        end else begin
          mag = mag - 16'd1;
        end
      end
      lvl_nxt[e] = win_sign_r[e] ? COEF_W'(-mag) : COEF_W'(mag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= win_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_valid_r) begin
      out_cmd_r <= win_cmd_r;
      out_lvl_r <= lvl_nxt;
    end
  end

  assign o_valid = out_valid_r;
  assign o_cmd = out_cmd_r;
  assign o_lvl = out_lvl_r;
  assign o_idle  = info_count_r == '0 && !active_r && !rd_valid_r && !cost_valid_r &&
      !win_valid_r && !out_valid_r && wr_ptr_r == tu_head_r;

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  logic [AW:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (AW + 1)'(i_valid) - ((rd_en && (immediate ? head_len == 7'd1 : job_last)) ?
          (AW + 1)'(immediate ? head_len : len_r) : '0);
    end
  end

  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= (AW + 1)'(DEPTH));
  a_info_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_count_r <= (AW + 1)'(DEPTH));
`endif

endmodule
