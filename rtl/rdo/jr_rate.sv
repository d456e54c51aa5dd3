// Residual rate estimator. Levels arrive one CG per cycle in raster CG order, but
// H.265 codes a TB from its last CG backwards, so we park the CGs in a RAM and, once
// a TB is complete, read them back in reverse scan order at one CG per cycle. Each
// CG then goes through context selection (csbf, significance, greater-1 and -2, the
// last position on the first CG), the Rice parameter chain and the table look-up,
// and the TB's Q15 cost leaves in TB order.
module jr_rate
  import jr_pkg::*;
  import jr_rdo_pkg::*;
  import jr_rate_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input jr_ctx_set_t i_ctx,
    input logic        i_sdh_en,
    input logic        i_ts_en,

    // Levels from jr_xfm
    input logic                           i_cg_valid,
    input jr_blk_cmd_t                    i_cg_cmd,
    input logic        [15:0][COEF_W-1:0] i_cg_lvl,

    // One result per TB
    output logic        o_valid,
    output logic [ 4:0] o_tag,
    output logic        o_recon,
    output logic        o_cbf,
    output logic [31:0] o_bits
);

  localparam int BUF_DEPTH = 256;
  localparam int BUF_AW = $clog2(BUF_DEPTH);
  localparam int DESC_DEPTH = 96;
  localparam int BITS_W = 32;
  localparam int BYPASS_Q15 = 32768;
  localparam int ABS_W = COEF_W + 1;
  localparam int CTX_IDX_W = $clog2(NUM_CTX);

  // Greater-1 context: luma sets 0 to 3, chroma sets 0 and 1 after 16 luma contexts
  function automatic logic [CTX_IDX_W-1:0] gt1_index(input logic chroma, input logic [1:0] set,
                                                     input logic [1:0] g1_ctx);
    logic [4:0] offset;
    offset = chroma ? {2'b10, set[0], g1_ctx} : {1'b0, set, g1_ctx};
    return CTX_IDX_W'(CTX_GT1) + CTX_IDX_W'(offset);
  endfunction

  localparam jr_scan16_t SCAN_RASTER_DIAG = scan_raster_4x4(SCAN_DIAG);
  localparam jr_scan16_t SCAN_RASTER_HOR = scan_raster_4x4(SCAN_HOR);
  localparam jr_scan16_t SCAN_RASTER_VER = scan_raster_4x4(SCAN_VER);

  function automatic logic [3:0][63:0][5:0] cg_pos_table();
    logic [3:0][63:0][5:0] t;
    t = '0;
    for (int l = 0; l < 4; l++) begin
      for (int p = 0; p < (1 << (2 * l)); p++) t[l][p] = diag_pos(1 << l, p);
    end
    return t;
  endfunction

  function automatic logic [3:0][63:0][5:0] cg_raster_table();
    logic [3:0][63:0][5:0] t;
    t = '0;
    for (int l = 0; l < 4; l++) begin
      for (int s = 0; s < (1 << (2 * l)); s++) t[l][s] = diag_raster(1 << l, s);
    end
    return t;
  endfunction

  localparam logic [3:0][63:0][5:0] CG_POS = cg_pos_table();
  localparam logic [3:0][63:0][5:0] CG_RASTER = cg_raster_table();

  // 4x4 significance map of H.265 clause 9.3.4.2.5
  localparam logic [15:0][3:0] SIG_MAP_4X4 = {
    4'd0, 4'd8, 4'd7, 4'd7, 4'd8, 4'd8, 4'd6, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd5, 4'd4, 4'd1, 4'd0
  };

  // CG scan position and raster index; horizontal and vertical scans reach 2x2 grids only
  function automatic logic [5:0] cg_scan(input logic [1:0] scan, input logic [1:0] log2m,
                                         input logic [5:0] raster);
    if (scan == 2'(SCAN_VER) && log2m == 2'd1) return {4'd0, raster[0], raster[1]};
    if (scan == 2'(SCAN_HOR)) return raster;
    return CG_POS[log2m][raster];
  endfunction

  function automatic logic [5:0] cg_raster(input logic [1:0] scan, input logic [1:0] log2m,
                                           input logic [5:0] pos);
    if (scan == 2'(SCAN_VER) && log2m == 2'd1) return {4'd0, pos[0], pos[1]};
    if (scan == 2'(SCAN_HOR)) return pos;
    return CG_RASTER[log2m][pos];
  endfunction

  function automatic logic [BITS_W-1:0] bin_cost(input logic [CTX_STATE_W-1:0] state,
                                                 input logic bin);
    return BITS_W'(BITS_Q15[state[5:0]][bin!=state[6]]);
  endfunction

  // Bypass bins of coeff_abs_level_remaining (H.265 clause 9.3.3.11)
  function automatic logic [5:0] remaining_bins(input logic [ABS_W-1:0] value,
                                                input logic [2:0] rice);
    logic [ABS_W-1:0] rest;
    logic [ABS_W-1:0] groups;
    int exp_len;
    if ((value >> rice) < ABS_W'(4)) return 6'((value >> rice) + ABS_W'(rice) + 1'b1);
    rest = value - (ABS_W'(4) << rice);
    groups = (rest >> (rice + 3'd1)) + 1'b1;
    exp_len = 0;
    for (int b = 0; b < ABS_W; b++) begin
      if (groups[b]) exp_len = b;
    end
    return 6'(5 + int'(rice) + 1 + 2 * exp_len);
  endfunction

  // The Rice chain is serial over eight coefficients a stage. We find each coefficient's
  // bins and parameter steps for every Rice value up front, so the chain itself is only
  // a small multiplexer per coefficient (it missed 400 MHz with the shift and compare
  // inside it).
  function automatic logic [7:0][5:0] bins_by_rice(input logic [ABS_W-1:0] value);
    logic [7:0][5:0] count;
    count = '0;
    for (int r = 0; r <= 4; r++) count[r] = remaining_bins(value, 3'(r));
    return count;
  endfunction

  function automatic logic [3:0] rice_steps(input logic [ABS_W-1:0] abs_level);
    logic [3:0] steps;
    for (int r = 0; r < 4; r++) steps[r] = abs_level > (ABS_W'(3) << r);
    return steps;
  endfunction

  // Write side: CGs go into the buffer in arrival order
  typedef struct packed {
    logic [1:0]        comp;
    logic [2:0]        log2_size;
    logic [1:0]        scan;
    logic              ts;
    logic [4:0]        tag;
    logic              recon;
    logic [BUF_AW-1:0] base;
    logic [5:0]        last_cg;
    logic              nz;
  } tb_desc_t;

  logic     [BUF_AW-1:0] wr_base_r;
  logic                  wr_nz_r;
  logic     [       5:0] wr_last_r;
  logic     [       1:0] in_log2m;
  logic     [       1:0] in_scan;
  logic     [       6:0] in_num_cg;
  logic                  in_first;
  logic                  in_last;
  logic                  in_nz;
  logic     [       5:0] in_cg_pos;
  logic                  in_tb_nz;
  logic     [       5:0] in_tb_last;
  tb_desc_t              desc_in;
  tb_desc_t              desc_head;
  logic                  desc_empty;
  logic                  desc_full;
  logic                  desc_pop;

  always_comb begin
    in_log2m = 2'(i_cg_cmd.log2_size - 3'd2);
    in_scan = scan_idx(i_cg_cmd.comp, i_cg_cmd.log2_size, i_cg_cmd.mode);
    in_num_cg = 7'd1 << (2 * in_log2m);
    in_first = (i_cg_cmd.blk == 6'd0);
    in_last = (7'(i_cg_cmd.blk) == in_num_cg - 7'd1);
    in_nz = (i_cg_lvl != '0);
    in_cg_pos = cg_scan(in_scan, in_log2m, i_cg_cmd.blk);
    in_tb_nz = in_nz || (!in_first && wr_nz_r);
    in_tb_last = (!in_first && wr_nz_r && (!in_nz || wr_last_r > in_cg_pos)) ? wr_last_r : in_cg_pos;

    desc_in.comp = i_cg_cmd.comp;
    desc_in.log2_size = i_cg_cmd.log2_size;
    desc_in.scan = in_scan;
    desc_in.ts = i_cg_cmd.ts;
    desc_in.tag = i_cg_cmd.tag;
    desc_in.recon = i_cg_cmd.recon;
    desc_in.base = wr_base_r;
    desc_in.last_cg = in_tb_last;
    desc_in.nz = in_tb_nz;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_base_r <= '0;
      wr_nz_r   <= 1'b0;
    end else if (i_cg_valid) begin
      wr_nz_r <= in_tb_nz;
      if (in_last) begin
        wr_base_r <= wr_base_r + BUF_AW'(in_num_cg);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cg_valid) begin
      wr_last_r <= in_tb_last;
    end
  end

  jr_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(tb_desc_t))
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_cg_valid && in_last),
      .i_data (desc_in),
      .o_full (desc_full),
      .i_pop  (desc_pop),
      .o_data (desc_head),
      .o_empty(desc_empty),
      .o_count()
  );

  // Read side: one CG per cycle in reverse scan order, TBs back to back
  logic                  rd_active_r;
  tb_desc_t              rd_desc_r;
  logic     [       5:0] rd_pos_r;
  logic                  rd_first_r;
  logic                  rd_done;
  logic                  rd_en;
  logic     [BUF_AW-1:0] rd_addr;
  logic     [       5:0] rd_raster;
  logic     [     255:0] rd_data;

  always_comb begin
    rd_done   = rd_active_r && (rd_pos_r == '0 || !rd_desc_r.nz);
    desc_pop  = !desc_empty && (!rd_active_r || rd_done);
    rd_raster = cg_raster(rd_desc_r.scan, 2'(rd_desc_r.log2_size - 3'd2), rd_pos_r);
    rd_en     = rd_active_r && rd_desc_r.nz;
    rd_addr   = rd_desc_r.base + BUF_AW'(rd_raster);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
    end else if (desc_pop) begin
      rd_active_r <= 1'b1;
    end else if (rd_done) begin
      rd_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_pop) begin
      rd_desc_r  <= desc_head;
      rd_pos_r   <= desc_head.last_cg;
      rd_first_r <= 1'b1;
    end else if (rd_active_r) begin
      rd_pos_r   <= rd_pos_r - 1'b1;
      rd_first_r <= 1'b0;
    end
  end

  jr_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(256)
  ) u_buf (
      .i_clk    (i_clk),
      .i_wr_en  (i_cg_valid),
      .i_wr_addr(wr_base_r + BUF_AW'(i_cg_cmd.blk)),
      .i_wr_data(i_cg_lvl),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Stage 1: CG read back
  logic           s1_valid_r;
  tb_desc_t       s1_desc_r;
  logic     [5:0] s1_pos_r;
  logic     [5:0] s1_raster_r;
  logic           s1_first_r;
  logic           s1_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= rd_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_active_r) begin
      s1_desc_r   <= rd_desc_r;
      s1_pos_r    <= rd_pos_r;
      s1_raster_r <= rd_raster;
      s1_first_r  <= rd_first_r;
      s1_last_r   <= rd_done;
    end
  end

  // Stage 2: syntax of the CG, contexts and states
  logic       [         15:0][   COEF_W-1:0] s2_lvl;
  jr_scan16_t                                s2_raster_of;
  logic       [         15:0][    ABS_W-1:0] s2_abs;
  logic       [         15:0]                s2_sig;
  logic                                      s2_chroma;
  logic       [          1:0]                s2_log2m;
  logic       [          2:0]                s2_xs;
  logic       [          2:0]                s2_ys;
  logic       [         63:0]                csbf_r;
  logic       [         63:0]                s2_csbf_prev;
  logic                                      s2_right;
  logic                                      s2_below;
  logic                                      s2_cg_nz;
  logic                                      s2_csbf_coded;
  logic       [          3:0]                s2_last_pos;
  logic                                      s2_infer_dc;
  logic       [         15:0]                s2_sig_coded;
  logic       [         15:0][CTX_IDX_W-1:0] s2_sig_state;
  logic                                      prev_gt1_r;
  logic       [          1:0]                s2_ctx_set;
  logic       [          7:0]                s2_gt1_coded;
  logic       [          7:0]                s2_gt1_bin;
  logic       [          7:0][CTX_IDX_W-1:0] s2_gt1_state;
  logic                                      s2_gt2_coded;
  logic                                      s2_gt2_bin;
  logic       [          4:0]                s2_signs;
  logic       [CTX_IDX_W-1:0]                s2_csbf_state;
  logic       [CTX_IDX_W-1:0]                s2_gt2_state;
  logic       [         15:0][    ABS_W-1:0] s2_rem_value;
  logic       [         15:0]                s2_rem_coded;
  logic       [         15:0][    ABS_W-1:0] s2_rem_abs;
  logic       [          4:0]                s2_last_x;
  logic       [          4:0]                s2_last_y;
  logic       [         17:0]                s2_last_bins;
  logic       [         17:0]                s2_last_coded;
  logic       [         17:0][CTX_IDX_W-1:0] s2_last_state;
  logic       [          3:0]                s2_last_suffix;
  logic                                      s2_ts_coded;
  logic       [CTX_IDX_W-1:0]                s2_ts_state;

  // Last position bins for one coordinate: prefix in context, suffix bypass
  localparam logic [31:0][3:0] GROUP_IDX = {
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd7,
    4'd7,
    4'd7,
    4'd7,
    4'd6,
    4'd6,
    4'd6,
    4'd6,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd3,
    4'd2,
    4'd1,
    4'd0
  };

  always_comb begin
    s2_lvl = rd_data;
    case (s1_desc_r.scan)
      2'(SCAN_HOR): s2_raster_of = SCAN_RASTER_HOR;
      2'(SCAN_VER): s2_raster_of = SCAN_RASTER_VER;
      default:      s2_raster_of = SCAN_RASTER_DIAG;
    endcase
    s2_chroma = (s1_desc_r.comp != COMP_Y);
    s2_log2m  = 2'(s1_desc_r.log2_size - 3'd2);
    s2_xs     = 3'(s1_raster_r & ((6'd1 << s2_log2m) - 6'd1));
    s2_ys     = 3'(s1_raster_r >> s2_log2m);

    // Magnitudes in scan order
    for (int n = 0; n < 16; n++) begin
      logic signed [COEF_W-1:0] v;
      v = s2_lvl[s2_raster_of[n]];
      s2_abs[n] = v[COEF_W-1] ? ABS_W'(-{v[COEF_W-1], v}) : ABS_W'(v);
      s2_sig[n] = (v != '0);
    end
    s2_cg_nz = (s2_sig != '0);

    // Neighbouring CGs already coded in this TB
    s2_csbf_prev = s1_first_r ? '0 : csbf_r;
    s2_right = (32'(s2_xs) + 1 < (32'(1) << s2_log2m)) ? s2_csbf_prev[s1_raster_r+6'd1] : 1'b0;
    s2_below = (32'(s2_ys) + 1 < (32'(1) << s2_log2m)) ?
        s2_csbf_prev[s1_raster_r+(6'd1<<s2_log2m)] : 1'b0;
    s2_csbf_coded = !s1_first_r && (s1_pos_r != '0);
    s2_csbf_state = CTX_IDX_W'(CTX_CSBF + (s2_right || s2_below ? 1 : 0) + (s2_chroma ? 2 : 0));

    // Last position inside the first CG
    s2_last_pos = '0;
    for (int n = 0; n < 16; n++) begin
      if (s2_sig[n]) s2_last_pos = 4'(n);
    end

    // Significance flags
    s2_infer_dc = s2_csbf_coded && (s2_sig[15:1] == '0);
    for (int n = 0; n < 16; n++) begin
      int xp;
      int yp;
      int xc;
      int yc;
      int sig_ctx;
      xp = int'(s2_raster_of[n][1:0]);
      yp = int'(s2_raster_of[n][3:2]);
      xc = int'(s2_xs) * 4 + xp;
      yc = int'(s2_ys) * 4 + yp;
      if (s1_desc_r.log2_size == 3'd2) begin
        sig_ctx = int'(SIG_MAP_4X4[{s2_raster_of[n][3:2], s2_raster_of[n][1:0]}]);
      end else if (xc + yc == 0) begin
        sig_ctx = 0;
      end else begin
        case ({
          s2_below, s2_right
        })
          2'b00:   sig_ctx = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
          2'b01:   sig_ctx = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
          2'b10:   sig_ctx = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
          default: sig_ctx = 2;
        endcase
        if (!s2_chroma && (s2_xs != '0 || s2_ys != '0)) sig_ctx += 3;
        if (s1_desc_r.log2_size == 3'd3) begin
          sig_ctx += (s1_desc_r.scan == 2'(SCAN_DIAG)) ? 9 : 15;
        end else begin
          sig_ctx += s2_chroma ? 12 : 21;
        end
      end
      s2_sig_state[n] = CTX_IDX_W'(CTX_SIG + (s2_chroma ? 27 : 0) + sig_ctx);
      s2_sig_coded[n] = s2_cg_nz || !s2_csbf_coded;
      if (s1_first_r && n >= int'(s2_last_pos)) s2_sig_coded[n] = 1'b0;
      if (n == 0 && s2_infer_dc) s2_sig_coded[n] = 1'b0;
    end

    // Greater-1 and greater-2 flags on the first eight levels in coding order
    s2_ctx_set = ((s1_pos_r == '0 || s2_chroma) ? 2'd0 : 2'd2) + ((!s1_first_r && prev_gt1_r) ? 2'd1 : 2'd0);
    s2_gt1_coded = '0;
    s2_gt1_state = '0;
    s2_gt1_bin = '0;
    s2_gt2_coded = 1'b0;
    s2_gt2_bin = 1'b0;
    s2_rem_coded = '0;
    s2_rem_value = '0;
    s2_rem_abs = '0;
    begin
      logic [3:0] count;
      int         g1_ctx;
      logic       seen_one;
      count = '0;
      g1_ctx = 1;
      seen_one = 1'b0;
      for (int n = 15; n >= 0; n--) begin
        if (s2_sig[n]) begin
          logic [1:0] threshold;
          if (count < 4'd8) begin
            s2_gt1_coded[count[2:0]] = 1'b1;
            s2_gt1_bin[count[2:0]] = (s2_abs[n] > ABS_W'(1));
            s2_gt1_state[count[2:0]] = gt1_index(s2_chroma, s2_ctx_set, 2'(g1_ctx));
            threshold = 2'd2;
            if (s2_abs[n] > ABS_W'(1) && !seen_one) begin
              s2_gt2_coded = 1'b1;
              s2_gt2_bin = (s2_abs[n] > ABS_W'(2));
              threshold = 2'd3;
            end
            if (s2_abs[n] > ABS_W'(1)) begin
              seen_one = 1'b1;
              g1_ctx   = 0;
            end else if (g1_ctx > 0 && g1_ctx < 3) begin
              g1_ctx++;
            end
          end else begin
            threshold = 2'd1;
          end
          s2_rem_coded[n] = (s2_abs[n] >= ABS_W'(threshold));
          s2_rem_value[n] = s2_abs[n] - ABS_W'(threshold);
          s2_rem_abs[n]   = s2_abs[n];
          if (count < 4'd8) count = count + 4'd1;
        end
      end

    end
    s2_gt2_state = CTX_IDX_W'(CTX_GT2 + (s2_chroma ? 4 : 0) + int'(s2_ctx_set));

    // Signs, less the one sign data hiding leaves out
    s2_signs = '0;
    for (int n = 0; n < 16; n++) s2_signs = s2_signs + 5'(s2_sig[n]);
    begin
      int first_sig;
      int last_sig;
      first_sig = 16;
      last_sig  = -1;
      for (int n = 15; n >= 0; n--) begin
        if (s2_sig[n]) first_sig = n;
      end
      for (int n = 0; n < 16; n++) begin
        if (s2_sig[n]) last_sig = n;
      end
      if (i_sdh_en && s2_cg_nz && (last_sig - first_sig > 3)) s2_signs = s2_signs - 5'd1;
    end

    // Last position and transform skip flag, coded with the first CG
    s2_last_x = 5'({s2_xs, 2'b00}) + 5'(s2_raster_of[s2_last_pos][1:0]);
    s2_last_y = 5'({s2_ys, 2'b00}) + 5'(s2_raster_of[s2_last_pos][3:2]);
    if (s1_desc_r.scan == 2'(SCAN_VER)) begin
      {s2_last_x, s2_last_y} = {s2_last_y, s2_last_x};
    end
    s2_last_bins   = '0;
    s2_last_coded  = '0;
    s2_last_suffix = '0;
    for (int c = 0; c < 2; c++) begin
      int value;
      int prefix;
      int cmax;
      int offset;
      int shift;
      value  = (c == 0) ? int'(s2_last_x) : int'(s2_last_y);
      prefix = int'(GROUP_IDX[value]);
      cmax   = 2 * int'(s1_desc_r.log2_size) - 1;
      if (s2_chroma) begin
        offset = 15;
        shift  = int'(s1_desc_r.log2_size) - 2;
      end else begin
        offset = 3 * (int'(s1_desc_r.log2_size) - 2) + ((int'(s1_desc_r.log2_size) - 1) >> 2);
        shift  = (int'(s1_desc_r.log2_size) + 1) >> 2;
      end
      for (int i = 0; i < 9; i++) begin
        s2_last_coded[c*9+i] = s1_first_r && (i < prefix || (i == prefix && prefix < cmax));
        s2_last_bins[c*9+i] = (i < prefix);
        s2_last_state[c*9+i] = CTX_IDX_W'(((c == 0) ? CTX_LAST_X : CTX_LAST_Y) + offset + (i >> shift));
      end
      if (s1_first_r && prefix > 3) s2_last_suffix = s2_last_suffix + 4'((prefix >> 1) - 1);
    end
    s2_ts_coded = s1_first_r && i_ts_en && (s1_desc_r.log2_size == 3'd2);
    s2_ts_state = CTX_IDX_W'(CTX_TS_FLAG + (s2_chroma ? 1 : 0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csbf_r     <= '0;
      prev_gt1_r <= 1'b0;
    end else if (s1_valid_r && s1_desc_r.nz) begin
      csbf_r <= s2_csbf_prev;
      csbf_r[s1_raster_r] <= s2_cg_nz;
      if (s2_cg_nz) begin
        prev_gt1_r <= (s2_gt1_bin & s2_gt1_coded) != '0;
      end else if (s1_first_r) begin
        prev_gt1_r <= 1'b0;
      end
    end
  end

  // Stage 3: every regular bin of the CG with its state, and the remainders
  localparam int NUM_BINS = 45;
  localparam int NUM_GROUPS = 5;
  localparam int GROUP_BINS = 9;
  localparam int PART_W = 22;

  logic                                 s3_valid_r;
  logic                                 s3_first_r;
  logic                                 s3_last_r;
  logic                                 s3_nz_r;
  logic [         4:0]                  s3_tag_r;
  logic                                 s3_recon_r;
  logic [NUM_BINS-1:0]                  s3_coded_r;
  logic [NUM_BINS-1:0]                  s3_bin_r;
  logic [NUM_BINS-1:0][CTX_STATE_W-1:0] s3_state_r;
  logic [        15:0]                  s3_rem_coded_r;
  logic [        15:0][      ABS_W-1:0] s3_rem_value_r;
  logic [        15:0][      ABS_W-1:0] s3_rem_abs_r;
  logic [         9:0]                  s3_bypass_r;
  logic [NUM_BINS-1:0]                  s2_coded;
  logic [NUM_BINS-1:0]                  s2_bin;
  logic [NUM_BINS-1:0][  CTX_IDX_W-1:0] s2_state;

  // Bin list: transform skip, last position, csbf, significance, greater-1, greater-2
  always_comb begin
    s2_coded    = '0;
    s2_bin      = '0;
    s2_state    = '0;
    s2_coded[0] = s2_ts_coded;
    s2_bin[0]   = s1_desc_r.ts;
    s2_state[0] = s2_ts_state;
    for (int i = 0; i < 18; i++) begin
      s2_coded[1+i] = s2_last_coded[i];
      s2_bin[1+i]   = s2_last_bins[i];
      s2_state[1+i] = s2_last_state[i];
    end
    s2_coded[19] = s2_csbf_coded;
    s2_bin[19]   = s2_cg_nz;
    s2_state[19] = s2_csbf_state;
    for (int n = 0; n < 16; n++) begin
      s2_coded[20+n] = s2_sig_coded[n];
      s2_bin[20+n]   = s2_sig[n];
      s2_state[20+n] = s2_sig_state[n];
    end
    for (int k = 0; k < 8; k++) begin
      s2_coded[36+k] = s2_gt1_coded[k];
      s2_bin[36+k]   = s2_gt1_bin[k];
      s2_state[36+k] = s2_gt1_state[k];
    end
    s2_coded[44] = s2_gt2_coded;
    s2_bin[44]   = s2_gt2_bin;
    s2_state[44] = s2_gt2_state;
  end

  // Stage 2b: context look-ups, apart from the syntax so that neither fills a cycle
  logic                                       t_valid_r;
  logic                                       t_first_r;
  logic                                       t_last_r;
  logic                                       t_nz_r;
  logic [               4:0]                  t_tag_r;
  logic                                       t_recon_r;
  logic [      NUM_BINS-1:0]                  t_coded_r;
  logic [      NUM_BINS-1:0]                  t_bin_r;
  logic [      NUM_BINS-1:0][  CTX_IDX_W-1:0] t_index_r;
  logic [              15:0]                  t_rem_coded_r;
  logic [              15:0][      ABS_W-1:0] t_rem_value_r;
  logic [              15:0][      ABS_W-1:0] t_rem_abs_r;
  logic [               9:0]                  t_bypass_r;

  // The snapshot padded to the index range, so no look-up can pass its end
  logic [(1<<CTX_IDX_W)-1:0][CTX_STATE_W-1:0] ctx_padded;

  assign ctx_padded = ((1 << CTX_IDX_W) * CTX_STATE_W)'(i_ctx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r <= 1'b0;
    end else begin
      t_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      t_first_r     <= s1_first_r;
      t_last_r      <= s1_last_r;
      t_nz_r        <= s1_desc_r.nz;
      t_tag_r       <= s1_desc_r.tag;
      t_recon_r     <= s1_desc_r.recon;
      t_coded_r     <= s1_desc_r.nz ? s2_coded : '0;
      t_bin_r       <= s2_bin;
      t_index_r     <= s2_state;
      t_rem_coded_r <= s1_desc_r.nz ? s2_rem_coded : '0;
      t_rem_value_r <= s2_rem_value;
      t_rem_abs_r   <= s2_rem_abs;
      t_bypass_r    <= s1_desc_r.nz ? 10'(s2_last_suffix) + 10'(s2_signs) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= t_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t_valid_r) begin
      s3_first_r     <= t_first_r;
      s3_last_r      <= t_last_r;
      s3_nz_r        <= t_nz_r;
      s3_tag_r       <= t_tag_r;
      s3_recon_r     <= t_recon_r;
      s3_coded_r     <= t_coded_r;
      s3_bin_r       <= t_bin_r;
      s3_rem_coded_r <= t_rem_coded_r;
      s3_rem_value_r <= t_rem_value_r;
      s3_rem_abs_r   <= t_rem_abs_r;
      s3_bypass_r    <= t_bypass_r;
      for (int i = 0; i < NUM_BINS; i++) begin
        s3_state_r[i] <= ctx_padded[t_index_r[i]];
      end
    end
  end

  // Stage 4: table look-up in groups, first half of the Rice chain
  logic                              s4_valid_r;
  logic                              s4_first_r;
  logic                              s4_last_r;
  logic                              s4_nz_r;
  logic [           4:0]             s4_tag_r;
  logic                              s4_recon_r;
  logic [NUM_GROUPS-1:0][PART_W-1:0] s4_part_r;
  logic [           7:0]             s4_rem_coded_r;
  logic [           7:0][ ABS_W-1:0] s4_rem_value_r;
  logic [           7:0][ ABS_W-1:0] s4_rem_abs_r;
  logic [           2:0]             s4_rice_r;
  logic [           9:0]             s4_bypass_r;
  logic [NUM_GROUPS-1:0][PART_W-1:0] s3_part;
  logic [           2:0]             s3_rice;
  logic [           9:0]             s3_bypass;
  logic [           7:0][       5:0] s3_bins;
  logic [           3:0]             s3_steps;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      s3_part[g] = '0;
      for (int i = g * GROUP_BINS; i < (g + 1) * GROUP_BINS; i++) begin
        if (s3_coded_r[i]) s3_part[g] += PART_W'(bin_cost(s3_state_r[i], s3_bin_r[i]));
      end
    end
    s3_rice   = '0;
    s3_bypass = s3_bypass_r;
    for (int n = 15; n >= 8; n--) begin
      s3_bins  = bins_by_rice(s3_rem_value_r[n]);
      s3_steps = rice_steps(s3_rem_abs_r[n]);
      if (s3_rem_coded_r[n]) begin
        s3_bypass += 10'(s3_bins[s3_rice]);
        if (s3_rice < 3'd4 && s3_steps[s3_rice[1:0]]) s3_rice = s3_rice + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_first_r     <= s3_first_r;
      s4_last_r      <= s3_last_r;
      s4_nz_r        <= s3_nz_r;
      s4_tag_r       <= s3_tag_r;
      s4_recon_r     <= s3_recon_r;
      s4_part_r      <= s3_part;
      s4_rem_coded_r <= s3_rem_coded_r[7:0];
      s4_rem_value_r <= s3_rem_value_r[7:0];
      s4_rem_abs_r   <= s3_rem_abs_r[7:0];
      s4_rice_r      <= s3_rice;
      s4_bypass_r    <= s3_bypass;
    end
  end

  // Stage 5: second half of the Rice chain and the CG total
  logic                   s5_valid_r;
  logic                   s5_first_r;
  logic                   s5_last_r;
  logic                   s5_nz_r;
  logic [       4:0]      s5_tag_r;
  logic                   s5_recon_r;
  logic [BITS_W-1:0]      s5_regular_r;
  logic [       9:0]      s5_bypass_r;
  logic [BITS_W-1:0]      s4_regular;
  logic [       2:0]      s4_rice;
  logic [       9:0]      s4_bypass;
  logic [       7:0][5:0] s4_bins;
  logic [       3:0]      s4_steps;

  always_comb begin
    s4_regular = '0;
    for (int g = 0; g < NUM_GROUPS; g++) s4_regular += BITS_W'(s4_part_r[g]);
    s4_rice   = s4_rice_r;
    s4_bypass = s4_bypass_r;
    for (int n = 7; n >= 0; n--) begin
      s4_bins  = bins_by_rice(s4_rem_value_r[n]);
      s4_steps = rice_steps(s4_rem_abs_r[n]);
      if (s4_rem_coded_r[n]) begin
        s4_bypass += 10'(s4_bins[s4_rice]);
        if (s4_rice < 3'd4 && s4_steps[s4_rice[1:0]]) s4_rice = s4_rice + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_first_r   <= s4_first_r;
      s5_last_r    <= s4_last_r;
      s5_nz_r      <= s4_nz_r;
      s5_tag_r     <= s4_tag_r;
      s5_recon_r   <= s4_recon_r;
      s5_regular_r <= s4_regular;
      s5_bypass_r  <= s4_bypass;
    end
  end

  // Stage 6: TB total
  logic [BITS_W-1:0] acc_r;
  logic [BITS_W-1:0] s5_cg_bits;
  logic [BITS_W-1:0] s5_tb_bits;

  always_comb begin
    s5_cg_bits = s5_regular_r + (BITS_W'(s5_bypass_r) << $clog2(BYPASS_Q15));
    s5_tb_bits = (s5_first_r ? '0 : acc_r) + s5_cg_bits;
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      acc_r <= s5_tb_bits;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s5_valid_r && s5_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r && s5_last_r) begin
      o_bits  <= s5_tb_bits;
      o_cbf   <= s5_nz_r;
      o_tag   <= s5_tag_r;
      o_recon <= s5_recon_r;
    end
  end

`ifndef SYNTHESIS
  // The buffer holds at most the TB being coded and the one arriving behind it
  logic [BUF_AW:0] occupancy_r;
  logic [     6:0] rd_release;

  assign rd_release = rd_done ? 7'd1 << (2 * (rd_desc_r.log2_size - 3'd2)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else begin
      occupancy_r <= occupancy_r + (BUF_AW + 1)'(i_cg_valid) - (BUF_AW + 1)'(rd_release);
    end
  end

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= (BUF_AW + 1)'(BUF_DEPTH))
  else $error("jr_rate: CG buffer overrun");
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cg_valid && in_last) |-> !desc_full)
  else $error("jr_rate: TB queue overflow");
`endif
endmodule
