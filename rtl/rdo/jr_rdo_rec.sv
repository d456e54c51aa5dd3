// Record writer of the reconstruction pass. We take the quantized levels of every
// reconstruction-pass CG, write the CG words at once and the TU header word (which
// needs the last position) when the TB ends, drop TBs whose levels are all zero or
// whose residual the walker refused, and write the CU word at the address reserved
// for it once its cbf flags are known. The CU QpY is derived there as the decoder
// does (qPY_PRED, cu_qp_delta in the first coded TU of the quantization group) and
// handed to jr_recon with the CU.
module jr_rdo_rec
  import jr_pkg::*;
  import jr_rdo_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int DROP_COUNT_W = 9,
    parameter int CYCLES_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // CTU control
    input  logic                    i_ctu_open,
    input  logic        [RING_AW:0] i_base_ptr,
    input  logic                    i_first_in_slice,
    input  logic        [ QP_W-1:0] i_slice_qp,
    input  logic                    i_sdh_en,
    input  logic                    i_ts_en,
    input  logic                    i_rollback,
    input  logic                    i_ctu_close,
    input  jr_rec_ctu_t             i_ctu_rec,
    output logic                    o_closed,
    output logic        [RING_AW:0] o_end_ptr,
    output logic                    o_idle,

    // CUs from the reconstruction walker
    input  logic            i_cu_info_valid,
    input  jr_rdo_cu_info_t i_cu_info,
    output logic            o_cu_info_pop,

    // Levels from jr_xfm and the walker's residual verdicts
    input  logic                                       i_cg_valid,
    input  jr_blk_cmd_t                                i_cg_cmd,
    input  logic        [            15:0][COEF_W-1:0] i_cg_lvl,
    input  logic                                       i_keep_valid,
    input  logic                                       i_keep,
    output logic        [DROP_COUNT_W-1:0]             o_drop_count,
    output logic        [    CYCLES_W-1:0]             o_cycles,

    // CU to jr_recon
    output logic       o_cu_valid,
    output jr_rec_cu_t o_cu,

    // Word reserved for each CU, written once its TBs are done
    output logic               o_cu_slot,
    output logic [RING_AW-1:0] o_cu_slot_addr,

    // Ring port
    output logic               o_ring_wr_en,
    output logic [RING_AW-1:0] o_ring_wr_addr,
    output logic [ RING_W-1:0] o_ring_wr_data
);

  localparam int PTR_W = RING_AW + 1;
  localparam int KEEP_DEPTH = 8;
  localparam int HDR_PAD_W = RING_KIND_LSB - RING_TU_LSB - $bits(jr_rec_tu_t);
  localparam int CU_PAD_W = RING_KIND_LSB - $bits(jr_rec_cu_t);
  localparam int CTU_PAD_W = RING_KIND_LSB - $bits(jr_rec_ctu_t);
  localparam int QP_BD_OFFSET = 6 * (BIT_DEPTH - 8);
  localparam int QP_DELTA_MAX = 25 + QP_BD_OFFSET / 2;
  localparam int QP_DELTA_MIN = -(26 + QP_BD_OFFSET / 2);
  localparam int QP_WRAP = 52 + QP_BD_OFFSET;

  // Scan tables
  function automatic logic [3:0][63:0][5:0] cg_diag_table();
    logic [3:0][63:0][5:0] t;
    t = '0;
    for (int l = 0; l < 4; l++) begin
      for (int p = 0; p < (1 << (2 * l)); p++) t[l][p] = diag_pos(1 << l, p);
    end
    return t;
  endfunction

  localparam logic [3:0][63:0][5:0] CG_DIAG = cg_diag_table();
  localparam jr_scan16_t SCAN_POS_DIAG = scan_pos_4x4(SCAN_DIAG);
  localparam jr_scan16_t SCAN_POS_HOR = scan_pos_4x4(SCAN_HOR);
  localparam jr_scan16_t SCAN_POS_VER = scan_pos_4x4(SCAN_VER);

  typedef struct packed {
    logic [PTR_W-1:0]  addr;
    logic [RING_W-1:0] data;
  } ring_wr_t;

  // Residual verdicts, taken by the first CG of each TB as jr_recon takes them
  logic tb_first_cg;
  logic keep_push;
  logic keep_pop;
  logic keep_head;
  logic keep_empty;
  logic keep_full;
  logic keep_now;
  logic keep_tb_r;
  logic keep_cg;

  assign tb_first_cg = i_cg_valid && i_cg_cmd.recon && (i_cg_cmd.blk == '0);
  assign keep_pop    = tb_first_cg && !keep_empty;
  assign keep_push   = i_keep_valid && !(tb_first_cg && keep_empty);
  assign keep_now    = keep_empty ? i_keep : keep_head;

  jr_fifo #(
      .DEPTH(KEEP_DEPTH),
      .WIDTH(1)
  ) u_keep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (keep_push),
      .i_data (i_keep),
      .o_full (keep_full),
      .i_pop  (keep_pop),
      .o_data (keep_head),
      .o_empty(keep_empty),
      .o_count()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_tb_r <= 1'b1;
    end else if (tb_first_cg) begin
      keep_tb_r <= keep_now;
    end
  end

  assign keep_cg = (i_cg_cmd.blk == '0) ? keep_now : keep_tb_r;

  // Stage 1: registered CG, levels of a refused TB cleared
  logic                           s1_valid_r;
  jr_blk_cmd_t                    s1_cmd_r;
  logic        [15:0][COEF_W-1:0] s1_lvl_r;
  logic                           s1_refused_r;
  logic                           s1_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_cg_valid && i_cg_cmd.recon && !i_rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cg_valid && i_cg_cmd.recon) begin
      s1_cmd_r     <= i_cg_cmd;
      s1_lvl_r     <= keep_cg ? i_cg_lvl : '0;
      s1_refused_r <= !keep_cg;
      s1_lost_r    <= !keep_cg && (i_cg_lvl != '0);
    end
  end

  // Stage 2: per-CG analysis, CG words and pointer bookkeeping
  logic            [         PTR_W-1:0] free_r;
  logic            [         PTR_W-1:0] ctu_base_r;
  logic                                 cu_open_r;
  logic            [         PTR_W-1:0] cu_addr_r;
  jr_rdo_cu_info_t                      cu_info_r;
  logic            [      TU_CNT_W-1:0] tu_in_cu_r;
  logic                                 acc_nz_r;
  logic            [               9:0] acc_key_r;
  logic            [               5:0] acc_cg_r;
  logic            [               3:0] acc_pos_r;
  logic            [RING_PAYLOAD_W-1:0] cg0_r;

  logic            [               1:0] s2_scan;
  logic            [               1:0] s2_log2m;
  logic            [               5:0] s2_last_blk;
  logic                                 s2_first;
  logic                                 s2_last;
  logic                                 s2_cu_start;
  logic            [         PTR_W-1:0] s2_tb_base;
  logic            [              15:0] s2_nz;
  logic            [              15:0] s2_nz_scan;
  jr_scan16_t                           s2_scan_pos;
  logic            [               3:0] s2_in_pos;
  logic            [               3:0] s2_in_raster;
  logic                                 s2_any;
  logic            [               9:0] s2_key;
  logic                                 s2_take;
  logic                                 s2_tu_nz;
  logic            [               9:0] s2_tu_key;
  logic            [               5:0] s2_tu_cg;
  logic            [               3:0] s2_tu_pos;
  logic            [               6:0] s2_num_cg;
  logic                                 s2_cu_last;
  logic            [      TU_CNT_W-1:0] s2_tu_index;
  logic            [      TU_CNT_W-1:0] s2_num_tu;
  logic                                 s2_cg_wr;
  ring_wr_t                             s2_cg_word;

  always_comb begin
    s2_log2m    = 2'(s1_cmd_r.log2_size - 3'd2);
    s2_num_cg   = 7'd1 << (2 * s2_log2m);
    s2_last_blk = 6'(s2_num_cg - 7'd1);
    s2_first    = (s1_cmd_r.blk == 6'd0);
    s2_last     = (s1_cmd_r.blk == s2_last_blk);
    s2_cu_start = s1_valid_r && !cu_open_r;
    s2_tb_base  = s2_cu_start ? free_r + 1'b1 : free_r;
    s2_scan     = scan_idx(s1_cmd_r.comp, s1_cmd_r.log2_size, s1_cmd_r.mode);
    case (s2_scan)
      2'(SCAN_HOR): s2_scan_pos = SCAN_POS_HOR;
      2'(SCAN_VER): s2_scan_pos = SCAN_POS_VER;
      default:      s2_scan_pos = SCAN_POS_DIAG;
    endcase

    // Last significant position inside the CG, in scan order
    s2_nz_scan = '0;
    for (int p = 0; p < 16; p++) begin
      s2_nz[p] = (s1_lvl_r[p] != '0);
      s2_nz_scan[s2_scan_pos[p]] = s2_nz[p];
    end
    s2_any = (s2_nz != '0);
    s2_in_pos = '0;
    for (int s = 0; s < 16; s++) begin
      if (s2_nz_scan[s]) s2_in_pos = 4'(s);
    end
    s2_in_raster = '0;
    for (int p = 0; p < 16; p++) begin
      if (s2_scan_pos[p] == s2_in_pos) s2_in_raster = 4'(p);
    end

    // CG scan position: horizontal and vertical scans only reach 2x2 CG grids
    if (s2_scan == 2'(SCAN_VER) && s2_log2m == 2'd1) begin
      s2_key[9:4] = {4'd0, s1_cmd_r.blk[0], s1_cmd_r.blk[1]};
    end else if (s2_scan == 2'(SCAN_HOR)) begin
      s2_key[9:4] = s1_cmd_r.blk;
    end else begin
      s2_key[9:4] = CG_DIAG[s2_log2m][s1_cmd_r.blk];
    end
    s2_key[3:0] = s2_in_pos;

    // Running last position of the TB
    s2_take = s2_any && (s2_first || !acc_nz_r || s2_key > acc_key_r);
    s2_tu_nz = s2_any || (!s2_first && acc_nz_r);
    s2_tu_key = s2_take ? s2_key : acc_key_r;
    s2_tu_cg = s2_take ? s1_cmd_r.blk : acc_cg_r;
    s2_tu_pos = s2_take ? s2_in_raster : acc_pos_r;

    s2_tu_index = s2_cu_start ? '0 : tu_in_cu_r;
    s2_num_tu = s2_cu_start ? i_cu_info.num_tu : cu_info_r.num_tu;
    s2_cu_last = s2_last && (s2_tu_index == s2_num_tu - 1'b1);

    // CG 0 waits for the TU header
    s2_cg_wr = s1_valid_r && !s2_first;
    s2_cg_word.addr = s2_tb_base + PTR_W'(s1_cmd_r.blk);
    s2_cg_word.data = {REC_CG, {(RING_KIND_LSB - RING_PAYLOAD_W) {1'b0}}, s1_lvl_r};
  end

  assign o_cu_info_pop  = s2_cu_start;
  assign o_cu_slot      = s2_cu_start;
  assign o_cu_slot_addr = free_r[RING_AW-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cu_open_r  <= 1'b0;
      tu_in_cu_r <= '0;
      acc_nz_r   <= 1'b0;
    end else if (i_ctu_open || i_rollback) begin
      cu_open_r  <= 1'b0;
      tu_in_cu_r <= '0;
      acc_nz_r   <= 1'b0;
    end else if (s1_valid_r) begin
      acc_nz_r <= s2_tu_nz;
      if (s2_last) begin
        cu_open_r  <= !s2_cu_last;
        tu_in_cu_r <= s2_cu_last ? '0 : s2_tu_index + 1'b1;
      end else begin
        cu_open_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '0;
      ctu_base_r <= '0;
    end else if (i_ctu_open) begin
      free_r     <= i_base_ptr + 1'b1;
      ctu_base_r <= i_base_ptr;
    end else if (i_rollback) begin
      free_r <= ctu_base_r + 1'b1;
    end else if (s1_valid_r) begin
      if (s2_last && s2_tu_nz) begin
        free_r <= s2_tb_base + PTR_W'(s2_num_cg);
      end else if (s2_cu_start) begin
        free_r <= s2_tb_base;
      end
    end
  end

  // Refused TBs that had levels, per CTU
  logic tb_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_lost_r    <= 1'b0;
      o_drop_count <= '0;
    end else if (i_ctu_open || i_rollback) begin
      tb_lost_r    <= 1'b0;
      o_drop_count <= '0;
    end else if (s1_valid_r) begin
      tb_lost_r <= !s2_last && (s1_lost_r || (!s2_first && tb_lost_r));
      if (s2_last && s1_refused_r && (s1_lost_r || (!s2_first && tb_lost_r)) &&
          o_drop_count != '1) begin
        o_drop_count <= o_drop_count + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_cu_start) begin
      cu_info_r <= i_cu_info;
      cu_addr_r <= free_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      acc_key_r <= s2_tu_key;
      acc_cg_r  <= s2_tu_cg;
      acc_pos_r <= s2_tu_pos;
      if (s2_first) begin
        cg0_r <= s1_lvl_r;
      end
    end
  end

  // Stage 3: TU end, header word and cbf flags
  logic                            s3_valid_r;
  logic                            s3_cbf_r;
  logic                            s3_cu_last_r;
  jr_rec_tu_t                      s3_hdr_r;
  logic       [         PTR_W-1:0] s3_base_r;
  logic       [RING_PAYLOAD_W-1:0] s3_cg0_r;
  logic       [               1:0] s3_index;
  logic       [               3:0] s3_cbf_luma;
  logic       [               3:0] s3_cbf_cb;
  logic       [               3:0] s3_cbf_cr;
  logic       [               3:0] cbf_luma_r;
  logic       [               3:0] cbf_cb_r;
  logic       [               3:0] cbf_cr_r;
  jr_rec_tu_t                      s2_hdr;

  always_comb begin
    s2_hdr.comp      = s1_cmd_r.comp;
    s2_hdr.log2_size = s1_cmd_r.log2_size;
    s2_hdr.x4        = s1_cmd_r.x4;
    s2_hdr.y4        = s1_cmd_r.y4;
    s2_hdr.ts        = s1_cmd_r.ts;
    s2_hdr.scan_idx  = s2_scan;
    s2_hdr.last_x    = 5'({(s2_tu_cg & ((6'd1 << s2_log2m) - 6'd1)), 2'b00}) + 5'(s2_tu_pos[1:0]);
    s2_hdr.last_y    = 5'({(s2_tu_cg >> s2_log2m), 2'b00}) + 5'(s2_tu_pos[3:2]);
    s2_hdr.num_cg    = s2_num_cg;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s1_valid_r && s2_last && !i_rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s2_last) begin
      s3_cbf_r     <= s2_tu_nz;
      s3_cu_last_r <= s2_cu_last;
      s3_hdr_r     <= s2_hdr;
      s3_base_r    <= s2_tb_base;
      s3_cg0_r     <= s2_first ? s1_lvl_r : cg0_r;
    end
  end

  // TB index inside the CU: quadrant for 64x64 and NxN luma, else 0
  always_comb begin
    s3_index = '0;
    if (cu_info_r.cu.log2_size_m3 == 2'd3) begin
      s3_index = (s3_hdr_r.comp == COMP_Y) ? {s3_hdr_r.y4[3], s3_hdr_r.x4[3]} :
          {s3_hdr_r.y4[2], s3_hdr_r.x4[2]};
    end else if (cu_info_r.cu.part_nxn && s3_hdr_r.comp == COMP_Y) begin
      s3_index = {s3_hdr_r.y4[0], s3_hdr_r.x4[0]};
    end
    s3_cbf_luma = cbf_luma_r;
    s3_cbf_cb   = cbf_cb_r;
    s3_cbf_cr   = cbf_cr_r;
    if (s3_hdr_r.comp == COMP_Y) s3_cbf_luma[s3_index] = s3_cbf_r;
    if (s3_hdr_r.comp == COMP_CB) s3_cbf_cb[s3_index] = s3_cbf_r;
    if (s3_hdr_r.comp == COMP_CR) s3_cbf_cr[s3_index] = s3_cbf_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cbf_luma_r <= '0;
      cbf_cb_r   <= '0;
      cbf_cr_r   <= '0;
    end else if (i_ctu_open || i_rollback) begin
      cbf_luma_r <= '0;
      cbf_cb_r   <= '0;
      cbf_cr_r   <= '0;
    end else if (s3_valid_r) begin
      cbf_luma_r <= s3_cu_last_r ? '0 : s3_cbf_luma;
      cbf_cb_r   <= s3_cu_last_r ? '0 : s3_cbf_cb;
      cbf_cr_r   <= s3_cu_last_r ? '0 : s3_cbf_cr;
    end
  end

  // Header word waits for a cycle without a CG word
  logic     hdr_pend_r;
  ring_wr_t hdr_word_r;
  logic     hdr_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_pend_r <= 1'b0;
    end else if (i_rollback) begin
      hdr_pend_r <= 1'b0;
    end else if (s3_valid_r && s3_cbf_r) begin
      hdr_pend_r <= 1'b1;
    end else if (hdr_wr) begin
      hdr_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && s3_cbf_r) begin
      hdr_word_r.addr <= s3_base_r;
      hdr_word_r.data <= {REC_TU, {HDR_PAD_W{1'b0}}, s3_hdr_r, s3_cg0_r};
    end
  end

  // Stage 4: CU end, QpY and the CU word
  logic                        s4_valid_r;
  jr_rdo_cu_info_t             s4_info_r;
  logic            [PTR_W-1:0] s4_addr_r;
  logic            [      3:0] s4_cbf_luma_r;
  logic            [      3:0] s4_cbf_cb_r;
  logic            [      3:0] s4_cbf_cr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r && s3_cu_last_r && !i_rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && s3_cu_last_r) begin
      s4_info_r     <= cu_info_r;
      s4_addr_r     <= cu_addr_r;
      s4_cbf_luma_r <= s3_cbf_luma;
      s4_cbf_cb_r   <= s3_cbf_cb;
      s4_cbf_cr_r   <= s3_cbf_cr;
    end
  end

  // QpY state: map of the CTU by 8x8, the previous CU and the open quantization group
  logic        [     7:0][7:0][QP_W-1:0] qpy_map_r;
  logic        [QP_W-1:0]                last_qpy_r;
  logic        [QP_W-1:0]                ctu_last_qpy_r;
  logic                                  slice_first_qg_r;
  logic        [QP_W-1:0]                qg_pred_r;
  logic                                  qg_coded_r;
  logic        [QP_W-1:0]                qg_qpy_r;

  logic        [QP_W-1:0]                s4_prev;
  logic        [QP_W-1:0]                s4_qp_a;
  logic        [QP_W-1:0]                s4_qp_b;
  logic        [QP_W-1:0]                s4_pred;
  logic                                  s4_any_cbf;
  logic                                  s4_coded;
  logic signed [     7:0]                s4_delta;
  logic        [QP_W-1:0]                s4_qpy;
  jr_rec_cu_t                            s4_cu;

  always_comb begin
    s4_prev = slice_first_qg_r ? i_slice_qp : last_qpy_r;
    s4_qp_a = (s4_info_r.qg_x8 != 3'd0) ? qpy_map_r[s4_info_r.qg_y8][s4_info_r.qg_x8-3'd1] : s4_prev;
    s4_qp_b = (s4_info_r.qg_y8 != 3'd0) ? qpy_map_r[s4_info_r.qg_y8-3'd1][s4_info_r.qg_x8] : s4_prev;
    s4_pred = s4_info_r.qg_start ? QP_W'(({1'b0, s4_qp_a} + {1'b0, s4_qp_b} + 7'd1) >> 1) : qg_pred_r;
    s4_any_cbf = (s4_cbf_luma_r != '0) || (s4_cbf_cb_r != '0) || (s4_cbf_cr_r != '0);

    // Delta that brings qPY_PRED to the intended QP, wrapped into its legal range
    s4_delta = 8'(s4_info_r.qg_qp) - 8'(s4_pred);
    if (s4_delta > 8'(QP_DELTA_MAX)) begin
      s4_delta = s4_delta - 8'(QP_WRAP);
    end else if (s4_delta < 8'(QP_DELTA_MIN)) begin
      s4_delta = s4_delta + 8'(QP_WRAP);
    end

    s4_coded = s4_any_cbf && (s4_info_r.qg_start || !qg_coded_r);
    if (s4_coded) begin
      s4_qpy = s4_info_r.qg_qp;
    end else if (!s4_info_r.qg_start && qg_coded_r) begin
      s4_qpy = qg_qpy_r;
    end else begin
      s4_qpy = s4_pred;
    end

    s4_cu                = s4_info_r.cu;
    s4_cu.cbf_luma       = s4_cbf_luma_r;
    s4_cu.cbf_cb         = s4_cbf_cb_r;
    s4_cu.cbf_cr         = s4_cbf_cr_r;
    s4_cu.qp_delta_coded = s4_coded;
    s4_cu.qp_delta       = s4_coded ? 7'(s4_delta) : '0;
    s4_cu.qpy            = s4_qpy;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_first_qg_r <= 1'b0;
      qg_coded_r       <= 1'b0;
      last_qpy_r       <= '0;
      ctu_last_qpy_r   <= '0;
    end else if (i_ctu_open) begin
      slice_first_qg_r <= i_first_in_slice;
      qg_coded_r       <= 1'b0;
      ctu_last_qpy_r   <= last_qpy_r;
    end else if (i_rollback) begin
      slice_first_qg_r <= i_first_in_slice;
      qg_coded_r       <= 1'b0;
      last_qpy_r       <= ctu_last_qpy_r;
    end else if (s4_valid_r) begin
      slice_first_qg_r <= 1'b0;
      qg_coded_r       <= s4_coded || (!s4_info_r.qg_start && qg_coded_r);
      last_qpy_r       <= s4_qpy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r && s4_info_r.qg_start) begin
      qg_pred_r <= s4_pred;
    end
    if (s4_valid_r && s4_coded) begin
      qg_qpy_r <= s4_qpy;
    end
  end

  // QpY map over the CU area
  logic [3:0] s4_size8;

  assign s4_size8 = 4'd1 << s4_info_r.cu.log2_size_m3;

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          if (x >= int'(s4_info_r.cu.x8) && x < int'(s4_info_r.cu.x8) + int'(s4_size8) &&
              y >= int'(s4_info_r.cu.y8) && y < int'(s4_info_r.cu.y8) + int'(s4_size8)) begin
            qpy_map_r[y][x] <= s4_qpy;
          end
        end
      end
    end
  end

  // Coder cycles of the CTU's CUs and TBs
  logic count_idle;

  jr_rdo_count #(
      .CYCLES_W(CYCLES_W)
  ) u_count (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sdh_en      (i_sdh_en),
      .i_ts_en       (i_ts_en),
      .i_ctu_open    (i_ctu_open),
      .i_rollback    (i_rollback),
      .i_cg_valid    (s1_valid_r),
      .i_cg_lvl      (s1_lvl_r),
      .i_cg_scan     (s2_scan),
      .i_cg_index    (s2_key[9:4]),
      .i_cg_first    (s2_first),
      .i_cg_last     (s2_last),
      .i_cg_log2_size(s1_cmd_r.log2_size),
      .i_tb_cbf      (s2_tu_nz),
      .i_tb_last_cg  (s2_tu_key[9:4]),
      .i_tb_last_pos (s2_tu_key[3:0]),
      .i_tb_last_x   (s2_hdr.last_x),
      .i_tb_last_y   (s2_hdr.last_y),
      .i_cu_valid    (s4_valid_r),
      .i_cu          (s4_cu),
      .o_cycles      (o_cycles),
      .o_idle        (count_idle)
  );

  // CU to jr_recon
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cu_valid <= 1'b0;
    end else begin
      o_cu_valid <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      o_cu <= s4_cu;
    end
  end

  // CU and CTU words wait in a small queue behind CG and header words
  logic                 word_push;
  ring_wr_t             word_in;
  logic                 word_pop;
  ring_wr_t             word_out;
  logic                 word_empty;
  logic                 word_full;
  logic                 close_pend_r;

  logic     [PTR_W-1:0] ctu_words;

  assign ctu_words = free_r - ctu_base_r;

  always_comb begin
    word_push = s4_valid_r || i_ctu_close;
    if (s4_valid_r) begin
      word_in.addr = s4_addr_r;
      word_in.data = {REC_CU, {CU_PAD_W{1'b0}}, s4_cu};
    end else begin
      word_in.addr = ctu_base_r;
      word_in.data = {REC_CTU, {CTU_PAD_W{1'b0}}, i_ctu_rec};
      word_in.data[11:0] = 12'(ctu_words);
    end
  end

  jr_fifo #(
      .DEPTH(4),
      .WIDTH($bits(ring_wr_t))
  ) u_word_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (word_push),
      .i_data (word_in),
      .o_full (word_full),
      .i_pop  (word_pop),
      .o_data (word_out),
      .o_empty(word_empty),
      .o_count()
  );

  // Ring port: CG words first, then headers, then CU and CTU words
  always_comb begin
    hdr_wr   = hdr_pend_r && !s2_cg_wr;
    word_pop = !word_empty && !s2_cg_wr && !hdr_pend_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ring_wr_en <= 1'b0;
    end else begin
      o_ring_wr_en <= s2_cg_wr || hdr_pend_r || !word_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_cg_wr) begin
      o_ring_wr_addr <= s2_cg_word.addr[RING_AW-1:0];
      o_ring_wr_data <= s2_cg_word.data;
    end else if (hdr_pend_r) begin
      o_ring_wr_addr <= hdr_word_r.addr[RING_AW-1:0];
      o_ring_wr_data <= hdr_word_r.data;
    end else if (!word_empty) begin
      o_ring_wr_addr <= word_out.addr[RING_AW-1:0];
      o_ring_wr_data <= word_out.data;
    end
  end

  // Close: the CTU word goes last, then the end pointer is published
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_pend_r <= 1'b0;
      o_closed     <= 1'b0;
    end else begin
      o_closed <= close_pend_r && word_empty && !hdr_pend_r;
      if (i_ctu_close) begin
        close_pend_r <= 1'b1;
      end else if (word_empty && !hdr_pend_r) begin
        close_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ctu_close) begin
      o_end_ptr <= free_r;
    end
  end

  assign o_idle = !s1_valid_r && !s3_valid_r && !s4_valid_r && !cu_open_r && !hdr_pend_r &&
      word_empty && !o_cu_valid && count_idle;

`ifndef SYNTHESIS
  a_keep_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_keep_valid |-> !keep_full)
  else $error("jr_rdo_rec: verdict queue overflow");
  a_keep_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tb_first_cg |-> !keep_empty || i_keep_valid)
  else $error("jr_rdo_rec: TB levels before the walker's verdict");
  a_cu_info_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_cu_start |-> i_cu_info_valid)
  else $error("jr_rdo_rec: CG of a CU the walker has not announced");
  a_cu_starts_at_blk0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_cu_start |-> s2_first)
  else $error("jr_rdo_rec: CU starts in the middle of a TB");
  a_hdr_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s3_valid_r && s3_cbf_r) |-> !hdr_pend_r || hdr_wr)
  else $error("jr_rdo_rec: TU header overrun");
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_push |-> !word_full)
  else $error("jr_rdo_rec: CU word queue overflow");
  a_close_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctu_close |-> (!s1_valid_r && !s4_valid_r && !cu_open_r))
  else $error("jr_rdo_rec: CTU closed with CGs outstanding");
  a_ctu_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctu_close |-> ((free_r - ctu_base_r) <= PTR_W'(CTU_MAX_WORDS)))
  else $error("jr_rdo_rec: CTU exceeds its ring words");
`endif
endmodule
