// SAO decision of one CTU from its statistics
//
// Three lanes, one per component, stream the 48 statistics entries and then
// the four entries of each merge candidate through the same offset and
// distortion pipeline. Band entries feed a sliding window that keeps the best
// band position, edge entries add up per class, merge entries per candidate.
// A short sequence then costs the luma and the joint chroma candidates and
// compares the new parameters against merge-left and merge-up.
module jr_lf_sao_dec
  import jr_pkg::*;
  import jr_lf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input  logic                       i_start,
    input  logic                       i_luma_on,
    input  logic                       i_chroma_on,
    input  logic                       i_ten_bit,
    input  logic    [SAO_LAMBDA_W-1:0] i_lambda,
    input  logic                       i_left_avail,
    input  logic                       i_up_avail,
    input  jr_sao_t                    i_left,
    input  jr_sao_t                    i_up,
    output logic                       o_done,
    output jr_sao_t                    o_sao,

    output logic [2:0][SAO_ENTRY_W-1:0] o_rd_entry,
    input  logic [2:0][SAO_COUNT_W-1:0] i_rd_count,
    input  logic [2:0][  SAO_SUM_W-1:0] i_rd_sum
);

  localparam int STREAM_LEN = SAO_ENTRIES + 8;
  localparam int STREAM_W = 6;
  localparam int MAX_OFFSET = 31;
  localparam int MULT_W = SAO_COUNT_W + 6;
  localparam int DD_W = 31;
  localparam int DSUM_W = 34;
  localparam int BINS_W = 6;
  localparam int RATE_W = 9;
  localparam int COST_W = 44;
  localparam int CANDIDATES = 12;
  localparam int WINDOW_STEPS = SAO_BANDS + 3;

  typedef enum logic [2:0] {
    DEC_IDLE,
    DEC_STREAM,
    DEC_SELECT,
    DEC_MERGE,
    DEC_CHOOSE
  } dec_state_e;

  typedef logic signed [5:0] offset_t;

  dec_state_e state_r;
  logic [STREAM_W-1:0] entry_r;
  logic [5:0] wait_r;
  logic [4:0] omax;

  // Lane pipeline
  logic p1_valid_r;
  logic [STREAM_W-1:0] p1_entry_r;
  logic [2:0][SAO_COUNT_W-1:0] p1_count_r;
  logic signed [SAO_SUM_W-1:0] p1_sum_r[3];
  offset_t [2:0] p1_given_r;

  logic p2_valid_r;
  logic [STREAM_W-1:0] p2_entry_r;
  logic [2:0][SAO_COUNT_W-1:0] p2_count_r;
  logic signed [SAO_SUM_W-1:0] p2_sum_r[3];
  offset_t [2:0] p2_given_r;
  logic [2:0][MAX_OFFSET:1] p2_below_r;

  logic p3_valid_r;
  logic [STREAM_W-1:0] p3_entry_r;
  logic [2:0][SAO_COUNT_W-1:0] p3_count_r;
  logic signed [SAO_SUM_W-1:0] p3_sum_r[3];
  offset_t [2:0] p3_offset_r;
  logic [2:0][BINS_W-1:0] p3_bins_r;

  logic p4_valid_r;
  logic [STREAM_W-1:0] p4_entry_r;
  logic [2:0][SAO_COUNT_W-1:0] p4_count_r;
  offset_t [2:0] p4_offset_r;
  logic [2:0][BINS_W-1:0] p4_bins_r;
  logic [2:0][9:0] p4_square_r;
  logic signed [SAO_SUM_W+5:0] p4_product_r[3];

  logic p5_valid_r;
  logic [STREAM_W-1:0] p5_entry_r;
  offset_t [2:0] p5_offset_r;
  logic [2:0][BINS_W-1:0] p5_bins_r;
  logic signed [DD_W-1:0] p5_dd_r[3];

  // Band window
  logic [5:0] window_step_r;
  logic window_in;
  logic signed [DD_W-1:0] window_dd[3];
  logic [2:0][BINS_W-1:0] window_bins;
  offset_t [2:0] window_offset;
  logic signed [DD_W-1:0] recent_dd_r[3][3];
  logic [2:0][2:0][BINS_W-1:0] recent_bins_r;
  offset_t [2:0][2:0] recent_offset_r;
  logic signed [DD_W-1:0] first_dd_r[3][3];
  logic [2:0][2:0][BINS_W-1:0] first_bins_r;
  offset_t [2:0][2:0] first_offset_r;

  logic w1_valid_r;
  logic [4:0] w1_position_r;
  logic signed [DSUM_W-1:0] w1_dd_r[3];
  logic [2:0][RATE_W-1:0] w1_rate_r;
  offset_t [2:0][3:0] w1_offset_r;
  logic w2_valid_r;
  logic [4:0] w2_position_r;
  logic signed [DSUM_W-1:0] w2_dd_r[3];
  logic [2:0][RATE_W-1:0] w2_rate_r;
  offset_t [2:0][3:0] w2_offset_r;
  logic signed [COST_W-1:0] w2_shifted_r[3];
  logic [2:0][COST_W-1:0] w2_lambda_rate_r;
  logic w3_valid_r;
  logic [4:0] w3_position_r;
  logic signed [DSUM_W-1:0] w3_dd_r[3];
  logic [2:0][RATE_W-1:0] w3_rate_r;
  offset_t [2:0][3:0] w3_offset_r;
  logic signed [COST_W-1:0] w3_cost_r[3];

  logic [2:0] band_seen_r;
  logic signed [COST_W-1:0] band_cost_r[3];
  logic signed [DSUM_W-1:0] band_dd_r[3];
  logic [2:0][RATE_W-1:0] band_rate_r;
  logic [2:0][4:0] band_position_r;
  offset_t [2:0][3:0] band_offset_r;

  // Edge classes and merge candidates
  logic signed [DSUM_W-1:0] class_dd_r[3][4];
  logic [2:0][3:0][RATE_W-1:0] class_rate_r;
  offset_t [2:0][3:0][3:0] class_offset_r;
  logic signed [DSUM_W-1:0] left_dd_r[3];
  logic signed [DSUM_W-1:0] up_dd_r[3];

  // Candidate costs
  logic [3:0] candidate_r;
  logic x1_valid_r;
  logic [3:0] x1_candidate_r;
  logic signed [DSUM_W-1:0] x1_dd_r;
  logic [RATE_W-1:0] x1_rate_r;
  logic x2_valid_r;
  logic [3:0] x2_candidate_r;
  logic signed [COST_W-1:0] x2_shifted_r;
  logic [COST_W-1:0] x2_lambda_rate_r;
  logic x3_valid_r;
  logic [3:0] x3_candidate_r;
  logic signed [COST_W-1:0] x3_cost_r;
  logic luma_seen_r;
  logic chroma_seen_r;
  logic signed [COST_W-1:0] luma_cost_r;
  logic signed [COST_W-1:0] chroma_cost_r;
  logic [3:0] luma_choice_r;
  logic [3:0] chroma_choice_r;
  logic signed [COST_W-1:0] new_cost_r;
  logic signed [COST_W-1:0] left_cost_r;
  logic signed [COST_W-1:0] up_cost_r;

  assign omax = i_ten_bit ? 5'd31 : 5'd7;

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DEC_IDLE;
      entry_r <= '0;
      wait_r <= '0;
      candidate_r <= '0;
    end else if (i_abort) begin
      state_r <= DEC_IDLE;
    end else begin
      case (state_r)
        DEC_IDLE: begin
          entry_r <= '0;
          wait_r <= '0;
          candidate_r <= '0;
          if (i_start) state_r <= DEC_STREAM;
        end
        DEC_STREAM: begin
          if (entry_r != STREAM_W'(STREAM_LEN)) begin
            entry_r <= entry_r + 1'b1;
          end
          wait_r <= wait_r + 1'b1;
          // The last band window leaves the cost pipeline well after the
          // last stream entry, so we wait for both
          if (entry_r == STREAM_W'(STREAM_LEN) && !p1_valid_r && !p2_valid_r && !p3_valid_r &&
              !p4_valid_r && !p5_valid_r && window_step_r == 6'(WINDOW_STEPS) &&
              !w1_valid_r && !w2_valid_r && !w3_valid_r) begin
            state_r <= DEC_SELECT;
          end
        end
        DEC_SELECT: begin
          if (candidate_r != 4'(CANDIDATES)) begin
            candidate_r <= candidate_r + 1'b1;
          end else if (!x1_valid_r && !x2_valid_r && !x3_valid_r) begin
            state_r <= DEC_MERGE;
          end
        end
        DEC_MERGE: state_r <= DEC_CHOOSE;
        default:   state_r <= DEC_IDLE;
      endcase
    end
  end

  // Entry reads: statistics, then the merge-left and merge-up parameters
  function automatic logic [SAO_ENTRY_W-1:0] merge_entry(input jr_sao_t params, input int comp,
                                                         input logic [1:0] index);
    logic [1:0] sao_type;
    logic [1:0] eo_class;
    sao_type = (comp == 0) ? params.type_luma : params.type_chroma;
    eo_class = (comp == 0) ? params.eo_luma : params.eo_chroma;
    if (sao_type == 2'd1) begin
      return SAO_ENTRY_W'(5'(params.band_pos[comp] + 5'(index)));
    end
    return SAO_ENTRY_W'(SAO_BANDS) + SAO_ENTRY_W'({eo_class, index});
  endfunction

  function automatic offset_t merge_offset(input jr_sao_t params, input int comp,
                                           input logic [1:0] index);
    logic [1:0] sao_type;
    sao_type = (comp == 0) ? params.type_luma : params.type_chroma;
    return (sao_type == 2'd0) ? '0 : offset_t'(params.offset[comp][index]);
  endfunction

  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      if (entry_r < STREAM_W'(SAO_ENTRIES)) begin
        o_rd_entry[lane] = SAO_ENTRY_W'(entry_r);
      end else if (entry_r < STREAM_W'(SAO_ENTRIES + 4)) begin
        o_rd_entry[lane] = merge_entry(i_left, lane, entry_r[1:0]);
      end else begin
        o_rd_entry[lane] = merge_entry(i_up, lane, entry_r[1:0]);
      end
    end
  end

  // P1: statistics of the entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= state_r == DEC_STREAM && entry_r != STREAM_W'(STREAM_LEN) && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DEC_STREAM) begin
      p1_entry_r <= entry_r;
      p1_count_r <= i_rd_count;
      for (int lane = 0; lane < 3; lane++) begin
        p1_sum_r[lane] <= $signed(i_rd_sum[lane]);
      end
      for (int lane = 0; lane < 3; lane++) begin
        p1_given_r[lane] <= (entry_r < STREAM_W'(SAO_ENTRIES + 4)) ?
            merge_offset(i_left, lane, entry_r[1:0]) : merge_offset(i_up, lane, entry_r[1:0]);
      end
    end
  end

  // P2: which magnitudes lie below the rounded mean, (2j - 1) * N < 2 * |E|
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_entry_r <= p1_entry_r;
      p2_count_r <= p1_count_r;
      p2_sum_r   <= p1_sum_r;
      p2_given_r <= p1_given_r;
      for (int lane = 0; lane < 3; lane++) begin
        logic [SAO_SUM_W:0] twice_error;
        twice_error = (SAO_SUM_W + 1)'(p1_sum_r[lane] < 0 ? -p1_sum_r[lane] : p1_sum_r[lane]) << 1;
        for (int j = 1; j <= MAX_OFFSET; j++) begin
          p2_below_r[lane][j] <= (SAO_SUM_W + 1)'(MULT_W'(p1_count_r[lane]) * MULT_W'(2 * j - 1)) <
              twice_error;
        end
      end
    end
  end

  // P3: offset and its bins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_entry_r <= p2_entry_r;
      p3_count_r <= p2_count_r;
      p3_sum_r   <= p2_sum_r;
      for (int lane = 0; lane < 3; lane++) begin
        logic [4:0] magnitude;
        logic negative;
        logic positive;
        offset_t offset;
        logic [4:0] size;
        magnitude = '0;
        for (int j = 1; j <= MAX_OFFSET; j++) begin
          if (p2_below_r[lane][j] && 5'(j) <= omax) magnitude = 5'(j);
        end
        negative = p2_sum_r[lane] < 0;
        positive = p2_sum_r[lane] > 0;
        if (p2_entry_r >= STREAM_W'(SAO_ENTRIES)) begin
          offset = p2_given_r[lane];
        end else if (p2_entry_r < STREAM_W'(SAO_BANDS)) begin
          offset = negative ? -offset_t'(magnitude) : offset_t'(magnitude);
        end else if (!p2_entry_r[1]) begin
          offset = positive ? offset_t'(magnitude) : '0;
        end else begin
          offset = negative ? -offset_t'(magnitude) : '0;
        end
        size = offset[5] ? 5'(-offset) : 5'(offset);
        p3_offset_r[lane] <= offset;
        p3_bins_r[lane] <= (size < omax ? BINS_W'(size) + 1'b1 : BINS_W'(omax)) +
            BINS_W'(p2_entry_r < STREAM_W'(SAO_BANDS) && offset != '0);
      end
    end
  end

  // P4, P5: distortion change N * o * o - 2 * o * E
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_valid_r <= 1'b0;
      p5_valid_r <= 1'b0;
    end else begin
      p4_valid_r <= p3_valid_r;
      p5_valid_r <= p4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p3_valid_r) begin
      p4_entry_r  <= p3_entry_r;
      p4_count_r  <= p3_count_r;
      p4_offset_r <= p3_offset_r;
      p4_bins_r   <= p3_bins_r;
      for (int lane = 0; lane < 3; lane++) begin
        p4_square_r[lane] <= 10'(10'(p3_offset_r[lane]) * 10'(p3_offset_r[lane]));
        p4_product_r[lane] <= (SAO_SUM_W + 6)'(p3_offset_r[lane]) * (SAO_SUM_W + 6)'(p3_sum_r[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p4_valid_r) begin
      p5_entry_r  <= p4_entry_r;
      p5_offset_r <= p4_offset_r;
      p5_bins_r   <= p4_bins_r;
      for (int lane = 0; lane < 3; lane++) begin
        p5_dd_r[lane] <= $signed(DD_W'(p4_count_r[lane]) * DD_W'(p4_square_r[lane])) -
            (DD_W'(p4_product_r[lane]) <<< 1);
      end
    end
  end

  // Band window: positions 0 to 28 as their last band arrives, then 29 to 31
  // from the first three bands kept aside
  assign window_in = (p5_valid_r && p5_entry_r < STREAM_W'(SAO_BANDS)) ||
      (window_step_r >= 6'(SAO_BANDS) && window_step_r < 6'(WINDOW_STEPS));

  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      if (window_step_r < 6'(SAO_BANDS)) begin
        window_dd[lane] = p5_dd_r[lane];
        window_bins[lane] = p5_bins_r[lane];
        window_offset[lane] = p5_offset_r[lane];
      end else if (window_step_r[1:0] <= 2'd2) begin
        window_dd[lane] = first_dd_r[lane][window_step_r[1:0]];
        window_bins[lane] = first_bins_r[lane][window_step_r[1:0]];
        window_offset[lane] = first_offset_r[lane][window_step_r[1:0]];
      end else begin
        window_dd[lane] = '0;
        window_bins[lane] = '0;
        window_offset[lane] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_step_r <= '0;
    end else if (state_r == DEC_IDLE) begin
      window_step_r <= '0;
    end else if (window_in) begin
      window_step_r <= window_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_in) begin
      for (int lane = 0; lane < 3; lane++) begin
        recent_dd_r[lane][0]  <= recent_dd_r[lane][1];
        recent_dd_r[lane][1]  <= recent_dd_r[lane][2];
        recent_dd_r[lane][2]  <= window_dd[lane];
        recent_bins_r[lane]   <= {window_bins[lane], recent_bins_r[lane][2:1]};
        recent_offset_r[lane] <= {window_offset[lane], recent_offset_r[lane][2:1]};
        if (window_step_r < 6'd3) begin
          first_dd_r[lane][window_step_r[1:0]] <= window_dd[lane];
          first_bins_r[lane][window_step_r[1:0]] <= window_bins[lane];
          first_offset_r[lane][window_step_r[1:0]] <= window_offset[lane];
        end
      end
    end
  end

  // W1 to W3: cost of each window, then keep the best
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
      w3_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= window_in && window_step_r >= 6'd3;
      w2_valid_r <= w1_valid_r;
      w3_valid_r <= w2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_in) begin
      w1_position_r <= 5'(window_step_r - 6'd3);
      for (int lane = 0; lane < 3; lane++) begin
        w1_dd_r[lane] <= DSUM_W'(recent_dd_r[lane][0]) + DSUM_W'(recent_dd_r[lane][1]) +
            DSUM_W'(recent_dd_r[lane][2]) + DSUM_W'(window_dd[lane]);
        w1_rate_r[lane] <= RATE_W'(5) + RATE_W'(recent_bins_r[lane][0]) +
            RATE_W'(recent_bins_r[lane][1]) + RATE_W'(recent_bins_r[lane][2]) +
            RATE_W'(window_bins[lane]);
        w1_offset_r[lane] <= {window_offset[lane], recent_offset_r[lane]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w1_valid_r) begin
      w2_position_r <= w1_position_r;
      w2_dd_r <= w1_dd_r;
      w2_rate_r <= w1_rate_r;
      w2_offset_r <= w1_offset_r;
      for (int lane = 0; lane < 3; lane++) begin
        w2_shifted_r[lane] <= COST_W'(w1_dd_r[lane]) <<< 8;
        w2_lambda_rate_r[lane] <= COST_W'(i_lambda) * COST_W'(w1_rate_r[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w2_valid_r) begin
      w3_position_r <= w2_position_r;
      w3_dd_r <= w2_dd_r;
      w3_rate_r <= w2_rate_r;
      w3_offset_r <= w2_offset_r;
      for (int lane = 0; lane < 3; lane++) begin
        w3_cost_r[lane] <= w2_shifted_r[lane] + $signed(w2_lambda_rate_r[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_seen_r <= '0;
    end else if (state_r == DEC_IDLE) begin
      band_seen_r <= '0;
    end else if (w3_valid_r) begin
      band_seen_r <= '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w3_valid_r) begin
      for (int lane = 0; lane < 3; lane++) begin
        if (!band_seen_r[lane] || w3_cost_r[lane] < band_cost_r[lane]) begin
          band_cost_r[lane] <= w3_cost_r[lane];
          band_dd_r[lane] <= w3_dd_r[lane];
          band_rate_r[lane] <= w3_rate_r[lane];
          band_position_r[lane] <= w3_position_r;
          band_offset_r[lane] <= w3_offset_r[lane];
        end
      end
    end
  end

  // Edge classes and merge candidates
  always_ff @(posedge i_clk) begin
    if (state_r == DEC_IDLE) begin
      left_dd_r <= '{default: '0};
      up_dd_r   <= '{default: '0};
    end else if (p5_valid_r) begin
      for (int lane = 0; lane < 3; lane++) begin
        if (p5_entry_r >= STREAM_W'(SAO_BANDS) && p5_entry_r < STREAM_W'(SAO_ENTRIES)) begin
          logic [1:0] eo_class;
          eo_class = 2'((p5_entry_r - STREAM_W'(SAO_BANDS)) >> 2);
          class_offset_r[lane][eo_class][p5_entry_r[1:0]] <= p5_offset_r[lane];
          if (p5_entry_r[1:0] == 2'd0) begin
            class_dd_r[lane][eo_class]   <= DSUM_W'(p5_dd_r[lane]);
            class_rate_r[lane][eo_class] <= RATE_W'(p5_bins_r[lane]);
          end else begin
            class_dd_r[lane][eo_class] <= class_dd_r[lane][eo_class] + DSUM_W'(p5_dd_r[lane]);
            class_rate_r[lane][eo_class] <= class_rate_r[lane][eo_class] + RATE_W'(p5_bins_r[lane]);
          end
        end else if (p5_entry_r >= STREAM_W'(SAO_ENTRIES) &&
                     p5_entry_r < STREAM_W'(SAO_ENTRIES + 4)) begin
          left_dd_r[lane] <= left_dd_r[lane] + DSUM_W'(p5_dd_r[lane]);
        end else if (p5_entry_r >= STREAM_W'(SAO_ENTRIES + 4)) begin
          up_dd_r[lane] <= up_dd_r[lane] + DSUM_W'(p5_dd_r[lane]);
        end
      end
    end
  end

  // Candidates: luma off, band, classes 0 to 3, then chroma in the same order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
    end else begin
      x1_valid_r <= state_r == DEC_SELECT && candidate_r != 4'(CANDIDATES) &&
          (candidate_r < 4'd6 ? i_luma_on : i_chroma_on);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DEC_SELECT) begin
      logic [1:0] eo_class;
      eo_class = 2'(candidate_r - (candidate_r < 4'd6 ? 4'd2 : 4'd8));
      x1_candidate_r <= candidate_r;
      case (candidate_r)
        4'd0, 4'd6: begin
          x1_dd_r   <= '0;
          x1_rate_r <= RATE_W'(1);
        end
        4'd1: begin
          x1_dd_r   <= band_dd_r[0];
          x1_rate_r <= RATE_W'(2) + band_rate_r[0];
        end
        4'd2, 4'd3, 4'd4, 4'd5: begin
          x1_dd_r   <= class_dd_r[0][eo_class];
          x1_rate_r <= RATE_W'(4) + class_rate_r[0][eo_class];
        end
        4'd7: begin
          x1_dd_r   <= band_dd_r[1] + band_dd_r[2];
          x1_rate_r <= RATE_W'(2) + band_rate_r[1] + band_rate_r[2];
        end
        default: begin
          x1_dd_r   <= class_dd_r[1][eo_class] + class_dd_r[2][eo_class];
          x1_rate_r <= RATE_W'(4) + class_rate_r[1][eo_class] + class_rate_r[2][eo_class];
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_valid_r <= 1'b0;
      x3_valid_r <= 1'b0;
    end else begin
      x2_valid_r <= x1_valid_r;
      x3_valid_r <= x2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (x1_valid_r) begin
      x2_candidate_r <= x1_candidate_r;
      x2_shifted_r <= COST_W'(x1_dd_r) <<< 8;
      x2_lambda_rate_r <= COST_W'(i_lambda) * COST_W'(x1_rate_r);
    end
    if (x2_valid_r) begin
      x3_candidate_r <= x2_candidate_r;
      x3_cost_r <= x2_shifted_r + $signed(x2_lambda_rate_r);
    end
  end

  // A component the slice leaves off has no syntax and costs nothing
  always_ff @(posedge i_clk) begin
    if (state_r == DEC_IDLE) begin
      luma_seen_r <= 1'b0;
      chroma_seen_r <= 1'b0;
      luma_cost_r <= '0;
      chroma_cost_r <= '0;
      luma_choice_r <= '0;
      chroma_choice_r <= 4'd6;
    end else if (x3_valid_r) begin
      if (x3_candidate_r < 4'd6) begin
        luma_seen_r <= 1'b1;
        if (!luma_seen_r || x3_cost_r < luma_cost_r) begin
          luma_cost_r   <= x3_cost_r;
          luma_choice_r <= x3_candidate_r;
        end
      end else begin
        chroma_seen_r <= 1'b1;
        if (!chroma_seen_r || x3_cost_r < chroma_cost_r) begin
          chroma_cost_r   <= x3_cost_r;
          chroma_choice_r <= x3_candidate_r;
        end
      end
    end
  end

  // Merge costs: the lambda terms are one or two bins, so shifts suffice
  always_ff @(posedge i_clk) begin
    if (state_r == DEC_MERGE) begin
      logic signed [DSUM_W-1:0] left_total;
      logic signed [DSUM_W-1:0] up_total;
      logic [COST_W-1:0] lambda;
      lambda = COST_W'(i_lambda);
      left_total = (i_luma_on ? left_dd_r[0] : '0) +
          (i_chroma_on ? left_dd_r[1] + left_dd_r[2] : '0);
      up_total = (i_luma_on ? up_dd_r[0] : '0) + (i_chroma_on ? up_dd_r[1] + up_dd_r[2] : '0);
      new_cost_r <= luma_cost_r + chroma_cost_r + $signed(
          i_left_avail ? lambda : '0
      ) + $signed(
          i_up_avail ? lambda : '0
      );
      left_cost_r <= (COST_W'(left_total) <<< 8) + $signed(lambda);
      up_cost_r <= (COST_W'(up_total) <<< 8) + $signed(i_left_avail ? lambda << 1 : lambda);
    end
  end

  // Resolved parameters
  always_ff @(posedge i_clk) begin
    if (state_r == DEC_CHOOSE) begin
      logic take_left;
      logic take_up;
      take_left = i_left_avail && left_cost_r <= new_cost_r &&
          (!i_up_avail || left_cost_r <= up_cost_r);
      take_up = !take_left && i_up_avail && up_cost_r <= new_cost_r;
      if (take_left) begin
        o_sao <= i_left;
        o_sao.merge_left <= 1'b1;
        o_sao.merge_up <= 1'b0;
      end else if (take_up) begin
        o_sao <= i_up;
        o_sao.merge_left <= 1'b0;
        o_sao.merge_up <= 1'b1;
      end else begin
        o_sao <= '0;
        if (luma_choice_r == 4'd1) begin
          o_sao.type_luma   <= 2'd1;
          o_sao.band_pos[0] <= band_position_r[0];
          o_sao.offset[0]   <= band_offset_r[0];
        end else if (luma_choice_r >= 4'd2) begin
          o_sao.type_luma <= 2'd2;
          o_sao.eo_luma   <= 2'(luma_choice_r - 4'd2);
          o_sao.offset[0] <= class_offset_r[0][2'(luma_choice_r-4'd2)];
        end
        if (chroma_choice_r == 4'd7) begin
          o_sao.type_chroma <= 2'd1;
          o_sao.band_pos[1] <= band_position_r[1];
          o_sao.band_pos[2] <= band_position_r[2];
          o_sao.offset[1]   <= band_offset_r[1];
          o_sao.offset[2]   <= band_offset_r[2];
        end else if (chroma_choice_r >= 4'd8) begin
          o_sao.type_chroma <= 2'd2;
          o_sao.eo_chroma   <= 2'(chroma_choice_r - 4'd8);
          o_sao.offset[1]   <= class_offset_r[1][2'(chroma_choice_r-4'd8)];
          o_sao.offset[2]   <= class_offset_r[2][2'(chroma_choice_r-4'd8)];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= state_r == DEC_CHOOSE && !i_abort;
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == DEC_IDLE);
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == DEC_SELECT |-> window_step_r == 6'(WINDOW_STEPS));
`endif
endmodule
