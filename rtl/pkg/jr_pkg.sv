// Jarosite-VENC shared types and constants
package jr_pkg;

  // CTU geometry
  localparam int CTB_LOG2 = 6;
  localparam int CTB_SIZE = 64;
  localparam int MIN_CB_LOG2 = 3;
  localparam int BLK4_PER_CTU = 256;
  localparam int PU_PER_CTU = 341;
  localparam int PU_IDX_W = 9;

  // Picture limits
  localparam int PIC_DIM_W = 13;
  localparam int CTU_COORD_W = 6;
  localparam int CTU_ADDR_W = 12;
  localparam int FRAME_TAG_W = 2;

  // Quantization groups are at least 16x16, so a CTU has at most 16
  localparam int QG_PER_CTU = 16;
  localparam int QP_W = 6;

  // Intra modes
  localparam int MODE_W = 6;
  localparam int MODE_PLANAR = 0;
  localparam int MODE_DC = 1;
  localparam int MODE_HOR = 10;
  localparam int MODE_VER = 26;
  localparam int MODE_DIAG = 34;

  // AXI4 master
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam logic [AXI_ID_W-1:0] AXI_ID_FETCH = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_RECON = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_STREAM = 4'd2;
  localparam logic [2:0] AXI_SIZE_16B = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // APB4 slave
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Source store word: an 8x4 tile of one plane
  localparam int SRC_TILE_W = 8;
  localparam int SRC_TILE_H = 4;
  localparam int SRC_TILE_SAMPLES = 32;
  localparam int SRC_WORDS = 192;
  localparam int SRC_ADDR_W = 8;
  localparam int SRC_SLOTS = 4;
  localparam int SRC_SLOT_W = 2;
  localparam logic [SRC_ADDR_W-1:0] SRC_BASE_CB = 8'd128;
  localparam logic [SRC_ADDR_W-1:0] SRC_BASE_CR = 8'd160;

  // Recon CTU buffer word: one 4x4 block
  localparam int REC_WORDS = 384;
  localparam int REC_ADDR_W = 9;
  localparam logic [REC_ADDR_W-1:0] REC_BASE_CB = 9'd256;
  localparam logic [REC_ADDR_W-1:0] REC_BASE_CR = 9'd320;

  // Coefficient ring
  localparam int RING_DEPTH = 1024;
  localparam int RING_AW = 10;
  localparam int RING_W = 296;
  localparam int RING_PAYLOAD_W = 256;
  localparam int RING_KIND_LSB = 294;
  localparam int RING_TU_LSB = 256;
  localparam int COEF_W = 16;

  // CABAC context states
  localparam int CTX_STATE_W = 7;

  // Unit indices for clock enables and status
  typedef enum logic [3:0] {
    UNIT_REGS  = 4'd0,
    UNIT_FETCH = 4'd1,
    UNIT_RMD   = 4'd2,
    UNIT_RC    = 4'd3,
    UNIT_PRED  = 4'd4,
    UNIT_XFM   = 4'd5,
    UNIT_RECON = 4'd6,
    UNIT_RDO   = 4'd7,
    UNIT_LF    = 4'd8,
    UNIT_CABAC = 4'd9,
    UNIT_NAL   = 4'd10
  } jr_unit_e;
  localparam int NUM_UNITS = 11;

  typedef enum logic [1:0] {
    COMP_Y  = 2'd0,
    COMP_CB = 2'd1,
    COMP_CR = 2'd2
  } jr_comp_e;

  // Context index map, shared by the coder and the rate estimator.
  // Offsets follow the order of H.265 table 9-4, intra elements only.
  localparam int CTX_SAO_MERGE = 0;
  localparam int CTX_SAO_TYPE = 1;
  localparam int CTX_SPLIT_CU = 2;
  localparam int CTX_PART_MODE = 5;
  localparam int CTX_PREV_INTRA = 6;
  localparam int CTX_CHROMA_MODE = 7;
  localparam int CTX_CBF_LUMA = 8;
  localparam int CTX_CBF_CHROMA = 10;
  localparam int CTX_QP_DELTA = 14;
  localparam int CTX_TS_FLAG = 16;
  localparam int CTX_LAST_X = 18;
  localparam int CTX_LAST_Y = 36;
  localparam int CTX_CSBF = 54;
  localparam int CTX_SIG = 58;
  localparam int CTX_GT1 = 100;
  localparam int CTX_GT2 = 124;
  localparam int NUM_CTX = 130;

  typedef logic [NUM_CTX-1:0][CTX_STATE_W-1:0] jr_ctx_set_t;

  // Per-frame parameters, latched from the shadow set at frame start
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] tag;
    logic                   fmt_p010;
    logic [PIC_DIM_W-1:0]   pic_w;
    logic [PIC_DIM_W-1:0]   pic_h;
    logic [AXI_ADDR_W-1:0]  src_luma_base;
    logic [AXI_ADDR_W-1:0]  src_chroma_base;
    logic [15:0]            src_stride;
    logic [AXI_ADDR_W-1:0]  rec_luma_base;
    logic [AXI_ADDR_W-1:0]  rec_chroma_base;
    logic [15:0]            rec_stride;
    logic                   rec_en;
    logic [QP_W-1:0]        qp;
    logic [1:0]             qg_depth;
    logic                   rc_en;
    logic [31:0]            target_bits;
    logic [31:0]            cap_bits;
    logic [6:0]             two_pass_ctus;
    logic                   first_pass;
    logic [CTU_ADDR_W-1:0]  slice_ctus;
    logic [15:0]            slice_bytes;
    logic                   deblock_dis;
    logic signed [3:0]      beta_offset_div2;
    logic signed [3:0]      tc_offset_div2;
    logic                   sao_luma;
    logic                   sao_chroma;
    logic signed [4:0]      cb_qp_offset;
    logic signed [4:0]      cr_qp_offset;
    logic                   sdh_en;
    logic                   ts_en;
    logic                   rough_only;
    logic [8:0]             quant_offset;
    logic [15:0]            work_budget;
    logic [15:0]            coder_budget;
    logic [NUM_UNITS-1:0]   unit_en;
  } jr_cfg_t;

  // CTU descriptor, handed from stage to stage
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] tag;
    logic [CTU_ADDR_W-1:0]  addr;
    logic [CTU_COORD_W-1:0] x;
    logic [CTU_COORD_W-1:0] y;
    logic [CTU_ADDR_W-1:0]  slice_addr;
    logic                   first_in_slice;
    logic                   last_in_slice;
    logic                   last_in_frame;
    logic                   pass1;
    logic [SRC_SLOT_W-1:0]  src_slot;
    logic                   cand_slot;
    logic                   recon_slot;
    logic                   minimal;
  } jr_ctu_desc_t;

  // Rate-control result for one CTU, handed to stage 2 with its descriptor
  typedef struct packed {
    logic [QP_W-1:0]                    ctu_qp;
    logic [QG_PER_CTU-1:0][QP_W-1:0]    qg_qp;
    logic [31:0]                        allowance;
    logic                               minimal;
  } jr_qp_set_t;

  // Coder feedback after each CTU
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] tag;
    logic [CTU_ADDR_W-1:0]  addr;
    logic [31:0]            bits;
    logic [23:0]            bin_count;
    logic [15:0]            cycles;
  } jr_fb_t;

  // Stage-2 datapath command, one per 4x4 block
  typedef struct packed {
    logic              recon;
    logic [1:0]        comp;
    logic [2:0]        log2_size;
    logic [3:0]        x4;
    logic [3:0]        y4;
    logic [5:0]        blk;
    logic [MODE_W-1:0] mode;
    logic [QP_W-1:0]   qp;
    logic              ts;
    logic [4:0]        tag;
  } jr_blk_cmd_t;

  // Stage-2 datapath lanes, split by TB size
  localparam int S2_LANES = 2;
  localparam int LANE_SMALL = 0;
  localparam int LANE_LARGE = 1;

  typedef logic [$clog2(S2_LANES)-1:0] jr_lane_t;

  function automatic jr_lane_t tb_lane(input logic [2:0] log2_size);
    return (log2_size >= 3'd4) ? jr_lane_t'(LANE_LARGE) : jr_lane_t'(LANE_SMALL);
  endfunction

  function automatic int lane_min_log2(input int lane);
    return (lane == LANE_LARGE) ? 4 : 2;
  endfunction

  function automatic int lane_max_log2(input int lane);
    return (lane == LANE_LARGE) ? 5 : 3;
  endfunction

  // Blocks of the largest TB of a lane
  function automatic int lane_max_blocks(input int lane);
    return 1 << (2 * (lane_max_log2(lane) - 2));
  endfunction

  // Last block of a TB
  function automatic logic tb_last_blk(input logic [2:0] log2_size, input logic [5:0] blk);
    return blk == 6'((7'd1 << (2 * (log2_size - 3'd2))) - 7'd1);
  endfunction

  // Coefficient ring words. A word is {kind, TU header, payload}. A CTU is
  // one REC_CTU word, then per CU in decoding order a REC_CU word followed by
  // its coded TBs in coding order: luma TB t, then Cb and Cr TB t (for NxN
  // the chroma TBs follow luma TB 3). A TB with cbf 0 has no words. A coded
  // TB is (N/4)^2 words, one per CG in raster CG order. The first carries
  // kind REC_TU and the TU header, the rest REC_CG. Payload element r*4+c of
  // a CG word is the level at row r, column c of the CG.
  typedef enum logic [1:0] {
    REC_CG  = 2'd0,
    REC_CTU = 2'd1,
    REC_CU  = 2'd2,
    REC_TU  = 2'd3
  } jr_rec_kind_e;

  typedef struct packed {
    logic [FRAME_TAG_W-1:0] tag;
    logic [CTU_ADDR_W-1:0]  addr;
    logic [CTU_COORD_W-1:0] x;
    logic [CTU_COORD_W-1:0] y;
    logic [CTU_ADDR_W-1:0]  slice_addr;
    logic                   first_in_slice;
    logic                   last_in_slice;
    logic                   last_in_frame;
    logic                   pass1;
    logic                   minimal;
    logic [20:0]            split;
    logic [QP_W-1:0]        ctu_qp;
    logic [15:0]            cycles;
    logic [31:0]            bound;
    logic [11:0]            words;
  } jr_rec_ctu_t;

  typedef struct packed {
    logic [2:0]             x8;
    logic [2:0]             y8;
    logic [1:0]             log2_size_m3;
    logic                   part_nxn;
    logic [3:0]             prev_intra_luma_pred_flag;
    logic [3:0][1:0]        mpm_idx;
    logic [3:0][4:0]        rem_mode;
    logic [3:0][MODE_W-1:0] luma_mode;
    logic [2:0]             chroma_pred_mode;
    logic [MODE_W-1:0]      chroma_mode;
    logic [3:0]             cbf_luma;
    logic [3:0]             cbf_cb;
    logic [3:0]             cbf_cr;
    logic                   qp_delta_coded;
    logic signed [6:0]      qp_delta;
    logic [QP_W-1:0]        qpy;
  } jr_rec_cu_t;

  typedef struct packed {
    logic [1:0] comp;
    logic [2:0] log2_size;
    logic [3:0] x4;
    logic [3:0] y4;
    logic       ts;
    logic [1:0] scan_idx;
    logic [4:0] last_x;
    logic [4:0] last_y;
    logic [6:0] num_cg;
  } jr_rec_tu_t;

  // SAO parameters of one CTU, as coded
  typedef struct packed {
    logic                       merge_left;
    logic                       merge_up;
    logic [1:0]                 type_luma;
    logic [1:0]                 type_chroma;
    logic [1:0]                 eo_luma;
    logic [1:0]                 eo_chroma;
    logic [2:0][4:0]            band_pos;
    logic [2:0][3:0][5:0]       offset;
  } jr_sao_t;

  // Token from the coder to the NAL packer
  typedef enum logic [1:0] {
    TOK_BYTE      = 2'd0,
    TOK_SEG_START = 2'd1,
    TOK_SEG_END   = 2'd2,
    TOK_FRAME_END = 2'd3
  } jr_tok_kind_e;

  typedef struct packed {
    logic [1:0]            kind;
    logic [7:0]            data;
    logic                  dependent;
    logic [CTU_ADDR_W-1:0] addr;
  } jr_tok_t;

  // Internal AXI4 write channels between the writers and the arbiter
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } jr_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } jr_w_t;

  // Per-frame result entry
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] tag;
    logic [31:0]            bytes;
    logic [31:0]            qp_sum;
    logic [CTU_ADDR_W:0]    ctus;
    logic                   err_read;
    logic                   err_write;
    logic                   aborted;
    logic                   oversize_seg;
    logic [31:0]            abort_offset;
  } jr_result_t;

endpackage
