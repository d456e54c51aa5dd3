// Rough decision SATD of one lane
//
// The residual of each 4x4 block goes through a column and a row butterfly
// pass. For 4x4 PUs that is the whole Hadamard. For larger PUs the four
// quarter transforms of an 8x8 block come in consecutive cycles and are
// combined by one more butterfly pair, because H8 is H2 times H4.
module jr_rmd_satd
  import jr_pkg::*;
  import jr_rmd_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                       i_valid,
    input logic                       i_block8,
    input logic [ 1:0]                i_sub,
    input logic [15:0][BIT_DEPTH-1:0] i_pred,
    input logic [15:0][BIT_DEPTH-1:0] i_orig,

    output logic              o_valid,
    output logic [SATD_W-1:0] o_satd
);

  localparam int RES_W = BIT_DEPTH + 1;
  localparam int COL1_W = RES_W + 1;
  localparam int COL2_W = RES_W + 2;
  localparam int ROW1_W = RES_W + 3;
  localparam int HAD_W = RES_W + 4;
  localparam int PAIR_W = HAD_W + 1;
  localparam int QUAD_W = HAD_W + 2;
  localparam int ABS2_W = QUAD_W + 1;
  localparam int PART_W = ABS2_W + 3;
  localparam int SUM_W = PART_W + 2;

  typedef logic signed [COL1_W-1:0] col1_t;
  typedef logic signed [ROW1_W-1:0] row1_t;
  typedef logic signed [HAD_W-1:0] coef_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [QUAD_W-1:0] quad_t;

  // Residual and first column butterfly
  logic        s3_valid_r;
  logic        s3_block8_r;
  logic  [1:0] s3_sub_r;
  col1_t       s3_r        [16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s3_block8_r <= i_block8;
      s3_sub_r    <= i_sub;
      for (int c = 0; c < 4; c++) begin
        logic signed [RES_W-1:0] res[4];
        for (int r = 0; r < 4; r++) begin
          res[r] = $signed({1'b0, i_orig[4*r+c]}) - $signed({1'b0, i_pred[4*r+c]});
        end
        s3_r[c]    <= col1_t'(res[0]) + col1_t'(res[1]);
        s3_r[4+c]  <= col1_t'(res[0]) - col1_t'(res[1]);
        s3_r[8+c]  <= col1_t'(res[2]) + col1_t'(res[3]);
        s3_r[12+c] <= col1_t'(res[2]) - col1_t'(res[3]);
      end
    end
  end

  // Second column butterfly and first row butterfly
  logic        s4_valid_r;
  logic        s4_block8_r;
  logic  [1:0] s4_sub_r;
  row1_t       s4_r        [16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_block8_r <= s3_block8_r;
      s4_sub_r    <= s3_sub_r;
      for (int r = 0; r < 4; r++) begin
        logic signed [COL2_W-1:0] col[4];
        for (int c = 0; c < 4; c++) begin
          case (r)
            0: col[c] = COL2_W'(s3_r[c]) + COL2_W'(s3_r[8+c]);
            1: col[c] = COL2_W'(s3_r[4+c]) + COL2_W'(s3_r[12+c]);
            2: col[c] = COL2_W'(s3_r[c]) - COL2_W'(s3_r[8+c]);
            default: col[c] = COL2_W'(s3_r[4+c]) - COL2_W'(s3_r[12+c]);
          endcase
        end
        s4_r[4*r]   <= row1_t'(col[0]) + row1_t'(col[1]);
        s4_r[4*r+1] <= row1_t'(col[0]) - row1_t'(col[1]);
        s4_r[4*r+2] <= row1_t'(col[2]) + row1_t'(col[3]);
        s4_r[4*r+3] <= row1_t'(col[2]) - row1_t'(col[3]);
      end
    end
  end

  // Second row butterfly
  logic        s5_valid_r;
  logic        s5_block8_r;
  logic  [1:0] s5_sub_r;
  coef_t       s5_r        [16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_block8_r <= s4_block8_r;
      s5_sub_r    <= s4_sub_r;
      for (int r = 0; r < 4; r++) begin
        s5_r[4*r]   <= coef_t'(s4_r[4*r]) + coef_t'(s4_r[4*r+2]);
        s5_r[4*r+1] <= coef_t'(s4_r[4*r+1]) + coef_t'(s4_r[4*r+3]);
        s5_r[4*r+2] <= coef_t'(s4_r[4*r]) - coef_t'(s4_r[4*r+2]);
        s5_r[4*r+3] <= coef_t'(s4_r[4*r+1]) - coef_t'(s4_r[4*r+3]);
      end
    end
  end

  // Quarter combination. Quarter a is kept, then a+b and a-b, then c; with d
  // the four quarters of the 8x8 transform are a+b+c+d, a+b-c-d, a-b+c-d and
  // a-b-c+d.
  logic  s6_valid_r;
  logic  s6_block8_r;
  quad_t s6_r        [64];
  coef_t hold_r      [16];
  pair_t plus_r      [16];
  pair_t minus_r     [16];
  logic  s6_load;
  logic  hold_load;
  logic  pair_load;

  assign s6_load   = s5_valid_r && (!s5_block8_r || s5_sub_r == 2'd3);
  assign hold_load = s5_valid_r && s5_block8_r && (s5_sub_r == 2'd0 || s5_sub_r == 2'd2);
  assign pair_load = s5_valid_r && s5_block8_r && s5_sub_r == 2'd1;

  // From here on the stages load once per 8x8 block above level 0, and the
  // quarter stores never at level 0, so each has its own clock gate
  logic hold_clk;

  jr_clk_gate u_hold_cg (
      .i_clk    (i_clk),
      .i_en     (hold_load),
      .i_test_en(1'b0),
      .o_clk    (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    if (hold_load) begin
      hold_r <= s5_r;
    end
  end

  logic pair_clk;

  jr_clk_gate u_pair_cg (
      .i_clk    (i_clk),
      .i_en     (pair_load),
      .i_test_en(1'b0),
      .o_clk    (pair_clk)
  );

  always_ff @(posedge pair_clk) begin
    if (pair_load) begin
      for (int i = 0; i < 16; i++) begin
        plus_r[i]  <= pair_t'(hold_r[i]) + pair_t'(s5_r[i]);
        minus_r[i] <= pair_t'(hold_r[i]) - pair_t'(s5_r[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s6_load;
    end
  end

  logic s6_clk;

  jr_clk_gate u_s6_cg (
      .i_clk    (i_clk),
      .i_en     (s6_load),
      .i_test_en(1'b0),
      .o_clk    (s6_clk)
  );

  always_ff @(posedge s6_clk) begin
    if (s6_load) begin
      s6_block8_r <= s5_block8_r;
      for (int i = 0; i < 16; i++) begin
        pair_t cd_plus;
        pair_t cd_minus;
        cd_plus  = pair_t'(hold_r[i]) + pair_t'(s5_r[i]);
        cd_minus = pair_t'(hold_r[i]) - pair_t'(s5_r[i]);
        if (s5_block8_r) begin
          s6_r[i]    <= quad_t'(plus_r[i]) + quad_t'(cd_plus);
          s6_r[16+i] <= quad_t'(plus_r[i]) - quad_t'(cd_plus);
          s6_r[32+i] <= quad_t'(minus_r[i]) + quad_t'(cd_minus);
          s6_r[48+i] <= quad_t'(minus_r[i]) - quad_t'(cd_minus);
        end else begin
          s6_r[i]    <= quad_t'(s5_r[i]);
          s6_r[16+i] <= '0;
          s6_r[32+i] <= '0;
          s6_r[48+i] <= '0;
        end
      end
    end
  end

  // Absolute values and pair sums
  logic              s7_valid_r;
  logic              s7_block8_r;
  logic [ABS2_W-1:0] s7_r        [32];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= s6_valid_r;
    end
  end

  logic s7_clk;

  jr_clk_gate u_s7_cg (
      .i_clk    (i_clk),
      .i_en     (s6_valid_r),
      .i_test_en(1'b0),
      .o_clk    (s7_clk)
  );

  always_ff @(posedge s7_clk) begin
    if (s6_valid_r) begin
      s7_block8_r <= s6_block8_r;
      for (int i = 0; i < 32; i++) begin
        logic [QUAD_W-1:0] a;
        logic [QUAD_W-1:0] b;
        a = (s6_r[2*i] < 0) ? QUAD_W'(-s6_r[2*i]) : QUAD_W'(s6_r[2*i]);
        b = (s6_r[2*i+1] < 0) ? QUAD_W'(-s6_r[2*i+1]) : QUAD_W'(s6_r[2*i+1]);
        s7_r[i] <= ABS2_W'(a) + ABS2_W'(b);
      end
    end
  end

  // Partial sums of eight
  logic              s8_valid_r;
  logic              s8_block8_r;
  logic [PART_W-1:0] s8_r        [4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s8_valid_r <= 1'b0;
    end else begin
      s8_valid_r <= s7_valid_r;
    end
  end

  logic s8_clk;

  jr_clk_gate u_s8_cg (
      .i_clk    (i_clk),
      .i_en     (s7_valid_r),
      .i_test_en(1'b0),
      .o_clk    (s8_clk)
  );

  always_ff @(posedge s8_clk) begin
    if (s7_valid_r) begin
      s8_block8_r <= s7_block8_r;
      for (int p = 0; p < 4; p++) begin
        logic [PART_W-1:0] sum;
        sum = '0;
        for (int i = 0; i < 8; i++) begin
          sum = sum + PART_W'(s7_r[8*p+i]);
        end
        s8_r[p] <= sum;
      end
    end
  end

  // Block sum and normalization
  logic              s9_valid_r;
  logic [SATD_W-1:0] s9_r;
  logic [ SUM_W-1:0] total;
  logic [ SUM_W-1:0] rounded;

  assign total   = SUM_W'(s8_r[0]) + SUM_W'(s8_r[1]) + SUM_W'(s8_r[2]) + SUM_W'(s8_r[3]);
  assign rounded = s8_block8_r ? (total + SUM_W'(2)) >> 2 : (total + SUM_W'(1)) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s9_valid_r <= 1'b0;
    end else begin
      s9_valid_r <= s8_valid_r;
    end
  end

  logic s9_clk;

  jr_clk_gate u_s9_cg (
      .i_clk    (i_clk),
      .i_en     (s8_valid_r),
      .i_test_en(1'b0),
      .o_clk    (s9_clk)
  );

  always_ff @(posedge s9_clk) begin
    if (s8_valid_r) begin
      s9_r <= SATD_W'(rounded);
    end
  end

  assign o_valid = s9_valid_r;
  assign o_satd  = s9_r;

`ifndef SYNTHESIS
  // The quarters of an 8x8 block come in four consecutive cycles, so the held
  // quarters are loaded exactly when the next one needs them
  logic       hold_loaded_r;
  logic [1:0] pair_loaded_r;

  always_ff @(posedge i_clk) begin
    hold_loaded_r <= hold_load;
    pair_loaded_r <= {pair_loaded_r[0], pair_load};
  end

  a_pair_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pair_load |-> hold_loaded_r);

  a_block8_after_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    s6_load && s5_block8_r |-> hold_loaded_r && pair_loaded_r[1]);
`endif

endmodule
