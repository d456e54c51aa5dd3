// Reference preparation of one TU, three stages: merge and substitution,
// filtering, then the TU context (filtered sides, projected main reference and
// DC value). A new TU can enter every cycle, and the context is loaded when the
// TU's first block leaves stage 5.
module jr_pred_ref
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_bd10,
    input logic        [5:3] i_first,
    input logic              i_short,
    input jr_blk_cmd_t       i_cmd3,
    input jr_blk_cmd_t       i_cmd4,
    input jr_blk_cmd_t       i_cmd5,

    // Stage 3 inputs
    input logic [REF_ALL_UNITS-1:0]                 i_avail,
    input logic [REF_ALL_UNITS-1:0][UNIT_IDX_W-1:0] i_sub_unit,
    input logic [REF_ALL_UNITS-1:0]                 i_sub_last,
    input logic                                     i_any_avail,
    input logic [       REF_SIDE:0][ BIT_DEPTH-1:0] i_own_top,
    input logic [     REF_SIDE-1:0][ BIT_DEPTH-1:0] i_own_left,
    input logic [       REF_SIDE:0][ BIT_DEPTH-1:0] i_nb_top,
    input logic [     REF_SIDE-1:0][ BIT_DEPTH-1:0] i_nb_left,

    // TU context, valid from the cycle after the first block left stage 5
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
  localparam int SHORT_PROJ = 4;

  typedef logic [BIT_DEPTH-1:0] sample_t;

  logic [REF_SIDE:0][BIT_DEPTH-1:0] top3;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left3;
  // Padded to the unit index range, so a substitution look-up never passes the end
  logic [(1<<UNIT_IDX_W)-1:0][BIT_DEPTH-1:0] unit_first;
  logic [(1<<UNIT_IDX_W)-1:0][BIT_DEPTH-1:0] unit_last;
  logic [REF_ALL_UNITS-1:0][BIT_DEPTH-1:0] unit_fill;

  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top4_r;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left4_r;
  logic [BIT_DEPTH-1:0] corner4_r;

  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top4;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left4;
  logic [BIT_DEPTH-1:0] corner4;
  logic [DC_GROUPS-1:0][GROUP_W-1:0] dc_part4;

  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top5_r;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left5_r;
  logic [BIT_DEPTH-1:0] corner5_r;
  logic [DC_GROUPS-1:0][GROUP_W-1:0] dc_part5_r;

  logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] proj5;
  logic [BIT_DEPTH-1:0] dc5;
  logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] proj4;
  logic [BIT_DEPTH-1:0] dc4;

  // Stage 3: pick source or reconstruction, then substitute
  always_comb begin
    logic decision;
    logic top_inside;
    logic left_inside;
    sample_t half;
    // Only the chroma decision still reads source samples inside the CTU
    decision = !i_cmd3.recon && (i_cmd3.comp != COMP_Y);
    top_inside = decision && (i_cmd3.y4 != '0);
    left_inside = decision && (i_cmd3.x4 != '0);
    half = i_bd10 ? sample_t'(512) : sample_t'(128);

    top3[0] = (top_inside && left_inside) ? i_own_top[0] : i_nb_top[0];
    for (int i = 0; i < REF_SIDE; i++) begin
      top3[i+1] = top_inside ? i_own_top[i+1] : i_nb_top[i+1];
      left3[i]  = left_inside ? i_own_left[i] : i_nb_left[i];
    end

    // Units in substitution order: left from the bottom, corner, top
    unit_first = '0;
    unit_last  = '0;
    for (int j = 0; j < REF_UNITS; j++) begin
      unit_first[REF_UNITS-1-j] = left3[4*j+3];
      unit_last[REF_UNITS-1-j]  = left3[4*j];
      unit_first[REF_UNITS+1+j] = top3[4*j+1];
      unit_last[REF_UNITS+1+j]  = top3[4*j+4];
    end
    unit_first[REF_UNITS] = top3[0];
    unit_last[REF_UNITS]  = top3[0];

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
    if (i_first[3]) begin
      corner4_r <= i_avail[REF_UNITS] ? top3[0] : unit_fill[REF_UNITS];
      for (int i = 0; i < REF_SIDE; i++) begin
        left4_r[i] <= i_avail[REF_UNITS-1-i/4] ? left3[i] : unit_fill[REF_UNITS-1-i/4];
        top4_r[i]  <= i_avail[REF_UNITS+1+i/4] ? top3[i+1] : unit_fill[REF_UNITS+1+i/4];
      end
    end
  end

  // Stage 4: [1 2 1] or strong_filter filter, DC sum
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

    size = 1 << int'(i_cmd4.log2_size);
    mode_dist = int'(i_cmd4.mode) - 26;
    if (mode_dist < 0) mode_dist = -mode_dist;
    if (int'(i_cmd4.mode) - 10 < 0) begin
      if (10 - int'(i_cmd4.mode) < mode_dist) mode_dist = 10 - int'(i_cmd4.mode);
    end else if (int'(i_cmd4.mode) - 10 < mode_dist) begin
      mode_dist = int'(i_cmd4.mode) - 10;
    end
    case (i_cmd4.log2_size)
      3'd3: threshold = 7;
      3'd4: threshold = 1;
      default: threshold = 0;
    endcase
    filter = (i_cmd4.comp == COMP_Y) && (i_cmd4.log2_size != 3'd2) &&
        (i_cmd4.mode != 6'(MODE_DC)) && (mode_dist > threshold);

    flat_limit = i_bd10 ? (BIT_DEPTH + 2)'(32) : (BIT_DEPTH + 2)'(8);
    top_bend = $signed({3'b000, corner4_r}) + $signed({3'b000, top4_r[63]}) -
        $signed({2'b00, top4_r[31], 1'b0});
    left_bend = $signed({3'b000, corner4_r}) + $signed({3'b000, left4_r[63]}) -
        $signed({2'b00, left4_r[31], 1'b0});
    if (top_bend < 0) top_bend = -top_bend;
    if (left_bend < 0) left_bend = -left_bend;
    strong_filter = filter && (i_cmd4.log2_size == 3'd5) &&
        (top_bend < $signed({1'b0, flat_limit})) && (left_bend < $signed({1'b0, flat_limit}));

    corner4 = corner4_r;
    if (filter && !strong_filter) begin
      corner4 = sample_t'((BIT_DEPTH + 2)'(left4_r[0]) + (BIT_DEPTH + 2)'({corner4_r, 1'b0}) +
          (BIT_DEPTH + 2)'(top4_r[0]) + (BIT_DEPTH + 2)'(2) >> 2);
    end
    for (int i = 0; i < REF_SIDE; i++) begin
      prev = (i == 0) ? corner4_r : top4_r[(i>0)?i-1 : 0];
      next = top4_r[(i<REF_SIDE-1)?i+1 : i];
      if (strong_filter && i < REF_SIDE - 1) begin
        top4[i] = sample_t'(((BIT_DEPTH + 7)'(63 - i) * corner4_r +
            (BIT_DEPTH + 7)'(i + 1) * top4_r[63] + (BIT_DEPTH + 7)'(32)) >> 6);
      end else if (filter && !strong_filter && i < 2 * size - 1) begin
        top4[i] = sample_t'(((BIT_DEPTH + 2)'(prev) + (BIT_DEPTH + 2)'({top4_r[i], 1'b0}) +
            (BIT_DEPTH + 2)'(next) + (BIT_DEPTH + 2)'(2)) >> 2);
      end else begin
        top4[i] = top4_r[i];
      end

      prev = (i == 0) ? corner4_r : left4_r[(i>0)?i-1 : 0];
      next = left4_r[(i<REF_SIDE-1)?i+1 : i];
      if (strong_filter && i < REF_SIDE - 1) begin
        left4[i] = sample_t'(((BIT_DEPTH + 7)'(63 - i) * corner4_r +
            (BIT_DEPTH + 7)'(i + 1) * left4_r[63] + (BIT_DEPTH + 7)'(32)) >> 6);
      end else if (filter && !strong_filter && i < 2 * size - 1) begin
        left4[i] = sample_t'(((BIT_DEPTH + 2)'(prev) + (BIT_DEPTH + 2)'({left4_r[i], 1'b0}) +
            (BIT_DEPTH + 2)'(next) + (BIT_DEPTH + 2)'(2)) >> 2);
      end else begin
        left4[i] = left4_r[i];
      end
    end

    // DC sum in eight partial sums of four top and four left samples, so the
    // adder tree is split over stages 4 and 5
    for (int g = 0; g < DC_GROUPS; g++) begin
      sum = '0;
      for (int i = 4 * g; i < 4 * g + 4; i++) begin
        if (i < size) begin
          sum = sum + SUM_W'(top4_r[i]) + SUM_W'(left4_r[i]);
        end
      end
      dc_part4[g] = GROUP_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first[4]) begin
      top5_r <= top4;
      left5_r <= left4;
      corner5_r <= corner4;
      dc_part5_r <= dc_part4;
    end
  end

  function automatic logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] project(
      input logic [MODE_W-1:0] mode, input logic [REF_SIDE-1:0][BIT_DEPTH-1:0] top,
      input logic [REF_SIDE-1:0][BIT_DEPTH-1:0] left);
    logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] proj;
    logic [5:0] index;
    for (int k = 1; k <= PROJ_LEN; k++) begin
      index = proj_side_index(mode, k);
      proj[k-1] = (mode >= 6'd18) ? left[index] : top[index];
    end
    return proj;
  endfunction

  // Stage 4 of a short 4x4 TU: its context straight from the unfiltered
  // references, with the DC of group 0 alone. A 4x4 block reads at most the
  // first three projected samples, so only four are formed here.
  always_comb begin
    logic [PROJ_LEN-1:0][BIT_DEPTH-1:0] proj;
    proj  = project(i_cmd4.mode, top4_r, left4_r);
    proj4 = '0;
    for (int k = 0; k < SHORT_PROJ; k++) begin
      proj4[k] = proj[k];
    end
    dc4 = sample_t'((SUM_W'(dc_part4[0]) + SUM_W'(4)) >> 3);
  end

  // Stage 5: projected main reference and DC value
  always_comb begin
    logic [SUM_W-1:0] dc_sum;
    proj5  = project(i_cmd5.mode, top5_r, left5_r);
    dc_sum = SUM_W'(1) << i_cmd5.log2_size;
    for (int g = 0; g < DC_GROUPS; g++) begin
      dc_sum = dc_sum + SUM_W'(dc_part5_r[g]);
    end
    dc5 = sample_t'(dc_sum >> (i_cmd5.log2_size + 3'd1));
  end

  always_ff @(posedge i_clk) begin
    if (i_first[5]) begin
      o_ctx_top <= top5_r;
      o_ctx_left <= left5_r;
      o_ctx_corner <= corner5_r;
      o_ctx_proj <= proj5;
      o_ctx_dc <= dc5;
      o_ctx_bd10 <= i_bd10;
    end else if (i_first[4] && i_short) begin
      o_ctx_top <= top4_r;
      o_ctx_left <= left4_r;
      o_ctx_corner <= corner4_r;
      o_ctx_proj <= proj4;
      o_ctx_dc <= dc4;
      o_ctx_bd10 <= i_bd10;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cmd3, i_cmd4, i_cmd5};

`ifndef SYNTHESIS
  a_first_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first[4] |-> i_cmd4.blk == '0);
  a_short_4x4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_first[4] && i_short |-> i_cmd4.log2_size == 3'd2 && !i_first[5]);
`endif

endmodule
