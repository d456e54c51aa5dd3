// Deblocking edge filter for one four-line segment per cycle
//
// A segment is four lines of eight samples across an edge (p3 to q3 in
// spatial order). The pipeline derives beta and tc from the two QpY values,
// makes the H.265 luma on/off, strong and side decisions, or the chroma
// decision, and returns the filtered lines with the caller's tag seven cycles
// later.
module jr_lf_edge
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int TAG_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                        i_valid,
    input logic                                        i_chroma,
    input logic        [ QP_W-1:0]                     i_qp_p,
    input logic        [ QP_W-1:0]                     i_qp_q,
    input logic signed [      4:0]                     i_qp_offset,
    input logic signed [      3:0]                     i_beta_offset,
    input logic signed [      3:0]                     i_tc_offset,
    input logic                                        i_ten_bit,
    input logic        [      3:0][7:0][BIT_DEPTH-1:0] i_line,
    input logic        [TAG_W-1:0]                     i_tag,

    output logic                                 o_valid,
    output logic [      3:0][7:0][BIT_DEPTH-1:0] o_line,
    output logic [TAG_W-1:0]                     o_tag
);

  localparam int SW = BIT_DEPTH + 6;
  localparam int STAGES = 7;

  typedef logic [3:0][7:0][BIT_DEPTH-1:0] lines_t;
  typedef logic signed [SW-1:0] diff_t;

  // Stage valid and common fields
  logic [STAGES-1:0] valid_r;
  logic chroma_r[STAGES];
  lines_t line_r[STAGES];
  logic [TAG_W-1:0] tag_r[STAGES];

  logic ten_bit_r;
  logic signed [4:0] qp_offset_r;
  logic signed [3:0] beta_offset_r;
  logic signed [3:0] tc_offset_r;
  logic [QP_W-1:0] qp_p_r;
  logic [QP_W-1:0] qp_q_r;

  // Stage 2: QP average and gradients
  logic [QP_W-1:0] qpl_nxt;
  logic [QP_W-1:0] qpl_r;
  logic signed [7:0] qpi_sum;
  logic signed [7:0] qpi_nxt;
  logic signed [7:0] qpi_r;
  logic [1:0][BIT_DEPTH+1:0] dp_nxt;
  logic [1:0][BIT_DEPTH+1:0] dq_nxt;
  logic [1:0][BIT_DEPTH+1:0] dp_r;
  logic [1:0][BIT_DEPTH+1:0] dq_r;
  logic [1:0][BIT_DEPTH+1:0] side_nxt;
  logic [1:0][BIT_DEPTH+1:0] step_nxt;
  logic [1:0][BIT_DEPTH+1:0] side_r;
  logic [1:0][BIT_DEPTH+1:0] step_r;

  // Stage 3: table indices and decision sums
  logic [5:0] beta_index_nxt;
  logic [5:0] tc_index_nxt;
  logic [5:0] beta_index_r;
  logic [5:0] tc_index_r;
  logic [BIT_DEPTH+3:0] d_nxt;
  logic [BIT_DEPTH+2:0] dp_sum_nxt;
  logic [BIT_DEPTH+2:0] dq_sum_nxt;
  logic [BIT_DEPTH+3:0] d_r;
  logic [BIT_DEPTH+2:0] dp_sum_r;
  logic [BIT_DEPTH+2:0] dq_sum_r;
  logic [1:0][BIT_DEPTH+3:0] dpq2_nxt;
  logic [1:0][BIT_DEPTH+3:0] dpq2_r;
  logic [1:0][BIT_DEPTH+1:0] side3_r;
  logic [1:0][BIT_DEPTH+1:0] step3_r;
  diff_t [3:0] delta_nxt;
  diff_t [3:0] delta_r;
  diff_t [3:0] chroma_delta_nxt;
  diff_t [3:0] chroma_delta_r;

  // Stage 4: beta and tc
  logic [9:0] beta_nxt;
  logic [6:0] tc_nxt;
  logic [9:0] beta_r;
  logic [6:0] tc_r;
  diff_t [3:0] delta4_r;
  diff_t [3:0] chroma_delta4_r;
  logic [BIT_DEPTH+3:0] d4_r;
  logic [BIT_DEPTH+2:0] dp_sum4_r;
  logic [BIT_DEPTH+2:0] dq_sum4_r;
  logic [1:0][BIT_DEPTH+3:0] dpq2_4_r;
  logic [1:0][BIT_DEPTH+1:0] side4_r;
  logic [1:0][BIT_DEPTH+1:0] step4_r;

  // Stage 5: decisions and clipped deltas
  logic filter_nxt;
  logic strong_nxt;
  logic side_p_nxt;
  logic side_q_nxt;
  logic filter_r;
  logic strong_r;
  logic side_p_r;
  logic side_q_r;
  logic [6:0] tc5_r;
  logic [3:0] weak_on_nxt;
  logic [3:0] weak_on_r;
  diff_t [3:0] delta_clip_nxt;
  diff_t [3:0] delta_clip_r;

  // Stage 6: side deltas and strong values
  diff_t [3:0] delta6_r;
  logic [3:0] weak_on6_r;
  logic filter6_r;
  logic strong6_r;
  logic side_p6_r;
  logic side_q6_r;
  diff_t [3:0] delta_p_nxt;
  diff_t [3:0] delta_q_nxt;
  diff_t [3:0] delta_p_r;
  diff_t [3:0] delta_q_r;
  lines_t strong_nxt_line;
  lines_t strong_line_r;

  // Stage 7: filtered lines
  lines_t out_nxt;
  lines_t out_r;

  logic [BIT_DEPTH-1:0] sample_max;

  function automatic diff_t clip_signed(input diff_t value, input diff_t lo, input diff_t hi);
    diff_t result;
    if (value < lo) begin
      result = lo;
    end else if (value > hi) begin
      result = hi;
    end else begin
      result = value;
    end
    return result;
  endfunction

  function automatic logic [BIT_DEPTH-1:0] clip_sample(input diff_t value,
                                                       input logic [BIT_DEPTH-1:0] max);
    logic [BIT_DEPTH-1:0] result;
    if (value < 0) begin
      result = '0;
    end else if (value > $signed({{(SW - BIT_DEPTH) {1'b0}}, max})) begin
      result = max;
    end else begin
      result = value[BIT_DEPTH-1:0];
    end
    return result;
  endfunction

  function automatic diff_t s(input logic [BIT_DEPTH-1:0] value);
    return $signed({{(SW - BIT_DEPTH) {1'b0}}, value});
  endfunction

  // Differences here fit in BIT_DEPTH + 2 signed bits
  function automatic logic [BIT_DEPTH+1:0] abs_diff(input logic signed [BIT_DEPTH+1:0] value);
    return (value < 0) ? -value : value;
  endfunction

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Per-segment fields along the pipeline
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      chroma_r[0] <= i_chroma;
      line_r[0] <= i_line;
      tag_r[0] <= i_tag;
      qp_p_r <= i_qp_p;
      qp_q_r <= i_qp_q;
      qp_offset_r <= i_qp_offset;
      beta_offset_r <= i_beta_offset;
      tc_offset_r <= i_tc_offset;
      ten_bit_r <= i_ten_bit;
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_carry
    always_ff @(posedge i_clk) begin
      if (valid_r[stage-1]) begin
        chroma_r[stage] <= chroma_r[stage-1];
        line_r[stage] <= line_r[stage-1];
        tag_r[stage] <= tag_r[stage-1];
      end
    end
  end

  assign sample_max = (BIT_DEPTH > 8 && ten_bit_r) ? '1 : BIT_DEPTH'(8'hff);

  // Stage 1 to 2: QP average, second differences, side and step terms
  assign qpl_nxt = QP_W'((7'(qp_p_r) + 7'(qp_q_r) + 7'd1) >> 1);
  assign qpi_sum = 8'($signed({2'b00, qpl_nxt})) + 8'(qp_offset_r);

  // qPi is limited to 0..57 before table 8-10, as the reference decoder does. QP 51 with a
  // chroma offset above 6 would otherwise map to a QpC above 51.
  always_comb begin
    if (qpi_sum < 8'sd0) begin
      qpi_nxt = 8'sd0;
    end else if (qpi_sum > 8'sd57) begin
      qpi_nxt = 8'sd57;
    end else begin
      qpi_nxt = qpi_sum;
    end
  end

  // Decisions look at lines 0 and 3 only
  always_comb begin
    for (int n = 0; n < 2; n++) begin
      dp_nxt[n] = abs_diff((BIT_DEPTH + 2)'(s(line_r[0][3*n][1]) - (s(line_r[0][3*n][2]) <<< 1) +
                                            s(line_r[0][3*n][3])));
      dq_nxt[n] = abs_diff((BIT_DEPTH + 2)'(s(line_r[0][3*n][4]) - (s(line_r[0][3*n][5]) <<< 1) +
                                            s(line_r[0][3*n][6])));
      side_nxt[n] = abs_diff((BIT_DEPTH + 2)'(s(line_r[0][3*n][0]) - s(line_r[0][3*n][3]))) +
          abs_diff((BIT_DEPTH + 2)'(s(line_r[0][3*n][4]) - s(line_r[0][3*n][7])));
      step_nxt[n] = abs_diff((BIT_DEPTH + 2)'(s(line_r[0][3*n][3]) - s(line_r[0][3*n][4])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      qpl_r  <= qpl_nxt;
      qpi_r  <= qpi_nxt;
      dp_r   <= dp_nxt;
      dq_r   <= dq_nxt;
      side_r <= side_nxt;
      step_r <= step_nxt;
    end
  end

  // Stage 2 to 3: table indices, activity sums, raw deltas
  always_comb begin
    logic signed [7:0] qpc;
    logic signed [8:0] qp_table;
    qpc = chroma_qp(qpi_r);
    qp_table = chroma_r[1] ? 9'(qpc) : 9'($signed({3'b000, qpl_r}));
    beta_index_nxt = clip_index(9'($signed({3'b000, qpl_r})) + 9'(2 * beta_offset_r), 6'd51);
    tc_index_nxt = clip_index(qp_table + 9'sd2 + 9'(2 * tc_offset_r), 6'd53);
  end

  always_comb begin
    dp_sum_nxt = (BIT_DEPTH + 3)'(dp_r[0]) + (BIT_DEPTH + 3)'(dp_r[1]);
    dq_sum_nxt = (BIT_DEPTH + 3)'(dq_r[0]) + (BIT_DEPTH + 3)'(dq_r[1]);
    d_nxt = (BIT_DEPTH + 4)'(dp_sum_nxt) + (BIT_DEPTH + 4)'(dq_sum_nxt);
    dpq2_nxt[0] = ((BIT_DEPTH + 4)'(dp_r[0]) + (BIT_DEPTH + 4)'(dq_r[0])) << 1;
    dpq2_nxt[1] = ((BIT_DEPTH + 4)'(dp_r[1]) + (BIT_DEPTH + 4)'(dq_r[1])) << 1;
    for (int k = 0; k < 4; k++) begin
      delta_nxt[k] = (9 * (s(line_r[1][k][4]) - s(line_r[1][k][3])) -
                      3 * (s(line_r[1][k][5]) - s(line_r[1][k][2])) + 8) >>> 4;
      chroma_delta_nxt[k] = (4 * (s(line_r[1][k][4]) - s(line_r[1][k][3])) + s(line_r[1][k][2]) -
                             s(line_r[1][k][5]) + 4) >>> 3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      beta_index_r <= beta_index_nxt;
      tc_index_r <= tc_index_nxt;
      d_r <= d_nxt;
      dp_sum_r <= dp_sum_nxt;
      dq_sum_r <= dq_sum_nxt;
      dpq2_r <= dpq2_nxt;
      side3_r <= side_r;
      step3_r <= step_r;
      delta_r <= delta_nxt;
      chroma_delta_r <= chroma_delta_nxt;
    end
  end

  // Stage 3 to 4: beta and tc scaled to the bit depth
  always_comb begin
    beta_nxt = 10'(beta_prime(beta_index_r));
    tc_nxt   = 7'(tc_prime(tc_index_r));
    if (BIT_DEPTH > 8 && ten_bit_r) begin
      beta_nxt = beta_nxt << 2;
      tc_nxt   = tc_nxt << 2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      beta_r <= beta_nxt;
      tc_r <= tc_nxt;
      d4_r <= d_r;
      dp_sum4_r <= dp_sum_r;
      dq_sum4_r <= dq_sum_r;
      dpq2_4_r <= dpq2_r;
      side4_r <= side3_r;
      step4_r <= step3_r;
      delta4_r <= delta_r;
      chroma_delta4_r <= chroma_delta_r;
    end
  end

  // Stage 4 to 5: decisions, clipped deltas
  always_comb begin
    logic [1:0] sam;
    logic [10:0] side_limit;
    logic [8:0] five_tc;
    diff_t tc_s;
    diff_t ten_tc;
    diff_t magnitude;
    five_tc = (9'(tc_r) * 9'd5 + 9'd1) >> 1;
    side_limit = (11'(beta_r) + 11'(beta_r >> 1)) >> 3;
    for (int n = 0; n < 2; n++) begin
      sam[n] = (dpq2_4_r[n] < (BIT_DEPTH + 4)'(beta_r >> 2)) &&
          ((BIT_DEPTH + 2)'(side4_r[n]) < (BIT_DEPTH + 2)'(beta_r >> 3)) &&
          ((BIT_DEPTH + 2)'(step4_r[n]) < (BIT_DEPTH + 2)'(five_tc));
    end
    filter_nxt = d4_r < (BIT_DEPTH + 4)'(beta_r);
    strong_nxt = &sam;
    side_p_nxt = dp_sum4_r < (BIT_DEPTH + 3)'(side_limit);
    side_q_nxt = dq_sum4_r < (BIT_DEPTH + 3)'(side_limit);
    tc_s = diff_t'(tc_r);
    ten_tc = diff_t'(tc_r) * 10;
    for (int k = 0; k < 4; k++) begin
      magnitude = (delta4_r[k] < 0) ? -delta4_r[k] : delta4_r[k];
      weak_on_nxt[k] = magnitude < ten_tc;
      if (chroma_r[3]) begin
        delta_clip_nxt[k] = clip_signed(chroma_delta4_r[k], -tc_s, tc_s);
      end else begin
        delta_clip_nxt[k] = clip_signed(delta4_r[k], -tc_s, tc_s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      filter_r <= filter_nxt;
      strong_r <= strong_nxt;
      side_p_r <= side_p_nxt;
      side_q_r <= side_q_nxt;
      tc5_r <= tc_r;
      weak_on_r <= weak_on_nxt;
      delta_clip_r <= delta_clip_nxt;
    end
  end

  // Stage 5 to 6: side deltas and strong filter values
  always_comb begin
    diff_t half_tc;
    diff_t two_tc;
    diff_t p0;
    diff_t p1;
    diff_t p2;
    diff_t p3;
    diff_t q0;
    diff_t q1;
    diff_t q2;
    diff_t q3;
    half_tc = diff_t'(tc5_r[6:1]);
    two_tc = diff_t'(tc5_r) * 2;
    strong_nxt_line = line_r[4];
    for (int k = 0; k < 4; k++) begin
      p3 = s(line_r[4][k][0]);
      p2 = s(line_r[4][k][1]);
      p1 = s(line_r[4][k][2]);
      p0 = s(line_r[4][k][3]);
      q0 = s(line_r[4][k][4]);
      q1 = s(line_r[4][k][5]);
      q2 = s(line_r[4][k][6]);
      q3 = s(line_r[4][k][7]);
      delta_p_nxt[k] =
          clip_signed((((p2 + p0 + 1) >>> 1) - p1 + delta_clip_r[k]) >>> 1, -half_tc, half_tc);
      delta_q_nxt[k] =
          clip_signed((((q2 + q0 + 1) >>> 1) - q1 - delta_clip_r[k]) >>> 1, -half_tc, half_tc);
      strong_nxt_line[k][3] = BIT_DEPTH
          '(clip_signed((p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >>> 3, p0 - two_tc, p0 + two_tc));
      strong_nxt_line[k][2] =
          BIT_DEPTH'(clip_signed((p2 + p1 + p0 + q0 + 2) >>> 2, p1 - two_tc, p1 + two_tc));
      strong_nxt_line[k][1] = BIT_DEPTH
          '(clip_signed((2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >>> 3, p2 - two_tc, p2 + two_tc));
      strong_nxt_line[k][4] = BIT_DEPTH
          '(clip_signed((p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >>> 3, q0 - two_tc, q0 + two_tc));
      strong_nxt_line[k][5] =
          BIT_DEPTH'(clip_signed((p0 + q0 + q1 + q2 + 2) >>> 2, q1 - two_tc, q1 + two_tc));
      strong_nxt_line[k][6] = BIT_DEPTH
          '(clip_signed((p0 + q0 + q1 + 3 * q2 + 2 * q3 + 4) >>> 3, q2 - two_tc, q2 + two_tc));
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      delta6_r <= delta_clip_r;
      weak_on6_r <= weak_on_r;
      filter6_r <= filter_r;
      strong6_r <= strong_r;
      side_p6_r <= side_p_r;
      side_q6_r <= side_q_r;
      delta_p_r <= delta_p_nxt;
      delta_q_r <= delta_q_nxt;
      strong_line_r <= strong_nxt_line;
    end
  end

  // Stage 6 to 7: select the filtered samples
  always_comb begin
    out_nxt = line_r[5];
    for (int k = 0; k < 4; k++) begin
      if (chroma_r[5]) begin
        out_nxt[k][3] = clip_sample(s(line_r[5][k][3]) + delta6_r[k], sample_max);
        out_nxt[k][4] = clip_sample(s(line_r[5][k][4]) - delta6_r[k], sample_max);
      end else if (filter6_r && strong6_r) begin
        out_nxt[k] = strong_line_r[k];
      end else if (filter6_r && weak_on6_r[k]) begin
        out_nxt[k][3] = clip_sample(s(line_r[5][k][3]) + delta6_r[k], sample_max);
        out_nxt[k][4] = clip_sample(s(line_r[5][k][4]) - delta6_r[k], sample_max);
        if (side_p6_r) begin
          out_nxt[k][2] = clip_sample(s(line_r[5][k][2]) + delta_p_r[k], sample_max);
        end
        if (side_q6_r) begin
          out_nxt[k][5] = clip_sample(s(line_r[5][k][5]) + delta_q_r[k], sample_max);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      out_r <= out_nxt;
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_line  = out_r;
  assign o_tag   = tag_r[STAGES-1];

`ifndef SYNTHESIS
  a_tc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> tc_r <= 7'd96);
  a_beta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> beta_r <= 10'd256);
`endif
endmodule
