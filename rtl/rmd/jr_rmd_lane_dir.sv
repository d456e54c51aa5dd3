// Rough decision lane for horizontal, vertical, planar and DC
//
// Same stage timing as the angular lanes. Planar reads the filtered line from
// 8x8 up, the other three the plain one, and horizontal, vertical and DC get
// their edge filters below 32x32.
module jr_rmd_lane_dir
  import jr_pkg::*;
  import jr_rmd_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_bd10,

    input logic       i_valid,
    input slot_info_t i_info,

    input logic [    REF_N-1:0][BIT_DEPTH-1:0] i_ref,
    input logic [    REF_N-1:0][BIT_DEPTH-1:0] i_ref_filt,
    input logic [BIT_DEPTH-1:0]                i_dc,

    output logic                       o_valid,
    output logic [15:0][BIT_DEPTH-1:0] o_pred
);

  typedef logic [BIT_DEPTH-1:0] sample_t;

  localparam logic [1:0] BATCH_HOR = 2'd0;
  localparam logic [1:0] BATCH_VER = 2'd1;
  localparam logic [1:0] BATCH_PLANAR = 2'd2;

  // Position in the PU
  logic       pos_valid_r;
  logic [1:0] pos_batch_r;
  logic [1:0] pos_level_r;
  logic [4:0] pos_x_r;
  logic [4:0] pos_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pos_valid_r <= 1'b0;
    end else begin
      pos_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pos_batch_r <= i_info.batch;
      pos_level_r <= i_info.level;
      pos_x_r     <= {3'(i_info.bx - i_info.pu_x), 2'b00};
      pos_y_r     <= {3'(i_info.by - i_info.pu_y), 2'b00};
    end
  end

  // Reference indices
  logic                 index_valid_r;
  logic [          1:0] index_batch_r;
  logic [          1:0] index_level_r;
  logic [          4:0] index_x_r;
  logic [          4:0] index_y_r;
  logic                 index_filt_r;
  logic [REF_IDX_W-1:0] index_left_r   [4];
  logic [REF_IDX_W-1:0] index_top_r    [4];
  logic [REF_IDX_W-1:0] index_right_r;
  logic [REF_IDX_W-1:0] index_bottom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      index_valid_r <= 1'b0;
    end else begin
      index_valid_r <= pos_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pos_valid_r) begin
      index_batch_r <= pos_batch_r;
      index_level_r <= pos_level_r;
      index_x_r     <= pos_x_r;
      index_y_r     <= pos_y_r;
      index_filt_r  <= (pos_batch_r == BATCH_PLANAR) && (pos_level_r != 2'd0);
      for (int i = 0; i < 4; i++) begin
        index_left_r[i] <= REF_IDX_W'(REF_CORNER - 1 - int'(pos_y_r) - i);
        index_top_r[i]  <= REF_IDX_W'(REF_CORNER + 1 + int'(pos_x_r) + i);
      end
      index_right_r  <= REF_IDX_W'(REF_CORNER + 1 + (4 << pos_level_r));
      index_bottom_r <= REF_IDX_W'(REF_CORNER - 1 - (4 << pos_level_r));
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
  logic    [1:0] tap_batch_r;
  logic    [1:0] tap_level_r;
  logic    [4:0] tap_x_r;
  logic    [4:0] tap_y_r;
  sample_t       tap_left_r   [4];
  sample_t       tap_top_r    [4];
  sample_t       tap_corner_r;
  sample_t       tap_right_r;
  sample_t       tap_bottom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tap_valid_r <= 1'b0;
    end else begin
      tap_valid_r <= index_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (index_valid_r) begin
      tap_batch_r <= index_batch_r;
      tap_level_r <= index_level_r;
      tap_x_r     <= index_x_r;
      tap_y_r     <= index_y_r;
      for (int i = 0; i < 4; i++) begin
        tap_left_r[i] <= ref_at(index_filt_r, index_left_r[i]);
        tap_top_r[i]  <= ref_at(index_filt_r, index_top_r[i]);
      end
      tap_corner_r <= i_ref[REF_CORNER];
      tap_right_r  <= ref_at(index_filt_r, index_right_r);
      tap_bottom_r <= ref_at(index_filt_r, index_bottom_r);
    end
  end

  // Prediction
  localparam int PLANAR_W = BIT_DEPTH + 8;
  localparam int EDGE_W = BIT_DEPTH + 3;

  logic                       pred_valid_r;
  logic [15:0][BIT_DEPTH-1:0] pred_r;
  logic [15:0][BIT_DEPTH-1:0] pred;

  function automatic sample_t clip_sample(input logic signed [EDGE_W-1:0] v, input logic bd10);
    logic signed [EDGE_W-1:0] max;
    max = bd10 ? EDGE_W'(1023) : EDGE_W'(255);
    if (v < 0) return '0;
    if (v > max) return sample_t'(max);
    return sample_t'(v);
  endfunction

  always_comb begin
    logic edge_filter;
    logic [5:0] size;
    edge_filter = (tap_level_r != 2'd3);
    size = 6'd4 << tap_level_r;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        logic [5:0] x;
        logic [5:0] y;
        logic [5:0] x_far;
        logic [5:0] y_far;
        logic [PLANAR_W-1:0] planar;
        logic [EDGE_W-1:0] dc_edge;
        logic signed [EDGE_W-1:0] grad;
        x = 6'(tap_x_r) + 6'(c);
        y = 6'(tap_y_r) + 6'(r);
        x_far = size - 6'd1 - x;
        y_far = size - 6'd1 - y;
        case (tap_batch_r)
          BATCH_HOR: begin
            pred[4*r+c] = tap_left_r[r];
            if (edge_filter && y == 6'd0) begin
              grad = $signed(EDGE_W'(tap_top_r[c])) - $signed(EDGE_W'(tap_corner_r));
              pred[4*r+c] = clip_sample($signed(EDGE_W'(tap_left_r[r])) + (grad >>> 1), i_bd10);
            end
          end
          BATCH_VER: begin
            pred[4*r+c] = tap_top_r[c];
            if (edge_filter && x == 6'd0) begin
              grad = $signed(EDGE_W'(tap_left_r[r])) - $signed(EDGE_W'(tap_corner_r));
              pred[4*r+c] = clip_sample($signed(EDGE_W'(tap_top_r[c])) + (grad >>> 1), i_bd10);
            end
          end
          BATCH_PLANAR: begin
            planar = PLANAR_W'(x_far) * PLANAR_W'(tap_left_r[r]) +
              PLANAR_W'(x + 6'd1) * PLANAR_W'(tap_right_r) +
              PLANAR_W'(y_far) * PLANAR_W'(tap_top_r[c]) +
              PLANAR_W'(y + 6'd1) * PLANAR_W'(tap_bottom_r) + PLANAR_W'(size);
            pred[4*r+c] = sample_t'(planar >> (3 + tap_level_r));
          end
          default: begin
            pred[4*r+c] = i_dc;
            if (edge_filter && x == 6'd0 && y == 6'd0) begin
              dc_edge = EDGE_W'(tap_left_r[r]) + EDGE_W'({i_dc, 1'b0}) + EDGE_W'(tap_top_r[c]) + 2;
              pred[4*r+c] = sample_t'(dc_edge >> 2);
            end else if (edge_filter && y == 6'd0) begin
              dc_edge = EDGE_W'(tap_top_r[c]) + EDGE_W'(i_dc) * 3 + 2;
              pred[4*r+c] = sample_t'(dc_edge >> 2);
            end else if (edge_filter && x == 6'd0) begin
              dc_edge = EDGE_W'(tap_left_r[r]) + EDGE_W'(i_dc) * 3 + 2;
              pred[4*r+c] = sample_t'(dc_edge >> 2);
            end
          end
        endcase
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
