// Rough decision angular lane
//
// One angle magnitude in four directions, one per batch: horizontal positive,
// horizontal negative, vertical negative and vertical positive. Each slot
// predicts one 4x4 block of the PU: line offsets and weights first, then the
// 20 reference indices, the selection from the 129-sample line and the
// two-tap interpolation, one stage each.
module jr_rmd_lane_ang
  import jr_pkg::*;
  import jr_rmd_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Slot, one cycle after its gather cycle
    input logic       i_valid,
    input slot_info_t i_info,

    input logic [REF_N-1:0][BIT_DEPTH-1:0] i_ref,
    input logic [REF_N-1:0][BIT_DEPTH-1:0] i_ref_filt,

    output logic                       o_valid,
    output logic [15:0][BIT_DEPTH-1:0] o_pred
);

  localparam int ANGLE = lane_angle(LANE);
  localparam int INV_ANGLE = lane_inv_angle(LANE);
  localparam int TAPS = 5;

  typedef logic [BIT_DEPTH-1:0] sample_t;

  function automatic logic filter_used(input logic [1:0] level);
    if (LANE == 0) return level >= 2'd1;
    if (LANE == 7) return level == 2'd3;
    return level >= 2'd2;
  endfunction

  // Line offsets and weights
  logic              line_valid_r;
  logic signed [6:0] line_idx_r   [4];
  logic        [4:0] line_fact_r  [4];
  logic        [4:0] line_base_r;
  logic              line_vert_r;
  logic              line_filt_r;

  logic              active;
  logic              vert;
  logic              negative;
  logic signed [6:0] line_idx     [4];
  logic        [4:0] line_fact    [4];
  logic        [4:0] xs;
  logic        [4:0] ys;

  always_comb begin
    active   = i_valid && lane_active(LANE, int'(i_info.batch));
    vert     = i_info.batch[1];
    negative = (i_info.batch == 2'd1) || (i_info.batch == 2'd2);
    xs       = {3'(i_info.bx - i_info.pu_x), 2'b00};
    ys       = {3'(i_info.by - i_info.pu_y), 2'b00};
    for (int l = 0; l < 4; l++) begin
      logic [5:0] pos;
      logic signed [11:0] product;
      pos = 6'(vert ? ys : xs) + 6'(l) + 6'd1;
      product = 12'(pos) * 12'(ANGLE);
      if (negative) begin
        product = -product;
      end
      line_idx[l]  = 7'(product >>> 5);
      line_fact[l] = product[4:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      line_valid_r <= 1'b0;
    end else begin
      line_valid_r <= active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active) begin
      line_idx_r  <= line_idx;
      line_fact_r <= line_fact;
      line_base_r <= vert ? xs : ys;
      line_vert_r <= vert;
      line_filt_r <= filter_used(i_info.level);
    end
  end

  // Reference indices. Taps left of the corner come from the other side,
  // projected with the inverse angle (H.265 8.4.4.2.6).
  logic                 index_valid_r;
  logic [REF_IDX_W-1:0] index_r       [4] [TAPS];
  logic [          4:0] index_fact_r  [4];
  logic                 index_vert_r;
  logic                 index_filt_r;
  logic [REF_IDX_W-1:0] index         [4] [TAPS];

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      for (int u = 0; u < TAPS; u++) begin
        logic signed [ 8:0] k;
        logic signed [ 8:0] e;
        logic signed [17:0] projected;
        logic signed [ 9:0] position;
        k = 9'(line_base_r) + 9'(line_idx_r[l]) + 9'(1 + u);
        projected = 18'(k) * 18'(INV_ANGLE) + 18'sd128;
        e = (k >= 0) ? k : -9'(projected >>> 8);
        position = line_vert_r ? 10'(REF_CORNER) + 10'(e) : 10'(REF_CORNER) - 10'(e);
        if (position < 0) begin
          index[l][u] = '0;
        end else if (position > 10'(REF_N - 1)) begin
          index[l][u] = REF_IDX_W'(REF_N - 1);
        end else begin
          index[l][u] = REF_IDX_W'(position);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      index_valid_r <= 1'b0;
    end else begin
      index_valid_r <= line_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_valid_r) begin
      index_r      <= index;
      index_fact_r <= line_fact_r;
      index_vert_r <= line_vert_r;
      index_filt_r <= line_filt_r;
    end
  end

  // Reference selection. Every index lies on the line, and the guard gives
  // the codes past its end a value.
  function automatic sample_t ref_at(input logic filtered, input logic [REF_IDX_W-1:0] position);
    sample_t sample;
    sample = '0;
    if (position <= REF_IDX_W'(REF_N - 1)) begin
      sample = filtered ? i_ref_filt[position] : i_ref[position];
    end
    return sample;
  endfunction

  logic          tap_valid_r;
  sample_t       tap_r       [4] [TAPS];
  logic    [4:0] tap_fact_r  [4];
  logic          tap_vert_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tap_valid_r <= 1'b0;
    end else begin
      tap_valid_r <= index_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (index_valid_r) begin
      for (int l = 0; l < 4; l++) begin
        for (int u = 0; u < TAPS; u++) begin
          tap_r[l][u] <= ref_at(index_filt_r, index_r[l][u]);
        end
      end
      tap_fact_r <= index_fact_r;
      tap_vert_r <= index_vert_r;
    end
  end

  // Interpolation
  logic                       pred_valid_r;
  logic [15:0][BIT_DEPTH-1:0] pred_r;
  logic [15:0][BIT_DEPTH-1:0] pred;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      for (int c = 0; c < 4; c++) begin
        logic [BIT_DEPTH+5:0] sum;
        sum = (BIT_DEPTH + 6)'(6'd32 - 6'(tap_fact_r[l])) * (BIT_DEPTH + 6)'(tap_r[l][c]) +
          (BIT_DEPTH + 6)'(tap_fact_r[l]) * (BIT_DEPTH + 6)'(tap_r[l][c+1]) + (BIT_DEPTH + 6)'(16);
        if (tap_vert_r) begin
          pred[4*l+c] = sample_t'(sum >> 5);
        end else begin
          pred[4*c+l] = sample_t'(sum >> 5);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pred_valid_r <= 1'b0;
    end else begin
      pred_valid_r <= tap_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_valid_r) begin
      pred_r <= pred;
    end
  end

  logic unused_info;
  assign unused_info = ^{i_info.pu, i_info.pu_first, i_info.pu_last, i_info.region_first,
                         i_info.region_last, i_info.satd_out, i_info.sub};

  assign o_valid = pred_valid_r;
  assign o_pred = pred_r;

endmodule
