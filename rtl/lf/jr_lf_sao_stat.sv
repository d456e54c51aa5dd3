// SAO statistics: counts and error sums per band and edge category
//
// Each valid cycle brings a 4x8 group of deblocked samples with a one-sample
// ring of neighbours, its source samples and which samples and neighbours
// count. We classify the group, sum it per band and category over each row,
// add the rows, and add the total into the accumulators of its component.
// Each lane reads its own component's accumulators by entry: bands 0 to 31,
// then class k and category c at 32 + 4k + c - 1.
module jr_lf_sao_stat
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_ten_bit,

    input  logic                           i_valid,
    input  logic [1:0]                     i_comp,
    input  logic [5:0][9:0][BIT_DEPTH-1:0] i_dbk,
    input  logic [3:0][7:0][BIT_DEPTH-1:0] i_src,
    input  logic [3:0]                     i_row_in,
    input  logic [7:0]                     i_col_in,
    input  logic [3:0]                     i_up_ok,
    input  logic [3:0]                     i_down_ok,
    input  logic [7:0]                     i_left_ok,
    input  logic [7:0]                     i_right_ok,
    output logic                           o_busy,

    input  logic [2:0][SAO_ENTRY_W-1:0] i_rd_entry,
    output logic [2:0][SAO_COUNT_W-1:0] o_rd_count,
    output logic [2:0][  SAO_SUM_W-1:0] o_rd_sum
);

  localparam int ERR_W = BIT_DEPTH + 1;
  localparam int ROW_SUM_W = ERR_W + 3;
  localparam int GROUP_SUM_W = ERR_W + 5;

  // Classified samples
  logic s1_valid_r;
  logic [1:0] s1_comp_r;
  logic [3:0][7:0] s1_count_r;
  logic [3:0][7:0][4:0] s1_band_r;
  logic [3:0][7:0][3:0][2:0] s1_cat_r;
  logic [3:0][7:0][ERR_W-1:0] s1_err_r;

  // Row sums per entry
  logic s2_valid_r;
  logic [1:0] s2_comp_r;
  logic [3:0][SAO_ENTRIES-1:0][3:0] s2_count_r;
  logic [3:0][SAO_ENTRIES-1:0][ROW_SUM_W-1:0] s2_sum_r;

  // Group sums per entry
  logic s3_valid_r;
  logic [1:0] s3_comp_r;
  logic [SAO_ENTRIES-1:0][5:0] s3_count_r;
  logic [SAO_ENTRIES-1:0][GROUP_SUM_W-1:0] s3_sum_r;

  // Accumulators
  logic [2:0][SAO_ENTRIES-1:0][SAO_COUNT_W-1:0] count_r;
  logic [2:0][SAO_ENTRIES-1:0][SAO_SUM_W-1:0] sum_r;

  function automatic logic [2:0] edge_category(input logic [BIT_DEPTH-1:0] sample,
                                               input logic [BIT_DEPTH-1:0] first,
                                               input logic [BIT_DEPTH-1:0] second);
    logic [2:0] index;
    index = 3'd2;
    if (sample < first) index = index - 3'd1;
    if (sample > first) index = index + 3'd1;
    if (sample < second) index = index - 3'd1;
    if (sample > second) index = index + 3'd1;
    case (index)
      3'd0: return 3'd1;
      3'd1: return 3'd2;
      3'd2: return 3'd0;
      default: return index;
    endcase
  endfunction

  // Classify
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_comp_r <= i_comp;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 8; c++) begin
          logic [BIT_DEPTH-1:0] d;
          logic horizontal_ok;
          logic vertical_ok;
          d = i_dbk[r+1][c+1];
          horizontal_ok = i_left_ok[c] && i_right_ok[c];
          vertical_ok = i_up_ok[r] && i_down_ok[r];
          s1_count_r[r][c] <= i_row_in[r] && i_col_in[c];
          s1_band_r[r][c] <= i_ten_bit ? 5'(d >> (BIT_DEPTH - 5)) : 5'(d >> 3);
          s1_err_r[r][c] <= ERR_W'(i_src[r][c]) - ERR_W'(d);
          s1_cat_r[r][c][0] <= horizontal_ok ? edge_category(
              d, i_dbk[r+1][c], i_dbk[r+1][c+2]
          ) : 3'd0;
          s1_cat_r[r][c][1] <= vertical_ok ? edge_category(
              d, i_dbk[r][c+1], i_dbk[r+2][c+1]
          ) : 3'd0;
          s1_cat_r[r][c][2] <= (horizontal_ok && vertical_ok) ? edge_category(
              d, i_dbk[r][c], i_dbk[r+2][c+2]
          ) : 3'd0;
          s1_cat_r[r][c][3] <= (horizontal_ok && vertical_ok) ? edge_category(
              d, i_dbk[r][c+2], i_dbk[r+2][c]
          ) : 3'd0;
        end
      end
    end
  end

  // Row sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_comp_r <= s1_comp_r;
      for (int r = 0; r < 4; r++) begin
        for (int e = 0; e < SAO_ENTRIES; e++) begin
          logic [3:0] count;
          logic signed [ROW_SUM_W-1:0] sum;
          count = '0;
          sum   = '0;
          for (int c = 0; c < 8; c++) begin
            logic hit;
            if (e < SAO_BANDS) begin
              hit = s1_band_r[r][c] == 5'(e);
            end else begin
              hit = s1_cat_r[r][c][(e-SAO_BANDS)/4] == 3'((e - SAO_BANDS) % 4 + 1);
            end
            if (hit && s1_count_r[r][c]) begin
              count = count + 4'd1;
              sum   = sum + ROW_SUM_W'($signed(s1_err_r[r][c]));
            end
          end
          s2_count_r[r][e] <= count;
          s2_sum_r[r][e]   <= sum;
        end
      end
    end
  end

  // Group sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_comp_r <= s2_comp_r;
      for (int e = 0; e < SAO_ENTRIES; e++) begin
        s3_count_r[e] <= 6'(s2_count_r[0][e]) + 6'(s2_count_r[1][e]) + 6'(s2_count_r[2][e]) +
            6'(s2_count_r[3][e]);
        s3_sum_r[e] <= GROUP_SUM_W'($signed(
            s2_sum_r[0][e]
        )) + GROUP_SUM_W'($signed(
            s2_sum_r[1][e]
        )) + GROUP_SUM_W'($signed(
            s2_sum_r[2][e]
        )) + GROUP_SUM_W'($signed(
            s2_sum_r[3][e]
        ));
      end
    end
  end

  // Accumulate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      sum_r   <= '0;
    end else if (i_clear) begin
      count_r <= '0;
      sum_r   <= '0;
    end else if (s3_valid_r) begin
      if (s3_comp_r <= COMP_CR) begin
        for (int e = 0; e < SAO_ENTRIES; e++) begin
          count_r[s3_comp_r][e] <= count_r[s3_comp_r][e] + SAO_COUNT_W'(s3_count_r[e]);
          sum_r[s3_comp_r][e]   <= sum_r[s3_comp_r][e] + SAO_SUM_W'($signed(s3_sum_r[e]));
        end
      end
    end
  end

  assign o_busy = s1_valid_r || s2_valid_r || s3_valid_r;

  // Lane reads
  always_comb begin
    for (int lane = 0; lane < 3; lane++) begin
      o_rd_count[lane] = '0;
      o_rd_sum[lane]   = '0;
      for (int e = 0; e < SAO_ENTRIES; e++) begin
        if (i_rd_entry[lane] == SAO_ENTRY_W'(e)) begin
          o_rd_count[lane] = count_r[lane][e];
          o_rd_sum[lane]   = sum_r[lane][e];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_no_clear_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !o_busy && !i_valid);
  a_component :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_comp != 2'd3);
`endif
endmodule
