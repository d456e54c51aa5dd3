// Scan tables, CU items and bin-string helpers shared by the record walker and the residual binarizer
package jr_cabac_bin_pkg;
  import jr_cabac_pkg::*;

  // Bypass strings are kept left aligned, first bin on top
  localparam int BS_W = 40;
  localparam int BS_LEN_W = 6;

  // Items of a CU and of one of its TUs, in coding order
  typedef enum logic [4:0] {
    I_SPLIT0 = 5'd0,
    I_SPLIT3 = 5'd3,
    I_PART = 5'd4,
    I_PREV0 = 5'd5,
    I_PREV3 = 5'd8,
    I_CHROMA = 5'd9,
    I_ROOT_CB = 5'd10,
    I_ROOT_CR = 5'd11,
    I_TU_CB = 5'd12,
    I_TU_CR = 5'd13,
    I_TU_LUMA = 5'd14,
    I_QP = 5'd15,
    I_RES_Y = 5'd16,
    I_RES_CB = 5'd17,
    I_RES_CR = 5'd18
  } item_e;

  // Nineteen items, held in 32 bits so that any 5-bit item index stays inside
  localparam int ITEMS = 32;
  localparam logic [ITEMS-1:0] TU_ITEMS = ITEMS'('h7f000);

  // Depth of the CU covering an 8x8 cell, from the split flags of its CTU
  function automatic logic [1:0] cell_depth(input logic [20:0] split, input logic [2:1] x8,
                                            input logic [2:1] y8);
    logic [1:0] quad;
    logic [3:0] node;
    quad = {y8[2], x8[2]};
    node = {quad, y8[1], x8[1]};
    if (!split[0]) begin
      return 2'd0;
    end else if (!split[5'd1+5'(quad)]) begin
      return 2'd1;
    end else if (!split[5'd5+5'(node)]) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Index of the highest set bit
  function automatic logic [BS_LEN_W-1:0] top_bit(input logic [BS_W-1:0] value);
    logic [BS_LEN_W-1:0] index;
    index = '0;
    for (int b = 0; b < BS_W; b++) begin
      if (value[b]) index = BS_LEN_W'(b);
    end
    return index;
  endfunction

  // Up to four bins at the top of a left-aligned string, from its top four bits
  function automatic logic [BYPASS_CNT_W-1:0] chunk_count(input logic [BS_LEN_W-1:0] len);
    return (len >= BS_LEN_W'(BYPASS_MAX)) ? BYPASS_CNT_W'(BYPASS_MAX) : BYPASS_CNT_W'(len);
  endfunction

  function automatic logic [BYPASS_MAX-1:0] chunk_bits(input logic [BYPASS_MAX-1:0] top,
                                                       input logic [BYPASS_CNT_W-1:0] count);
    return top >> (BYPASS_MAX - int'(count));
  endfunction

  // Up-right diagonal scan of a square of the given size, entries {y, x}
  function automatic logic [63:0][5:0] diag_table(input int size);
    logic [63:0][5:0] table_out;
    int i;
    int x;
    int y;
    table_out = '0;
    i = 0;
    x = 0;
    y = 0;
    while (i < size * size) begin
      while (y >= 0) begin
        if (x < size && y < size) begin
          table_out[i] = {3'(y), 3'(x)};
          i++;
        end
        y--;
        x++;
      end
      y = x;
      x = 0;
    end
    return table_out;
  endfunction

  localparam logic [63:0][5:0] DIAG2 = diag_table(2);
  localparam logic [63:0][5:0] DIAG4 = diag_table(4);
  localparam logic [63:0][5:0] DIAG8 = diag_table(8);

  // ctxIdxMap of H.265 clause 9.3.4.2.5
  localparam logic [15:0][3:0] SIG_MAP_4X4 = {
    4'd0, 4'd8, 4'd7, 4'd7, 4'd8, 4'd8, 4'd6, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd5, 4'd4, 4'd1, 4'd0
  };

  // Position {y, x} inside a CG of scan position n
  function automatic logic [3:0] coef_pos(input logic [1:0] scan, input logic [3:0] n);
    case (scan)
      2'd1: return n;
      2'd2: return {n[1:0], n[3:2]};
      default: return {DIAG4[n][4:3], DIAG4[n][1:0]};
    endcase
  endfunction

  // CG position {yS, xS} of CG scan index i, CG square of 1 << cg_log2
  function automatic logic [5:0] cg_pos(input logic [1:0] scan, input logic [1:0] cg_log2,
                                        input logic [5:0] i);
    case (cg_log2)
      2'd0: return '0;
      2'd1: begin
        case (scan)
          2'd1: return {2'b00, i[1], 2'b00, i[0]};
          2'd2: return {2'b00, i[0], 2'b00, i[1]};
          default: return DIAG2[i];
        endcase
      end
      2'd2: return DIAG4[i];
      default: return DIAG8[i];
    endcase
  endfunction

  // last_sig_coeff prefix of a position
  function automatic logic [3:0] last_group(input logic [4:0] pos);
    if (pos < 5'd4) return 4'(pos);
    else if (pos < 5'd6) return 4'd4;
    else if (pos < 5'd8) return 4'd5;
    else if (pos < 5'd12) return 4'd6;
    else if (pos < 5'd16) return 4'd7;
    else if (pos < 5'd24) return 4'd8;
    return 4'd9;
  endfunction

  function automatic logic [4:0] group_min(input logic [3:0] prefix);
    if (prefix < 4'd4) return 5'(prefix);
    return (5'd2 + 5'(prefix[0])) << (prefix[3:1] - 3'd1);
  endfunction

  function automatic logic [3:0] top16(input logic [15:0] value);
    logic [3:0] index;
    index = '0;
    for (int b = 0; b < 16; b++) begin
      if (value[b]) index = 4'(b);
    end
    return index;
  endfunction

  function automatic logic [3:0] low16(input logic [15:0] value);
    logic [3:0] index;
    index = '0;
    for (int b = 15; b >= 0; b--) begin
      if (value[b]) index = 4'(b);
    end
    return index;
  endfunction

endpackage
