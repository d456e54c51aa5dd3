// Coder cycle count of the reconstruction pass. We follow the records as the
// record writer forms them and add up, per CTU, the cycles that jr_cabac will
// spend on the CUs and TBs, from the coder's cost per syntax element and bin
// group. A CG takes two pipeline stages, one for the flags and remainder
// lengths of all 16 levels and one for the Rice chain. The signs and remainders
// of a CG are one bypass string that rides with its last flag. The CTU-level syntax
// (split flags, slice starts and ends) is added by jr_rdo.
module jr_rdo_count
  import jr_pkg::*;
  import jr_rdo_pkg::*;
#(
    parameter int CYCLES_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sdh_en,
    input logic i_ts_en,

    // CTU control
    input logic i_ctu_open,
    input logic i_rollback,

    // Reconstruction-pass CGs, after the residual verdict
    input logic                    i_cg_valid,
    input logic [15:0][COEF_W-1:0] i_cg_lvl,
    input logic [ 1:0]             i_cg_scan,
    input logic [ 5:0]             i_cg_index,
    input logic                    i_cg_first,
    input logic                    i_cg_last,
    input logic [ 2:0]             i_cg_log2_size,

    // End of each TB: coded flag and last position
    input logic       i_tb_cbf,
    input logic [5:0] i_tb_last_cg,
    input logic [3:0] i_tb_last_pos,
    input logic [4:0] i_tb_last_x,
    input logic [4:0] i_tb_last_y,

    // CU words
    input logic       i_cu_valid,
    input jr_rec_cu_t i_cu,

    output logic [CYCLES_W-1:0] o_cycles,
    output logic                o_idle
);

  localparam int ABS_W = COEF_W;
  localparam int PART_W = 10;
  localparam int TB_W = 14;

  localparam jr_scan16_t SCAN_RASTER_DIAG = scan_raster_4x4(SCAN_DIAG);
  localparam jr_scan16_t SCAN_RASTER_HOR = scan_raster_4x4(SCAN_HOR);
  localparam jr_scan16_t SCAN_RASTER_VER = scan_raster_4x4(SCAN_VER);

  // Cycles of a bypass string that rides with a regular bin
  function automatic logic [PART_W-1:0] rest4(input logic [PART_W-1:0] bin_count);
    return (bin_count > PART_W'(4)) ? (bin_count - PART_W'(1)) >> 2 : '0;
  endfunction

  // Bins of coeff_abs_level_remaining at Rice parameter rice
  function automatic logic [5:0] remaining_bins(input logic [ABS_W-1:0] value,
                                                input logic [2:0] rice);
    logic [ABS_W:0] shifted;
    logic [4:0] order;
    if ({1'b0, value} < ({1'b0, ABS_W'(3)} << rice)) begin
      return 6'(value >> rice) + 6'd1 + 6'(rice);
    end
    shifted = {1'b0, value} - ((ABS_W + 1)'(3) << rice) + ((ABS_W + 1)'(1) << rice);
    order   = '0;
    for (int b = 0; b <= ABS_W; b++) begin
      if (shifted[b]) order = 5'(b);
    end
    return 6'd4 + 6'({order, 1'b0}) - 6'(rice);
  endfunction

  // Level coding of a CG walked in reverse scan order. Which levels take a
  // greater1 or greater2 flag, and from which base the remainder counts, follow
  // from the CG's own levels alone. We work those out for all 16 positions at
  // once, with the remainder's bins at every Rice parameter, and leave only
  // the choice of parameter to the next stage.
  localparam int RICE_MAX = 4;
  localparam int REM_W = 6;

  typedef struct packed {
    logic                         coded;
    logic [RICE_MAX-1:0]          grow;
    logic [RICE_MAX:0][REM_W-1:0] rem_bins;
  } level_t;

  typedef struct packed {
    level_t [15:0]     level;
    logic [PART_W-1:0] flag_cycles;
  } cg_walk_t;

  function automatic cg_walk_t level_terms(input logic [15:0][ABS_W-1:0] level);
    cg_walk_t walk;
    level_t term;
    logic [15:0] nz;
    logic [4:0] seen;
    logic flagged;
    logic gt2_before;
    logic [ABS_W-1:0] base;
    walk = '0;
    for (int s = 0; s < 16; s++) begin
      nz[s] = level[s] != '0;
    end
    for (int s = 15; s >= 0; s--) begin
      seen = '0;
      gt2_before = 1'b0;
      for (int t = 15; t > s; t--) begin
        seen = seen + 5'(nz[t]);
      end
      for (int t = 15; t > s; t--) begin
        if (nz[t] && level[t] != ABS_W'(1) && $countones(nz & (16'hffff << t)) <= 8) begin
          gt2_before = 1'b1;
        end
      end
      flagged = nz[s] && seen < 5'd8;
      term = '0;
      base = ABS_W'(1);
      term.coded = nz[s];
      if (flagged) begin
        walk.flag_cycles = walk.flag_cycles + PART_W'(1);
        if (level[s] == ABS_W'(1)) begin
          term.coded = 1'b0;
        end else if (!gt2_before) begin
          walk.flag_cycles = walk.flag_cycles + PART_W'(1);
          base = ABS_W'(3);
          term.coded = level[s] >= base;
        end else begin
          base = ABS_W'(2);
        end
      end
      for (int r = 0; r <= RICE_MAX; r++) begin
        term.rem_bins[r] = remaining_bins(level[s] - base, 3'(r));
      end
      for (int r = 0; r < RICE_MAX; r++) begin
        term.grow[r] = level[s] > (ABS_W'(3) << r);
      end
      walk.level[s] = term;
    end
    return walk;
  endfunction

  // The Rice parameter after a run of levels, as a table over the parameter before it
  typedef logic [RICE_MAX:0][2:0] rice_map_t;

  function automatic rice_map_t rice_step(input logic coded, input logic [RICE_MAX-1:0] grow);
    rice_map_t map;
    for (int r = 0; r < RICE_MAX; r++) begin
      map[r] = (coded && grow[r]) ? 3'(r + 1) : 3'(r);
    end
    map[RICE_MAX] = 3'(RICE_MAX);
    return map;
  endfunction

  function automatic rice_map_t rice_then(input rice_map_t first, input rice_map_t second);
    rice_map_t map;
    for (int r = 0; r <= RICE_MAX; r++) begin
      map[r] = (first[r] <= 3'(RICE_MAX)) ? second[first[r]] : 3'(RICE_MAX);
    end
    return map;
  endfunction

  // A serial chain of 16 steps missed the clock, so we form the parameter at each
  // level as a prefix of the step tables, four compositions deep. The result is the
  // remainder bins of the CG.
  function automatic logic [PART_W-1:0] rice_chain(input level_t [15:0] level);
    rice_map_t [15:0] prefix;
    logic [15:0][2:0] rice;
    logic [15:0][REM_W-1:0] taken;
    logic [PART_W-1:0] sum;
    int source;

    // Levels in coding order, position 15 first
    for (int i = 0; i < 16; i++) begin
      prefix[i] = rice_step(level[15-i].coded, level[15-i].grow);
    end
    for (int l = 0; l < 4; l++) begin
      for (int i = 0; i < 16; i++) begin
        if (((i >> l) & 1) == 1) begin
          source = ((i >> (l + 1)) << (l + 1)) + (1 << l) - 1;
          prefix[i] = rice_then(prefix[source], prefix[i]);
        end
      end
    end

    rice[0] = '0;
    for (int i = 1; i < 16; i++) begin
      rice[i] = prefix[i-1][0];
    end

    for (int i = 0; i < 16; i++) begin
      taken[i] = '0;
      if (rice[i] <= 3'(RICE_MAX)) begin
        taken[i] = level[15-i].coded ? level[15-i].rem_bins[rice[i]] : '0;
      end
    end
    sum = '0;
    for (int i = 0; i < 16; i++) begin
      sum = sum + PART_W'(taken[i]);
    end
    return sum;
  endfunction

  // Prefix bin_count and suffix bits of a last position coordinate
  function automatic logic [3:0] last_group(input logic [4:0] pos);
    if (pos < 5'd4) return 4'(pos);
    if (pos < 5'd6) return 4'd4;
    if (pos < 5'd8) return 4'd5;
    if (pos < 5'd12) return 4'd6;
    if (pos < 5'd16) return 4'd7;
    if (pos < 5'd24) return 4'd8;
    return 4'd9;
  endfunction

  function automatic logic [3:0] last_prefix_bins(input logic [4:0] pos,
                                                  input logic [2:0] log2_size);
    logic [3:0] group;
    logic [3:0] group_max;
    group = last_group(pos);
    group_max = {log2_size, 1'b0} - 4'd1;
    return group + ((group < group_max) ? 4'd1 : 4'd0);
  endfunction

  function automatic logic [3:0] last_suffix_bits(input logic [4:0] pos);
    logic [3:0] group;
    group = last_group(pos);
    return (group > 4'd3) ? (group >> 1) - 4'd1 : 4'd0;
  endfunction

  // C1: levels in scan order
  logic                         c1_valid_r;
  logic       [15:0][ABS_W-1:0] c1_abs_r;
  logic                         c1_first_r;
  logic                         c1_last_r;
  logic       [ 5:0]            c1_index_r;
  jr_scan16_t                   raster;

  always_comb begin
    case (i_cg_scan)
      2'(SCAN_HOR): raster = SCAN_RASTER_HOR;
      2'(SCAN_VER): raster = SCAN_RASTER_VER;
      default:      raster = SCAN_RASTER_DIAG;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= i_cg_valid && !i_rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cg_valid) begin
      for (int s = 0; s < 16; s++) begin
        c1_abs_r[s] <= i_cg_lvl[raster[s]][COEF_W-1] ? ABS_W'(-i_cg_lvl[raster[s]]) :
            ABS_W'(i_cg_lvl[raster[s]]);
      end
      c1_first_r <= i_cg_first;
      c1_last_r  <= i_cg_last;
      c1_index_r <= i_cg_index;
    end
  end

  // C2: flags and remainder terms of every level, significance and sign hiding
  logic                  c2_valid_r;
  cg_walk_t              c2_walk_r;
  logic                  c2_first_r;
  logic                  c2_last_r;
  logic     [       5:0] c2_index_r;
  logic     [PART_W-1:0] c2_sig_r;
  logic     [PART_W-1:0] c2_string_base_r;
  logic     [      15:0] c1_nz;
  logic     [       3:0] c1_high;
  logic     [       3:0] c1_low;
  logic     [       4:0] c1_count;
  logic                  c1_hidden;

  always_comb begin
    c1_high  = '0;
    c1_low   = '0;
    c1_count = '0;
    for (int s = 0; s < 16; s++) begin
      c1_nz[s] = (c1_abs_r[s] != '0);
      if (c1_nz[s]) c1_high = 4'(s);
      if (c1_nz[s]) c1_count = c1_count + 5'd1;
    end
    for (int s = 15; s >= 0; s--) begin
      if (c1_nz[s]) c1_low = 4'(s);
    end
    c1_hidden = i_sdh_en && (c1_count != '0) && (c1_high - c1_low > 4'd3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid_r && !i_rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_walk_r  <= level_terms(c1_abs_r);
      c2_first_r <= c1_first_r;
      c2_last_r  <= c1_last_r;
      c2_index_r <= c1_index_r;
      // Significance of a CG before the last one: pos 0 is inferred when nothing above it is set
      if (c1_count == '0) begin
        c2_sig_r <= '0;
      end else begin
        c2_sig_r <= (c1_nz[15:1] != '0) ? PART_W'(16) : PART_W'(15);
      end
      // The string's sign bins less one, so that its cycles are a shift of its length
      c2_string_base_r <= (c1_count == '0) ? '0 : PART_W'(c1_count) - PART_W'(c1_hidden) - PART_W'(1);
    end
  end

  // C3: the Rice chain, then the TB sums
  logic              c3_valid_r;
  logic [  TB_W-1:0] body_sum_r;
  logic [  TB_W-1:0] sig_sum_r;
  logic [PART_W-1:0] last_sig_r;
  logic [  TB_W-1:0] body_sum;
  logic [  TB_W-1:0] sig_sum;
  logic [PART_W-1:0] last_sig;
  logic [PART_W-1:0] c2_string_cycles;
  logic [  TB_W-1:0] body_flags;
  logic [       9:0] c2_key;
  logic [       9:0] last_key_r;

  // A CG with levels has at least one sign, and an empty one has no string
  assign c2_string_cycles = (c2_string_base_r + rice_chain(c2_walk_r.level)) >> 2;

  always_comb begin
    body_flags = (c2_first_r ? '0 : body_sum_r) + TB_W'(c2_walk_r.flag_cycles);
    body_sum = body_flags + TB_W'(c2_string_cycles);
    sig_sum = (c2_first_r ? '0 : sig_sum_r) + ((c2_index_r != '0) ? TB_W'(c2_sig_r) : '0);
    c2_key = {c2_index_r, 4'd0};
    // The significance of the last CG so far, which the TB end takes back out
    if (c2_sig_r != '0 && (c2_first_r || c2_key > last_key_r)) begin
      last_sig = (c2_index_r != '0) ? c2_sig_r : '0;
    end else begin
      last_sig = c2_first_r ? '0 : last_sig_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
    end else begin
      c3_valid_r <= c2_valid_r && c2_last_r && !i_rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_valid_r) begin
      body_sum_r <= body_sum;
      sig_sum_r  <= sig_sum;
      last_sig_r <= last_sig;
      if (c2_sig_r != '0 && (c2_first_r || c2_key > last_key_r)) begin
        last_key_r <= c2_key;
      end else if (c2_first_r) begin
        last_key_r <= '0;
      end
    end
  end

  // TB header fields, delayed to the TB sums
  typedef struct packed {
    logic       cbf;
    logic [5:0] last_cg;
    logic [3:0] last_pos;
    logic [4:0] last_x;
    logic [4:0] last_y;
    logic [2:0] log2_size;
  } tb_end_t;

  tb_end_t tb_in;
  tb_end_t tb_c1_r;
  tb_end_t tb_c2_r;
  tb_end_t tb_c3_r;

  always_comb begin
    tb_in.cbf       = i_tb_cbf;
    tb_in.last_cg   = i_tb_last_cg;
    tb_in.last_pos  = i_tb_last_pos;
    tb_in.last_x    = i_tb_last_x;
    tb_in.last_y    = i_tb_last_y;
    tb_in.log2_size = i_cg_log2_size;
  end

  always_ff @(posedge i_clk) begin
    if (i_cg_valid && i_cg_last) tb_c1_r <= tb_in;
    if (c1_valid_r && c1_last_r) tb_c2_r <= tb_c1_r;
    if (c2_valid_r && c2_last_r) tb_c3_r <= tb_c2_r;
  end

  // C4: cycles of the TB
  logic [  TB_W-1:0] tb_cycles;
  logic [PART_W-1:0] last_bins;

  always_comb begin
    last_bins = PART_W'(last_prefix_bins(tb_c3_r.last_x, tb_c3_r.log2_size)) +
        PART_W'(last_prefix_bins(tb_c3_r.last_y, tb_c3_r.log2_size)) + rest4(
        PART_W'(last_suffix_bits(tb_c3_r.last_x)) + PART_W'(last_suffix_bits(tb_c3_r.last_y)));
    tb_cycles = body_sum_r + sig_sum_r - TB_W'(last_sig_r) + TB_W'(tb_c3_r.last_pos) +
        TB_W'(last_bins) + ((i_ts_en && tb_c3_r.log2_size == 3'd2) ? TB_W'(1) : '0);
    if (tb_c3_r.last_cg != '0) begin
      tb_cycles = tb_cycles + TB_W'(tb_c3_r.last_cg) + TB_W'(15);
    end
  end

  // CU syntax: part mode, luma and chroma modes, cbf flags and cu_qp_delta
  logic [PART_W-1:0] cu_cycles;
  logic [PART_W-1:0] mode_bins;
  logic [       6:0] delta_abs;
  logic [       6:0] delta_rest;
  logic [PART_W-1:0] delta_tail;
  logic [       2:0] pu_count;

  always_comb begin
    pu_count  = i_cu.part_nxn ? 3'd4 : 3'd1;
    mode_bins = '0;
    for (int p = 0; p < 4; p++) begin
      if (3'(p) < pu_count) begin
        if (!i_cu.prev_intra_luma_pred_flag[p]) begin
          mode_bins = mode_bins + PART_W'(5);
        end else begin
          mode_bins = mode_bins + ((i_cu.mpm_idx[p] == 2'd0) ? PART_W'(1) : PART_W'(2));
        end
      end
    end
    cu_cycles = PART_W'(pu_count) + rest4(mode_bins) + PART_W'(1) + PART_W'(2);
    if (i_cu.log2_size_m3 == 2'd0) cu_cycles = cu_cycles + PART_W'(1);
    if (i_cu.part_nxn || i_cu.log2_size_m3 == 2'd3) begin
      cu_cycles = cu_cycles + PART_W'(4);
    end else begin
      cu_cycles = cu_cycles + PART_W'(1);
    end
    if (i_cu.log2_size_m3 == 2'd3) begin
      cu_cycles = cu_cycles + ((i_cu.cbf_cb != '0) ? PART_W'(4) : '0) +
          ((i_cu.cbf_cr != '0) ? PART_W'(4) : '0);
    end

    // cu_qp_delta_abs: TU prefix up to 5, then the EG0 suffix and the sign as one string
    delta_abs  = i_cu.qp_delta[6] ? 7'(-i_cu.qp_delta) : 7'(i_cu.qp_delta);
    delta_rest = (delta_abs > 7'd5) ? delta_abs - 7'd5 : '0;
    delta_tail = (delta_abs != '0) ? PART_W'(1) : '0;
    if (delta_abs >= 7'd5) begin
      delta_tail = delta_tail + PART_W'(1);
      for (int b = 1; b < 7; b++) begin
        if ((delta_rest + 7'd1) >= (7'd1 << b)) delta_tail = delta_tail + PART_W'(2);
      end
    end
    if (i_cu.qp_delta_coded) begin
      cu_cycles = cu_cycles + ((delta_abs >= 7'd5) ? PART_W'(5) : PART_W'(delta_abs) + PART_W'(1)) +
          rest4(delta_tail);
    end
  end

  // CTU sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cycles <= '0;
    end else if (i_ctu_open || i_rollback) begin
      o_cycles <= '0;
    end else begin
      o_cycles <= o_cycles + ((c3_valid_r && tb_c3_r.cbf) ? CYCLES_W'(tb_cycles) : '0) +
          (i_cu_valid ? CYCLES_W'(cu_cycles) : '0);
    end
  end

  assign o_idle = !c1_valid_r && !c2_valid_r && !c3_valid_r;

`ifndef SYNTHESIS
  a_last_cg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (c3_valid_r && tb_c3_r.cbf) |-> (last_key_r[9:4] == tb_c3_r.last_cg))
  else $error("jr_rdo_count: last CG differs from the record writer's");
  // The abort restart clears the count, and the cycle after it still sees the old value
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      o_cycles
  ) <= o_cycles || $past(
      i_ctu_open || i_rollback || !i_rst_n
  ))
  else $error("jr_rdo_count: CTU count wrapped");
`endif
endmodule
