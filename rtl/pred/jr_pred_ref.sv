// Reference preparation of one TU, three stages: merge and substitution,
// filtering, then the TU context (filtered sides, projected main reference and
// DC value). A new TU can enter every cycle, and the context is loaded when the
// TU's first block leaves stage 6.
module jr_pred_ref
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_bd10,
    input logic        [6:4] i_first,
    input jr_blk_cmd_t       i_cmd4,
    input jr_blk_cmd_t       i_cmd5,
    input jr_blk_cmd_t       i_cmd6,

    // Stage 4 inputs
    input logic [REF_ALL_UNITS-1:0]                 i_avail,
    input logic [REF_ALL_UNITS-1:0][UNIT_IDX_W-1:0] i_sub_unit,
    input logic [REF_ALL_UNITS-1:0]                 i_sub_last,
    input logic                                     i_any_avail,
    input logic [       REF_SIDE:0][ BIT_DEPTH-1:0] i_own_top,
    input logic [     REF_SIDE-1:0][ BIT_DEPTH-1:0] i_own_left,
    input logic [       REF_SIDE:0][ BIT_DEPTH-1:0] i_nb_top,
    input logic [     REF_SIDE-1:0][ BIT_DEPTH-1:0] i_nb_left,

    // TU context, valid from the cycle after the first block left stage 6
    output logic [ REF_SIDE-1:0][BIT_DEPTH-1:0] o_ctx_top,
    output logic [ REF_SIDE-1:0][BIT_DEPTH-1:0] o_ctx_left,
    output logic [BIT_DEPTH-1:0]                o_ctx_corner,
    output logic [ PROJ_LEN-1:0][BIT_DEPTH-1:0] o_ctx_proj,
    output logic [BIT_DEPTH-1:0]                o_ctx_dc,
    output logic                                o_ctx_bd10
);

  localparam int SUM_W = BIT_DEPTH + 8;
  localparam int DC_GROUPS = 8;
  localparam int GROUP_W = BIT_DEPTH + 3;

  typedef logic [BIT_DEPTH-1:0] sample_t;

  logic [REF_SIDE:0][BIT_DEPTH-1:0] top4;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left4;
  logic [REF_ALL_UNITS-1:0][BIT_DEPTH-1:0] unit_first;
  logic [REF_ALL_UNITS-1:0][BIT_DEPTH-1:0] unit_last;
  logic [REF_ALL_UNITS-1:0][BIT_DEPTH-1:0] unit_fill;

  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top5_r;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left5_r;
  logic [BIT_DEPTH-1:0] corner5_r;

  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top5;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left5;
  logic [BIT_DEPTH-1:0] corner5;
  logic [DC_GROUPS-1:0][GROUP_W-1:0] dc_part5;

  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top6_r;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left6_r;
  logic [BIT_DEPTH-1:0] corner6_r;
  logic [DC_GROUPS-1:0][GROUP_W-1:0] dc_part6_r;

  logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] proj6;
  logic [BIT_DEPTH-1:0] dc6;

  // Stage 4: pick source or reconstruction, then substitute
  always_comb begin
    logic decision;
    logic top_inside;
    logic left_inside;
    sample_t half;
    decision = !i_cmd4.recon;
    top_inside = decision && (i_cmd4.y4 != '0);
    left_inside = decision && (i_cmd4.x4 != '0);
    half = i_bd10 ? sample_t'(512) : sample_t'(128);

    top4[0] = (top_inside && left_inside) ? i_own_top[0] : i_nb_top[0];
    for (int i = 0; i < REF_SIDE; i++) begin
      top4[i+1] = top_inside ? i_own_top[i+1] : i_nb_top[i+1];
      left4[i]  = left_inside ? i_own_left[i] : i_nb_left[i];
    end

    // Units in substitution order: left from the bottom, corner, top
    for (int j = 0; j < REF_UNITS; j++) begin
      unit_first[REF_UNITS-1-j] = left4[4*j+3];
      unit_last[REF_UNITS-1-j]  = left4[4*j];
      unit_first[REF_UNITS+1+j] = top4[4*j+1];
      unit_last[REF_UNITS+1+j]  = top4[4*j+4];
    end
    unit_first[REF_UNITS] = top4[0];
    unit_last[REF_UNITS]  = top4[0];

    for (int u = 0; u < REF_ALL_UNITS; u++) begin
      if (!i_any_avail) begin
        unit_fill[u] = half;
      end else if (i_sub_last[u]) begin
        unit_fill[u] = unit_last[i_sub_unit[u]];
      end else begin
        unit_fill[u] = unit_first[i_sub_unit[u]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first[4]) begin
      corner5_r <= i_avail[REF_UNITS] ? top4[0] : unit_fill[REF_UNITS];
      for (int i = 0; i < REF_SIDE; i++) begin
        left5_r[i] <= i_avail[REF_UNITS-1-i/4] ? left4[i] : unit_fill[REF_UNITS-1-i/4];
        top5_r[i]  <= i_avail[REF_UNITS+1+i/4] ? top4[i+1] : unit_fill[REF_UNITS+1+i/4];
      end
    end
  end

  // Stage 5: [1 2 1] or strong_filter filter, DC sum
  always_comb begin
    int size;
    int mode_dist;
    int threshold;
    logic filter;
    logic strong_filter;
    logic [BIT_DEPTH+1:0] flat_limit;
    logic signed [BIT_DEPTH+2:0] top_bend;
    logic signed [BIT_DEPTH+2:0] left_bend;
    sample_t prev;
    sample_t next;
    logic [SUM_W-1:0] sum;

    size = 1 << int'(i_cmd5.log2_size);
    mode_dist = int'(i_cmd5.mode) - 26;
    if (mode_dist < 0) mode_dist = -mode_dist;
    if (int'(i_cmd5.mode) - 10 < 0) begin
      if (10 - int'(i_cmd5.mode) < mode_dist) mode_dist = 10 - int'(i_cmd5.mode);
    end else if (int'(i_cmd5.mode) - 10 < mode_dist) begin
      mode_dist = int'(i_cmd5.mode) - 10;
    end
    case (i_cmd5.log2_size)
      3'd3: threshold = 7;
      3'd4: threshold = 1;
      default: threshold = 0;
    endcase
    filter = (i_cmd5.comp == COMP_Y) && (i_cmd5.log2_size != 3'd2) &&
        (i_cmd5.mode != 6'(MODE_DC)) && (mode_dist > threshold);

    flat_limit = i_bd10 ? (BIT_DEPTH + 2)'(32) : (BIT_DEPTH + 2)'(8);
    top_bend = $signed({3'b000, corner5_r}) + $signed({3'b000, top5_r[63]}) -
        $signed({2'b00, top5_r[31], 1'b0});
    left_bend = $signed({3'b000, corner5_r}) + $signed({3'b000, left5_r[63]}) -
        $signed({2'b00, left5_r[31], 1'b0});
    if (top_bend < 0) top_bend = -top_bend;
    if (left_bend < 0) left_bend = -left_bend;
    strong_filter = filter && (i_cmd5.log2_size == 3'd5) &&
        (top_bend < $signed({1'b0, flat_limit})) && (left_bend < $signed({1'b0, flat_limit}));

    corner5 = corner5_r;
    if (filter && !strong_filter) begin
      corner5 = sample_t'((BIT_DEPTH + 2)'(left5_r[0]) + (BIT_DEPTH + 2)'({corner5_r, 1'b0}) +
          (BIT_DEPTH + 2)'(top5_r[0]) + (BIT_DEPTH + 2)'(2) >> 2);
    end
    for (int i = 0; i < REF_SIDE; i++) begin
      prev = (i == 0) ? corner5_r : top5_r[(i>0)?i-1 : 0];
      next = top5_r[(i<REF_SIDE-1)?i+1 : i];
      if (strong_filter && i < REF_SIDE - 1) begin
        top5[i] = sample_t'(((BIT_DEPTH + 7)'(63 - i) * corner5_r +
            (BIT_DEPTH + 7)'(i + 1) * top5_r[63] + (BIT_DEPTH + 7)'(32)) >> 6);
      end else if (filter && !strong_filter && i < 2 * size - 1) begin
        top5[i] = sample_t'(((BIT_DEPTH + 2)'(prev) + (BIT_DEPTH + 2)'({top5_r[i], 1'b0}) +
            (BIT_DEPTH + 2)'(next) + (BIT_DEPTH + 2)'(2)) >> 2);
      end else begin
        top5[i] = top5_r[i];
      end

      prev = (i == 0) ? corner5_r : left5_r[(i>0)?i-1 : 0];
      next = left5_r[(i<REF_SIDE-1)?i+1 : i];
      if (strong_filter && i < REF_SIDE - 1) begin
        left5[i] = sample_t'(((BIT_DEPTH + 7)'(63 - i) * corner5_r +
            (BIT_DEPTH + 7)'(i + 1) * left5_r[63] + (BIT_DEPTH + 7)'(32)) >> 6);
      end else if (filter && !strong_filter && i < 2 * size - 1) begin
        left5[i] = sample_t'(((BIT_DEPTH + 2)'(prev) + (BIT_DEPTH + 2)'({left5_r[i], 1'b0}) +
            (BIT_DEPTH + 2)'(next) + (BIT_DEPTH + 2)'(2)) >> 2);
      end else begin
        left5[i] = left5_r[i];
      end
    end

    // DC sum in eight partial sums of four top and four left samples, so the
    // adder tree is split over stages 5 and 6
    for (int g = 0; g < DC_GROUPS; g++) begin
      sum = '0;
      for (int i = 4 * g; i < 4 * g + 4; i++) begin
        if (i < size) begin
          sum = sum + SUM_W'(top5_r[i]) + SUM_W'(left5_r[i]);
        end
      end
      dc_part5[g] = GROUP_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first[5]) begin
      top6_r <= top5;
      left6_r <= left5;
      corner6_r <= corner5;
      dc_part6_r <= dc_part5;
    end
  end

  // Stage 6: projected main reference and DC value
  always_comb begin
    logic vertical;
    logic [5:0] index;
    logic [SUM_W-1:0] dc_sum;
    vertical = (i_cmd6.mode >= 6'd18);
    for (int k = 1; k <= PROJ_LEN; k++) begin
      index = proj_side_index(i_cmd6.mode, k);
      proj6[k-1] = vertical ? left6_r[index] : top6_r[index];
    end
    dc_sum = SUM_W'(1) << i_cmd6.log2_size;
    for (int g = 0; g < DC_GROUPS; g++) begin
      dc_sum = dc_sum + SUM_W'(dc_part6_r[g]);
    end
    dc6 = sample_t'(dc_sum >> (i_cmd6.log2_size + 3'd1));
  end

  always_ff @(posedge i_clk) begin
    if (i_first[6]) begin
      o_ctx_top <= top6_r;
      o_ctx_left <= left6_r;
      o_ctx_corner <= corner6_r;
      o_ctx_proj <= proj6;
      o_ctx_dc <= dc6;
      o_ctx_bd10 <= i_bd10;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cmd4, i_cmd5, i_cmd6};

`ifndef SYNTHESIS
  a_first_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first[5] |-> i_cmd5.blk == '0);
`endif

endmodule
