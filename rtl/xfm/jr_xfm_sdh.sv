// Sign data hiding and level output. Each quantized group gets its hiding
// decision on the way into a ring: whether it hides a sign, and the winning
// change for a search over the whole group and for one that stops at the
// group's last significant coefficient. The ring holds each TU until its last
// group is in, because only then is the group with the TU's last significant
// coefficient known, and the TU then leaves one group per cycle.
module jr_xfm_sdh
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int DEPTH = 128,
    // The lane takes 4x4 TUs, which may skip the read stage
    parameter bit SKIP = 1'b1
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
  localparam int COST_W = 11;
  localparam logic signed [COST_W-1:0] COST_INF = 11'sd1023;

  typedef struct packed {
    logic          any;
    logic [5:0]    blk;
    logic [2:0]    log2n;
    logic [AW-1:0] head;
  } jr_tu_last_t;

  // Ring word: the group's levels before hiding and both outcomes of the search
  typedef struct packed {
    jr_blk_cmd_t                cmd;
    logic [15:0]                sign;
    logic [15:0][XFM_MAG_W-1:0] mag;
    logic                       hide;
    logic [3:0]                 full_pos;
    logic                       full_up;
    logic [3:0]                 last_pos;
    logic                       last_up;
  } jr_sdh_word_t;

  localparam int WORD_W = $bits(jr_sdh_word_t);

  // Last significant position of the TU
  logic         [       1:0]                in_scan;
  logic                                     in_nz;
  logic         [       3:0]                in_last;
  logic         [      10:0]                in_key;
  logic                                     in_tu_end;
  logic                                     best_any_r;
  logic         [      10:0]                best_key_r;
  logic         [       5:0]                best_blk_r;
  jr_tu_last_t                              end_info;

  // Costs in scan order
  logic                                     cost_hide;
  logic signed  [      15:0][   COST_W-1:0] cost_nxt;
  logic         [      15:0]                up_nxt;

  logic                                     cost_valid_r;
  jr_blk_cmd_t                              cost_cmd_r;
  logic         [      15:0]                cost_sign_r;
  logic         [      15:0][XFM_MAG_W-1:0] cost_mag_r;
  logic                                     cost_hide_r;
  logic         [       3:0]                cost_last_r;
  logic signed  [      15:0][   COST_W-1:0] cost_r;
  logic         [      15:0]                cost_up_r;
  logic                                     cost_tu_end_r;
  jr_tu_last_t                              cost_info_r;

  // Search and ring write
  logic signed  [      15:0][   COST_W-1:0] cost_cut;
  logic         [       1:0]                cost_scan;
  logic         [       3:0]                full_n;
  logic         [       3:0]                last_n;
  jr_sdh_word_t                             wr_word;
  logic         [    AW-1:0]                wr_ptr_r;
  logic         [    AW-1:0]                tu_head_r;

  // TUs whose last group is in
  logic                                     push_early;
  logic                                     push_late;
  logic                                     push;
  jr_tu_last_t                              push_info;
  jr_tu_last_t  [ DEPTH-1:0]                info_r;
  logic         [    AW-1:0]                info_wr_r;
  logic         [    AW-1:0]                info_rd_r;
  logic         [      AW:0]                info_count_r;

  // Read job
  logic                                     active_r;
  logic         [    AW-1:0]                rd_ptr_r;
  logic         [       5:0]                step_r;
  logic         [       6:0]                len_r;
  logic                                     job_any_r;
  logic         [       5:0]                job_blk_r;
  logic                                     job_last;
  logic                                     start;
  logic                                     immediate;
  logic         [       6:0]                head_len;
  jr_tu_last_t                              head_info;
  logic                                     rd_en;
  logic         [    AW-1:0]                rd_addr;
  logic                                     rd_last_cg;
  logic                                     rd_bypass;
  logic                                     skip;
  logic         [WORD_W-1:0]                rd_word;

  logic                                     rd_valid_r;
  logic                                     rd_last_cg_r;
  logic                                     rd_bypass_r;
  jr_sdh_word_t                             bypass_word_r;
  jr_sdh_word_t                             rd_data;

  logic         [      15:0][   COEF_W-1:0] lvl_nxt;
  logic         [      15:0][   COEF_W-1:0] skip_lvl;

  // Lowest cost, the higher scan position on a tie
  function automatic logic [3:0] lowest_cost(input logic signed [15:0][COST_W-1:0] cost);
    logic signed [       3:0][COST_W-1:0] quad_cost;
    logic        [       3:0][       3:0] quad_pos;
    logic signed [COST_W-1:0]             best;
    logic        [       3:0]             best_pos;
    for (int q = 0; q < 4; q++) begin
      quad_cost[q] = cost[q*4+3];
      quad_pos[q]  = 4'(q * 4 + 3);
      for (int n = 2; n >= 0; n--) begin
        if ($signed(cost[q*4+n]) < $signed(quad_cost[q])) begin
          quad_cost[q] = cost[q*4+n];
          quad_pos[q]  = 4'(q * 4 + n);
        end
      end
    end
    best     = quad_cost[3];
    best_pos = quad_pos[3];
    for (int q = 2; q >= 0; q--) begin
      if ($signed(quad_cost[q]) < best) begin
        best     = quad_cost[q];
        best_pos = quad_pos[q];
      end
    end
    return best_pos;
  endfunction

  // TU end and the last significant group so far
  always_comb begin
    in_scan = scan_idx(i_cmd.log2_size, i_cmd.comp, i_cmd.mode);
    in_nz   = |i_mag;
    in_last = '0;
    for (int n = 0; n < 16; n++) begin
      if (i_mag[scan_pos(in_scan, 4'(n))] != '0) begin
        in_last = 4'(n);
      end
    end
    in_key    = {cg_scan_key(in_scan, i_cmd.log2_size, i_cmd.blk), in_last};
    in_tu_end = i_cmd.blk == 6'((7'd1 << (2 * (i_cmd.log2_size - 3'd2))) - 7'd1);
    end_info  = '{any: best_any_r, blk: best_blk_r, log2n: i_cmd.log2_size, head: tu_head_r};
    if (in_nz && (!best_any_r || in_key > best_key_r)) begin
      end_info.any = 1'b1;
      end_info.blk = i_cmd.blk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_any_r <= 1'b0;
      best_key_r <= '0;
      best_blk_r <= '0;
    end else if (i_valid) begin
      if (in_tu_end) begin
        best_any_r <= 1'b0;
      end else if (in_nz && (!best_any_r || in_key > best_key_r)) begin
        best_any_r <= 1'b1;
        best_key_r <= in_key;
        best_blk_r <= i_cmd.blk;
      end
    end
  end

  // Costs of changing each level, in scan order
  always_comb begin
    logic        [            3:0] first;
    logic                          parity;
    logic                          sign_first;
    logic        [            3:0] raster;
    logic        [  XFM_MAG_W-1:0] mag;
    logic signed [XFM_DELTA_W-1:0] delta;
    first  = '0;
    parity = 1'b0;
    for (int n = 15; n >= 0; n--) begin
      if (i_mag[scan_pos(in_scan, 4'(n))] != '0) begin
        first = 4'(n);
      end
    end
    for (int e = 0; e < 16; e++) begin
      parity = parity ^ i_mag[e][0];
    end
    sign_first = i_sign[scan_pos(in_scan, first)];
    cost_hide  = i_cfg.sdh_en && in_nz && (in_last - first >= 4'd4) && (parity != sign_first);
    for (int n = 0; n < 16; n++) begin
      raster      = scan_pos(in_scan, 4'(n));
      mag         = i_mag[raster];
      delta       = i_delta[raster];
      up_nxt[n]   = 1'b1;
      cost_nxt[n] = -COST_W'(delta);
      if (mag != '0) begin
        if (delta <= 0) begin
          up_nxt[n]   = 1'b0;
          cost_nxt[n] = COST_W'(delta);
          if (4'(n) == first && mag == 16'd1) begin
            cost_nxt[n] = COST_INF;
          end
        end
      end else if (4'(n) < first && i_sign[raster] != sign_first) begin
        cost_nxt[n] = COST_INF;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_valid_r <= 1'b0;
    end else begin
      cost_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      cost_cmd_r    <= i_cmd;
      cost_sign_r   <= i_sign;
      cost_mag_r    <= i_mag;
      cost_hide_r   <= cost_hide;
      cost_last_r   <= in_last;
      cost_r        <= cost_nxt;
      cost_up_r     <= up_nxt;
      cost_tu_end_r <= in_tu_end;
      cost_info_r   <= end_info;
    end
  end

  // Both searches. In the group that holds the TU's last significant
  // coefficient the search stops at that coefficient.
  always_comb begin
    cost_scan = scan_idx(cost_cmd_r.log2_size, cost_cmd_r.comp, cost_cmd_r.mode);
    for (int n = 0; n < 16; n++) begin
      cost_cut[n] = (4'(n) > cost_last_r) ? COST_INF : cost_r[n];
    end
    full_n = lowest_cost(cost_r);
    last_n = lowest_cost(cost_cut);
    wr_word = '{
        cmd: cost_cmd_r,
        sign: cost_sign_r,
        mag: cost_mag_r,
        hide: cost_hide_r,
        full_pos: scan_pos(cost_scan, full_n),
        full_up: cost_up_r[full_n],
        last_pos: scan_pos(cost_scan, last_n),
        last_up: cost_up_r[last_n]
    };
  end

  jr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (cost_valid_r),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word),
      .i_rd_en  (rd_en && !rd_bypass),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      tu_head_r <= '0;
    end else if (cost_valid_r) begin
      wr_ptr_r <= wr_ptr_r + AW'(1);
      if (cost_tu_end_r) begin
        tu_head_r <= wr_ptr_r + AW'(1);
      end
    end
  end

  // A TU of several groups may start as its last group comes in, since its
  // earlier groups are written by the time they are read. A lone 4x4 group
  // starts one cycle later, as it is written, and is read from the write
  // port.
  assign push_early = i_valid && in_tu_end && i_cmd.log2_size != 3'd2;
  assign push_late = cost_valid_r && cost_tu_end_r && cost_cmd_r.log2_size == 3'd2;
  assign push = push_early || push_late;

  always_comb begin
    push_info = end_info;
    if (!push_early) begin
      push_info      = cost_info_r;
      push_info.head = wr_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      info_r[info_wr_r] <= push_info;
    end
  end

  // TU start, taking a TU that is pushed this cycle
  always_comb begin
    job_last  = active_r && ({1'b0, step_r} == len_r - 7'd1);
    head_info = (info_count_r == '0) ? push_info : info_r[info_rd_r];
    start     = (!active_r || job_last) && (info_count_r != '0 || push);
    immediate = start && !active_r;
    head_len  = 7'd1 << (2 * (head_info.log2n - 3'd2));
    rd_en     = active_r || immediate;
    if (active_r) begin
      rd_addr    = rd_ptr_r + AW'(step_r);
      rd_last_cg = job_any_r && job_blk_r == step_r;
    end else begin
      rd_addr    = head_info.head;
      rd_last_cg = head_info.any && head_info.blk == '0;
    end
    rd_bypass = cost_valid_r && rd_addr == wr_ptr_r;
  end

  // A lone 4x4 TU taken from the write port while the read stage is empty
  // skips that stage, so its search and its change share one cycle
  assign skip = SKIP && immediate && rd_bypass && head_len == 7'd1 && !rd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      rd_ptr_r     <= '0;
      step_r       <= '0;
      len_r        <= '0;
      job_any_r    <= 1'b0;
      job_blk_r    <= '0;
      info_wr_r    <= '0;
      info_rd_r    <= '0;
      info_count_r <= '0;
    end else begin
      info_count_r <= info_count_r + (AW + 1)'(push) - (AW + 1)'(start);
      if (push) begin
        info_wr_r <= info_wr_r + AW'(1);
      end
      if (start) begin
        active_r  <= !immediate || head_len != 7'd1;
        step_r    <= immediate ? 6'd1 : 6'd0;
        job_any_r <= head_info.any;
        job_blk_r <= head_info.blk;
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

  // Read, with the group being written taken from the write port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_en && !skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      rd_last_cg_r <= rd_last_cg;
      rd_bypass_r  <= rd_bypass;
    end
    if (rd_en && rd_bypass) begin
      bypass_word_r <= wr_word;
    end
  end

  assign rd_data = rd_bypass_r ? bypass_word_r : jr_sdh_word_t'(rd_word);

  // Apply the change, away from the clip limit. The three outcomes of each
  // level are formed before the search's choice arrives.
  function automatic logic [15:0][COEF_W-1:0] hidden_levels(
      input logic [15:0] sign, input logic [15:0][XFM_MAG_W-1:0] magnitude, input logic hide,
      input logic [3:0] pos, input logic up);
    logic [         15:0][COEF_W-1:0] lvl;
    logic [XFM_MAG_W-1:0]             mag;
    logic [   COEF_W-1:0]             keep;
    logic [   COEF_W-1:0]             plus;
    logic [   COEF_W-1:0]             minus;
    logic                             at_limit;
    for (int e = 0; e < 16; e++) begin
      mag      = magnitude[e];
      at_limit = sign[e] ? (mag == 16'd32768) : (mag == 16'd32767);
      keep     = sign[e] ? COEF_W'(-mag) : COEF_W'(mag);
      plus     = sign[e] ? COEF_W'(-(mag + 16'd1)) : COEF_W'(mag + 16'd1);
      minus    = sign[e] ? COEF_W'(-(mag - 16'd1)) : COEF_W'(mag - 16'd1);
      if (!hide || 4'(e) != pos) begin
        lvl[e] = keep;
      end else if (up && !at_limit) begin
        lvl[e] = plus;
      end else begin
        lvl[e] = minus;
      end
    end
    return lvl;
  endfunction

  assign lvl_nxt = hidden_levels(
      rd_data.sign,
      rd_data.mag,
      rd_data.hide,
      rd_last_cg_r ? rd_data.last_pos : rd_data.full_pos,
      rd_last_cg_r ? rd_data.last_up : rd_data.full_up
  );
  assign skip_lvl = hidden_levels(
      wr_word.sign,
      wr_word.mag,
      wr_word.hide,
      rd_last_cg ? wr_word.last_pos : wr_word.full_pos,
      rd_last_cg ? wr_word.last_up : wr_word.full_up
  );

  // The levels leave unregistered, for the register behind the lane merge
  always_comb begin
    o_valid = rd_valid_r || skip;
    if (skip) begin
      o_cmd = wr_word.cmd;
      o_lvl = skip_lvl;
    end else begin
      o_cmd = rd_data.cmd;
      o_lvl = lvl_nxt;
    end
  end

  assign o_idle = info_count_r == '0 && !active_r && !cost_valid_r && !rd_valid_r &&
      wr_ptr_r == tu_head_r;

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  logic [  AW:0] held_r;
  logic [AW-1:0] rd_distance;

  assign rd_distance = wr_ptr_r - rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (AW + 1)'(cost_valid_r) - ((rd_en && (immediate ? head_len == 7'd1 : job_last)) ?
          (AW + 1)'(immediate ? head_len : len_r) : '0);
    end
  end

  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= (AW + 1)'(DEPTH));
  a_info_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_count_r <= (AW + 1)'(DEPTH));
  a_skip_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> !rd_valid_r);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push_early && push_late));
  // A group must be written before it is read, or be read from the write port
  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en && !rd_bypass |-> rd_distance != '0 && {1'b0, rd_distance} <= held_r);
`endif

endmodule
