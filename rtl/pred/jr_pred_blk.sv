// Block engine: predicts one 4x4 block per cycle from the TU context.
// Stage 6 picks the reference windows of the block, stage 7 forms the angular
// and planar products, stage 8 rounds and applies the DC, horizontal and
// vertical edge filters.
module jr_pred_blk
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic        [ 8:6]                i_valid,
    input jr_blk_cmd_t                       i_cmd6,
    input jr_blk_cmd_t                       i_cmd8,
    input logic        [15:0][BIT_DEPTH-1:0] i_src8,

    input logic [ REF_SIDE-1:0][BIT_DEPTH-1:0] i_ctx_top,
    input logic [ REF_SIDE-1:0][BIT_DEPTH-1:0] i_ctx_left,
    input logic [BIT_DEPTH-1:0]                i_ctx_corner,
    input logic [ PROJ_LEN-1:0][BIT_DEPTH-1:0] i_ctx_proj,
    input logic [BIT_DEPTH-1:0]                i_ctx_dc,
    input logic                                i_ctx_bd10,

    output logic                              o_valid,
    output jr_blk_cmd_t                       o_cmd,
    output logic        [15:0][BIT_DEPTH-1:0] o_pred,
    output logic        [15:0][BIT_DEPTH-1:0] o_src
);

  localparam int ACC_W = BIT_DEPTH + 8;
  localparam int PLANAR_W = BIT_DEPTH + 8;

  typedef logic [BIT_DEPTH-1:0] sample_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PLANAR_W-1:0] planar_t;

  // Shared fields of a block, carried from stage 6 to stage 8
  typedef struct packed {
    logic [MODE_W-1:0] mode;
    logic [2:0]        log2_size;
    logic              luma;
    logic              bd10;
    logic              top_row;
    logic              left_col;
    logic [4:0]        r0;
    logic [4:0]        c0;
  } blk_info_t;

  blk_info_t info6;
  blk_info_t info7_r;
  blk_info_t info8_r;

  logic [3:0][4:0][BIT_DEPTH-1:0] win6;
  logic [3:0][4:0] frac6;
  logic [3:0][BIT_DEPTH-1:0] left6;
  logic [3:0][BIT_DEPTH-1:0] top6;
  logic [5:0] size_index6;

  logic [3:0][4:0][BIT_DEPTH-1:0] win7_r;
  logic [3:0][4:0] frac7_r;
  logic [3:0][BIT_DEPTH-1:0] left7_r;
  logic [3:0][BIT_DEPTH-1:0] top7_r;
  logic [BIT_DEPTH-1:0] top_right7_r;
  logic [BIT_DEPTH-1:0] bottom_left7_r;
  logic [BIT_DEPTH-1:0] corner7_r;
  logic [BIT_DEPTH-1:0] left_first7_r;
  logic [BIT_DEPTH-1:0] top_first7_r;
  logic [BIT_DEPTH-1:0] dc7_r;

  acc_t [15:0] angular7;
  planar_t [15:0] planar7;

  acc_t [15:0] angular8_r;
  planar_t [15:0] planar8_r;
  logic [3:0][BIT_DEPTH-1:0] left8_r;
  logic [3:0][BIT_DEPTH-1:0] top8_r;
  logic [BIT_DEPTH-1:0] corner8_r;
  logic [BIT_DEPTH-1:0] left_first8_r;
  logic [BIT_DEPTH-1:0] top_first8_r;
  logic [BIT_DEPTH-1:0] dc8_r;

  logic [15:0][BIT_DEPTH-1:0] pred8;

  // Stage 6: block position and reference windows
  always_comb begin
    logic [2:0] width_log;
    logic [5:0] col_mask;
    logic [4:0] br;
    logic [4:0] bc;
    logic vertical;
    logic signed [6:0] angle;
    logic signed [12:0] pos;
    logic [5:0] along;
    logic signed [7:0] start;
    logic signed [7:0] k;
    logic [5:0] main_index;
    logic [4:0] proj_index;

    width_log = i_cmd6.log2_size - 3'd2;
    size_index6 = 6'd1 << i_cmd6.log2_size;
    col_mask = 6'((1 << width_log) - 1);
    bc = 5'(i_cmd6.blk & col_mask);
    br = 5'(i_cmd6.blk >> width_log);
    info6.mode = i_cmd6.mode;
    info6.log2_size = i_cmd6.log2_size;
    info6.luma = (i_cmd6.comp == COMP_Y);
    info6.bd10 = i_ctx_bd10;
    info6.top_row = (br == '0);
    info6.left_col = (bc == '0);
    info6.r0 = {br[2:0], 2'b00};
    info6.c0 = {bc[2:0], 2'b00};

    vertical = (i_cmd6.mode >= 6'd18);
    angle = intra_angle(i_cmd6.mode);
    for (int l = 0; l < 4; l++) begin
      along = 6'(vertical ? info6.r0 : info6.c0) + 6'(l) + 6'd1;
      pos = $signed({7'b0000000, along}) * 13'(angle);
      frac6[l] = pos[4:0];
      start = 8'(pos >>> 5) + 8'(vertical ? info6.c0 : info6.r0) + 8'sd1;
      for (int m = 0; m < 5; m++) begin
        k = start + 8'(m);
        main_index = (k > 64) ? 6'd63 : 6'($unsigned(k - 8'sd1));
        proj_index = (k < -32) ? 5'd31 : 5'($unsigned(-k - 8'sd1));
        if (k > 0) begin
          win6[l][m] = vertical ? i_ctx_top[main_index] : i_ctx_left[main_index];
        end else if (k == 0) begin
          win6[l][m] = i_ctx_corner;
        end else begin
          win6[l][m] = i_ctx_proj[proj_index];
        end
      end
    end
    for (int m = 0; m < 4; m++) begin
      left6[m] = i_ctx_left[info6.r0+5'(m)];
      top6[m]  = i_ctx_top[info6.c0+5'(m)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid[6]) begin
      info7_r <= info6;
      win7_r <= win6;
      frac7_r <= frac6;
      left7_r <= left6;
      top7_r <= top6;
      top_right7_r <= i_ctx_top[size_index6];
      bottom_left7_r <= i_ctx_left[size_index6];
      corner7_r <= i_ctx_corner;
      left_first7_r <= i_ctx_left[0];
      top_first7_r <= i_ctx_top[0];
      dc7_r <= i_ctx_dc;
    end
  end

  // Stage 7: angular and planar products
  always_comb begin
    logic vertical;
    int line;
    int tap;
    acc_t a;
    acc_t b;
    planar_t size;
    planar_t x1;
    planar_t y1;
    vertical = (info7_r.mode >= 6'd18);
    size = planar_t'(1) <<< info7_r.log2_size;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        line = vertical ? row : col;
        tap = vertical ? col : row;
        a = acc_t'(win7_r[line][tap]);
        b = acc_t'(win7_r[line][tap+1]);
        angular7[row*4+col] = (a <<< 5) + acc_t'(frac7_r[line]) * (b - a) + acc_t'(16);

        x1 = planar_t'(info7_r.c0) + planar_t'(col + 1);
        y1 = planar_t'(info7_r.r0) + planar_t'(row + 1);
        planar7[row*4+col] = size * planar_t'(left7_r[row]) +
            x1 * (planar_t'(top_right7_r) - planar_t'(left7_r[row])) +
            size * planar_t'(top7_r[col]) +
            y1 * (planar_t'(bottom_left7_r) - planar_t'(top7_r[col])) + size;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid[7]) begin
      info8_r <= info7_r;
      angular8_r <= angular7;
      planar8_r <= planar7;
      left8_r <= left7_r;
      top8_r <= top7_r;
      corner8_r <= corner7_r;
      left_first8_r <= left_first7_r;
      top_first8_r <= top_first7_r;
      dc8_r <= dc7_r;
    end
  end

  // Stage 8: rounding, DC and edge filters
  always_comb begin
    logic edges;
    logic signed [BIT_DEPTH+2:0] edge_value;
    logic signed [BIT_DEPTH+2:0] max_value;
    logic [BIT_DEPTH+1:0] dc_sum;
    edges = info8_r.luma && (info8_r.log2_size != 3'd5);
    edge_value = '0;
    dc_sum = '0;
    max_value = info8_r.bd10 ? (BIT_DEPTH + 3)'(1023) : (BIT_DEPTH + 3)'(255);
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        if (info8_r.mode == 6'(MODE_PLANAR)) begin
          pred8[row*4+col] = sample_t'(planar8_r[row*4+col] >>> (info8_r.log2_size + 3'd1));
        end else if (info8_r.mode == 6'(MODE_DC)) begin
          pred8[row*4+col] = dc8_r;
          if (edges && info8_r.top_row && info8_r.left_col && row == 0 && col == 0) begin
            dc_sum = (BIT_DEPTH + 2)'(left_first8_r) + (BIT_DEPTH + 2)'({dc8_r, 1'b0}) +
                (BIT_DEPTH + 2)'(top_first8_r) + (BIT_DEPTH + 2)'(2);
            pred8[row*4+col] = sample_t'(dc_sum >> 2);
          end else if (edges && info8_r.top_row && row == 0) begin
            dc_sum = (BIT_DEPTH + 2)'(top8_r[col]) + (BIT_DEPTH + 2)'({dc8_r, 1'b0}) +
                (BIT_DEPTH + 2)'(dc8_r) + (BIT_DEPTH + 2)'(2);
            pred8[row*4+col] = sample_t'(dc_sum >> 2);
          end else if (edges && info8_r.left_col && col == 0) begin
            dc_sum = (BIT_DEPTH + 2)'(left8_r[row]) + (BIT_DEPTH + 2)'({dc8_r, 1'b0}) +
                (BIT_DEPTH + 2)'(dc8_r) + (BIT_DEPTH + 2)'(2);
            pred8[row*4+col] = sample_t'(dc_sum >> 2);
          end
        end else begin
          pred8[row*4+col] = sample_t'(angular8_r[row*4+col] >>> 5);
          if (edges && info8_r.mode == 6'(MODE_VER) && info8_r.left_col && col == 0) begin
            edge_value = $signed({3'b000, top_first8_r}) +
                (($signed({3'b000, left8_r[row]}) - $signed({3'b000, corner8_r})) >>> 1);
            if (edge_value < 0) edge_value = '0;
            if (edge_value > max_value) edge_value = max_value;
            pred8[row*4+col] = sample_t'(edge_value);
          end
          if (edges && info8_r.mode == 6'(MODE_HOR) && info8_r.top_row && row == 0) begin
            edge_value = $signed({3'b000, left_first8_r}) +
                (($signed({3'b000, top8_r[col]}) - $signed({3'b000, corner8_r})) >>> 1);
            if (edge_value < 0) edge_value = '0;
            if (edge_value > max_value) edge_value = max_value;
            pred8[row*4+col] = sample_t'(edge_value);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid[8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid[8]) begin
      o_cmd  <= i_cmd8;
      o_pred <= pred8;
      o_src  <= i_src8;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cmd6, info8_r};

`ifndef SYNTHESIS
  a_mode_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[6] |-> i_cmd6.mode <= 6'd34);
`endif

endmodule
