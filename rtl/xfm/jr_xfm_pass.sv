// One separable pass of the 2D transform, 16 samples per cycle. Blocks of a
// TU are queued in a ring. A row pass starts once a whole strip of 4 rows is
// in the ring and produces one 4x4 block per cycle, the 4 rows times 4 output
// indices. A column pass waits for the whole TU and then produces its blocks
// in raster order, each from a column group of 4 columns. The ring absorbs
// the backlog when a smaller TU follows a larger one, so order is kept.
module jr_xfm_pass
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter int PASS = PASS_FWD_ROW,
    parameter int BIT_DEPTH = 10,
    parameter int IN_W = 16,
    parameter int OUT_W = 16,
    parameter int DEPTH = 32
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    input logic                         i_valid,
    input jr_blk_cmd_t                  i_cmd,
    input logic signed [15:0][IN_W-1:0] i_data,

    output logic                          o_valid,
    output jr_blk_cmd_t                   o_cmd,
    output logic signed [15:0][OUT_W-1:0] o_data,

    output logic o_idle
);
  localparam bit COLUMN = (PASS == PASS_FWD_COL) || (PASS == PASS_INV_COL);
  localparam bit INVERSE = (PASS == PASS_INV_COL) || (PASS == PASS_INV_ROW);
  localparam int AW = $clog2(DEPTH);
  localparam int CMD_W = $bits(jr_blk_cmd_t);
  localparam int SIDE_W = CMD_W + 16 * IN_W;

  // Ring of queued blocks
  logic signed [ DEPTH-1:0][        15:0][      IN_W-1:0] ring_data_r;
  jr_blk_cmd_t [ DEPTH-1:0]                               ring_cmd_r;
  logic        [    AW-1:0]                               wr_ptr_r;
  logic        [    AW-1:0]                               rd_ptr_r;
  logic        [      AW:0]                               count_r;
  logic        [      AW:0]                               count_nxt;

  // Job state
  logic                                                   active_r;
  logic        [       5:0]                               step_r;
  logic        [       6:0]                               len_r;
  logic        [       2:0]                               log2n_r;
  logic                                                   job_last;
  logic        [       6:0]                               pop;
  logic        [    AW-1:0]                               head;
  logic        [    AW+1:0]                               avail;
  logic        [       2:0]                               head_log2n;
  logic        [       6:0]                               need;
  logic                                                   start;

  // Read side
  logic        [       2:0]                               step_i;
  logic        [       2:0]                               step_j;
  logic        [       2:0]                               group;
  logic                                                   dst;
  jr_blk_cmd_t                                            rd_cmd;
  logic signed [       3:0][XFM_TAPS-1:0][      IN_W-1:0] mat_data;
  logic signed [       3:0][XFM_TAPS-1:0][XFM_COEF_W-1:0] mat_coef;
  logic        [SIDE_W-1:0]                               mat_side;

  logic                                                   sum_valid;
  logic signed [       3:0][         3:0][ XFM_ACC_W-1:0] sum;
  logic        [SIDE_W-1:0]                               sum_side;
  logic                                                   mat_busy;

  jr_blk_cmd_t                                            fin_cmd;
  logic signed [      15:0][    IN_W-1:0]                 fin_raw;
  logic        [       3:0]                               bd;
  logic signed [      15:0][   OUT_W-1:0]                 out_nxt;
  logic                                                   out_valid_r;
  jr_blk_cmd_t                                            out_cmd_r;
  logic signed [      15:0][   OUT_W-1:0]                 out_data_r;

  // Ring write
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      ring_data_r[wr_ptr_r] <= i_data;
      ring_cmd_r[wr_ptr_r]  <= i_cmd;
    end
  end

  // Job start
  always_comb begin
    job_last = active_r && ({1'b0, step_r} == len_r - 7'd1);
    pop      = job_last ? len_r : 7'd0;
    head     = rd_ptr_r + AW'(pop);
    avail    = {1'b0, count_r} + (AW + 2)'(i_valid) - (AW + 2)'(pop);
    if (count_r == (AW + 1)'(pop)) begin
      head_log2n = i_cmd.log2_size;
    end else begin
      head_log2n = ring_cmd_r[head].log2_size;
    end
    if (COLUMN) begin
      need = 7'd1 << (2 * (head_log2n - 3'd2));
    end else begin
      need = 7'd1 << (head_log2n - 3'd2);
    end
    start     = (!active_r || job_last) && avail != '0 && avail >= (AW + 2)'(need);
    count_nxt = (AW + 1)'(avail);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      active_r <= 1'b0;
      step_r   <= '0;
      len_r    <= '0;
      log2n_r  <= 3'd2;
    end else begin
      if (i_valid) begin
        wr_ptr_r <= wr_ptr_r + AW'(1);
      end
      if (i_valid || job_last) begin
        count_r <= count_nxt;
      end
      if (start) begin
        active_r <= 1'b1;
        step_r   <= '0;
        len_r    <= need;
        log2n_r  <= head_log2n;
        rd_ptr_r <= head;
      end else if (job_last) begin
        active_r <= 1'b0;
        rd_ptr_r <= head;
      end else if (active_r) begin
        step_r <= step_r + 6'd1;
      end
    end
  end

  // Operand gather and coefficient selection
  always_comb begin
    step_i = 3'((step_r >> (log2n_r - 3'd2)));
    step_j = 3'(step_r & ((6'd1 << (log2n_r - 3'd2)) - 6'd1));
    group  = COLUMN ? step_i : step_r[2:0];
    rd_cmd = ring_cmd_r[rd_ptr_r+AW'(step_r)];
    for (int e = 0; e < 8; e++) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          if (COLUMN) begin
            mat_data[c][e*4+r] = ring_data_r[rd_ptr_r+AW'(e<<(log2n_r-3'd2))+AW'(step_j)][r*4+c];
          end else begin
            mat_data[r][e*4+c] = ring_data_r[rd_ptr_r+AW'(e)][r*4+c];
          end
        end
      end
    end
    dst = use_dst(rd_cmd.comp, rd_cmd.log2_size, rd_cmd.ts);
    for (int out = 0; out < 4; out++) begin
      for (int tap = 0; tap < XFM_TAPS; tap++) begin
        if (tap >= (1 << log2n_r)) begin
          mat_coef[out][tap] = '0;
        end else if (INVERSE) begin
          mat_coef[out][tap] = xfm_coef(log2n_r, dst, 5'(tap), {group, 2'(out)});
        end else begin
          mat_coef[out][tap] = xfm_coef(log2n_r, dst, {group, 2'(out)}, 5'(tap));
        end
      end
    end
    mat_side = {rd_cmd, ring_data_r[rd_ptr_r]};
  end

  jr_xfm_mat #(
      .IN_W  (IN_W),
      .SIDE_W(SIDE_W)
  ) u_mat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(active_r),
      .i_data (mat_data),
      .i_coef (mat_coef),
      .i_side (mat_side),
      .o_valid(sum_valid),
      .o_sum  (sum),
      .o_side (sum_side),
      .o_busy (mat_busy)
  );

  // Rounding, shifts and clipping of the pass
  always_comb begin
    logic signed [XFM_ACC_W+8:0] value;
    logic signed [XFM_ACC_W+8:0] round;
    logic signed [XFM_ACC_W+8:0] raw;
    logic signed [XFM_ACC_W-1:0] acc;
    logic signed [IN_W-1:0] raw_in;
    logic [4:0] shift;
    fin_cmd = jr_blk_cmd_t'(sum_side[SIDE_W-1-:CMD_W]);
    fin_raw = sum_side[16*IN_W-1:0];
    bd      = bit_depth(i_cfg.fmt_p010, BIT_DEPTH);
    case (PASS)
      PASS_FWD_ROW: shift = 5'(fin_cmd.log2_size) - 5'd1 + 5'(bd) - 5'd8;
      PASS_FWD_COL: shift = 5'(fin_cmd.log2_size) + 5'd6;
      PASS_INV_COL: shift = 5'd7;
      default: shift = 5'd20 - 5'(bd);
    endcase
    round = 1;
    round = round <<< (shift - 5'd1);
    for (int e = 0; e < 16; e++) begin
      if (COLUMN) begin
        acc = sum[e%4][e/4];
      end else begin
        acc = sum[e/4][e%4];
      end
      raw_in = fin_raw[e];
      raw    = (XFM_ACC_W + 9)'(raw_in);
      value  = (XFM_ACC_W + 9)'(acc);
      case (PASS)
        PASS_FWD_ROW: begin
          value = fin_cmd.ts ? raw : (value + round) >>> shift;
        end
        PASS_FWD_COL: begin
          value = fin_cmd.ts ? raw <<< (5'd13 - 5'(bd)) : (value + round) >>> shift;
        end
        PASS_INV_COL: begin
          value = (value + round) >>> shift;
          if (value > 32767) begin
            value = 32767;
          end else if (value < -32768) begin
            value = -32768;
          end
          if (fin_cmd.ts) begin
            value = raw;
          end
        end
        default: begin
          if (fin_cmd.ts) begin
            value = raw <<< 7;
          end
          value = (value + round) >>> shift;
        end
      endcase
      out_nxt[e] = OUT_W'(value);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= sum_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid) begin
      out_cmd_r  <= fin_cmd;
      out_data_r <= out_nxt;
    end
  end

  assign o_valid = out_valid_r;
  assign o_cmd   = out_cmd_r;
  assign o_data  = out_data_r;
  assign o_idle  = count_r == '0 && !active_r && !mat_busy && !out_valid_r;

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_nxt <= (AW + 1)'(DEPTH));
  a_job_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> count_r >= (AW + 1)'(len_r));
`endif

endmodule
