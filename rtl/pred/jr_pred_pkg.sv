// Stage-2 prediction and reconstruction constants
package jr_pred_pkg;

  // Command in to o_blk_valid out, and for a 4x4 TU that follows a cycle
  // without a command
  localparam int PRED_LAT = 9;
  localparam int PRED_LAT_SHORT = 8;

  // Neighbour read request to data, jr_pred to jr_recon and back
  localparam int NB_LAT = 2;

  // Residual block in from jr_itx to o_blk_done_valid out, for a block off
  // the direct 4x4 path. A direct block is reported a cycle after its levels.
  localparam int RECON_LAT = 1;

  // Residual block in to o_tu_done_valid, for the TU's last block
  localparam int RECON_SSE_LAT = 4;

  // Top-line cache ready this many cycles after i_ctu_start
  localparam int TOP_LINE_LOAD_CYCLES = 3;

  // Reference geometry: 64 samples per side at most, 16 four-sample units
  localparam int REF_SIDE = 64;
  localparam int REF_UNITS = 16;
  localparam int REF_ALL_UNITS = 2 * REF_UNITS + 1;
  localparam int UNIT_IDX_W = 6;

  // Projected part of the main reference for negative angles
  localparam int PROJ_LEN = 32;

  // Edge stores: 15 luma and 7 chroma boundary lines of one CTU, 16 banks
  localparam int NB_BANKS = 16;
  localparam int NB_WORDS = 22;
  localparam int NB_CHROMA_WORD = 15;
  localparam int NB_ADDR_W = 5;

  // Pending CTU edges and top-line words: 64 luma, 32 Cb, 32 Cr samples
  localparam int EDGE_SAMPLES = 128;

  // Same-depth references: luma edge stores of the 4x4, 8x8, 16x16 and 32x32 levels,
  // and the candidates of one PU (up to RDO_CAND 4 and the added MPM) whose edges are held
  // until its best is known
  localparam int SD_LEVELS = 4;
  localparam int SD_SLOTS = 5;

  // PUs whose candidate edges can be held at once; tag context 3 captures nothing
  localparam int SD_CONTEXTS = 3;

  // Best candidate of a decided PU, from jr_rdo to jr_recon
  typedef struct packed {
    logic [2:0] log2_size;
    logic [3:0] x4;
    logic [3:0] y4;
    logic [2:0] slot;
    logic [1:0] ctx;
  } jr_sd_best_t;

  function automatic logic signed [6:0] intra_angle(input logic [5:0] mode);
    logic signed [6:0] angle;
    case (mode)
      6'd2, 6'd34: angle = 7'sd32;
      6'd3, 6'd33: angle = 7'sd26;
      6'd4, 6'd32: angle = 7'sd21;
      6'd5, 6'd31: angle = 7'sd17;
      6'd6, 6'd30: angle = 7'sd13;
      6'd7, 6'd29: angle = 7'sd9;
      6'd8, 6'd28: angle = 7'sd5;
      6'd9, 6'd27: angle = 7'sd2;
      6'd11, 6'd25: angle = -7'sd2;
      6'd12, 6'd24: angle = -7'sd5;
      6'd13, 6'd23: angle = -7'sd9;
      6'd14, 6'd22: angle = -7'sd13;
      6'd15, 6'd21: angle = -7'sd17;
      6'd16, 6'd20: angle = -7'sd21;
      6'd17, 6'd19: angle = -7'sd26;
      6'd18: angle = -7'sd32;
      default: angle = 7'sd0;
    endcase
    return angle;
  endfunction

  function automatic logic signed [13:0] intra_inv_angle(input logic [5:0] mode);
    logic signed [13:0] inv;
    case (mode)
      6'd11, 6'd25: inv = -14'sd4096;
      6'd12, 6'd24: inv = -14'sd1638;
      6'd13, 6'd23: inv = -14'sd910;
      6'd14, 6'd22: inv = -14'sd630;
      6'd15, 6'd21: inv = -14'sd482;
      6'd16, 6'd20: inv = -14'sd390;
      6'd17, 6'd19: inv = -14'sd315;
      6'd18: inv = -14'sd256;
      default: inv = 14'sd0;
    endcase
    return inv;
  endfunction

  // Side index of projected entry -k (k = 1..32), clamped to the side length
  function automatic logic [5:0] proj_side_index(input logic [5:0] mode, input int k);
    int idx;
    idx = ((-k * int'(intra_inv_angle(mode)) + 128) >>> 8) - 1;
    if (idx < 0) idx = 0;
    if (idx > REF_SIDE - 1) idx = REF_SIDE - 1;
    return 6'(idx);
  endfunction

  // Edge store word of a block row or column index
  function automatic logic [NB_ADDR_W-1:0] nb_word(input logic [1:0] comp, input logic [3:0] index);
    return (comp == 2'd0) ? NB_ADDR_W'(index) : NB_ADDR_W'(NB_CHROMA_WORD + int'(index));
  endfunction

endpackage
