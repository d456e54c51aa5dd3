// Direct 4x4 transform in two stages of four-tap sums, for TUs that find the
// separable passes empty. The forward flavour turns a residual block into
// coefficients, the inverse one turns scaled levels into the residual, with
// the rounding, clipping and transform skip of the passes it replaces.
module jr_xfm_fast4
  import jr_pkg::*;
  import jr_xfm_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int BIT_DEPTH = 10,
    parameter int IN_W = 16,
    parameter int MID_W = 18,
    parameter int OUT_W = 20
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
  localparam int SUM_W = 40;

  logic        [ 3:0]            bd;
  logic signed [15:0][MID_W-1:0] mid_nxt;
  logic                          mid_valid_r;
  jr_blk_cmd_t                   mid_cmd_r;
  logic                          mid_dst_r;
  logic signed [15:0][MID_W-1:0] mid_r;
  logic signed [15:0][OUT_W-1:0] out_nxt;
  logic                          out_valid_r;
  jr_blk_cmd_t                   out_cmd_r;
  logic signed [15:0][OUT_W-1:0] out_r;

  assign bd = bit_depth(i_cfg.fmt_p010, BIT_DEPTH);

  // First stage: rows forward, columns inverse
  always_comb begin
    logic dst;
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] round;
    logic [4:0] shift;
    logic signed [IN_W-1:0] sample;
    dst   = use_dst(i_cmd.comp, i_cmd.log2_size, i_cmd.ts);
    shift = INVERSE ? 5'd7 : 5'd1 + 5'(bd) - 5'd8;
    round = 1;
    round = round <<< (shift - 5'd1);
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        sum = round;
        for (int t = 0; t < 4; t++) begin
          if (INVERSE) begin
            sample = i_data[t*4+c];
            sum = sum + SUM_W'(sample) * SUM_W'(xfm_coef(3'd2, dst, 5'(t), 5'(r)));
          end else begin
            sample = i_data[r*4+t];
            sum = sum + SUM_W'(sample) * SUM_W'(xfm_coef(3'd2, dst, 5'(c), 5'(t)));
          end
        end
        sum = sum >>> shift;
        if (INVERSE) begin
          if (sum > 32767) begin
            sum = 32767;
          end else if (sum < -32768) begin
            sum = -32768;
          end
        end
        if (i_cmd.ts) begin
          sample = i_data[r*4+c];
          sum = SUM_W'(sample);
        end
        mid_nxt[r*4+c] = MID_W'(sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r <= 1'b0;
    end else begin
      mid_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mid_cmd_r <= i_cmd;
      mid_dst_r <= use_dst(i_cmd.comp, i_cmd.log2_size, i_cmd.ts);
      mid_r     <= mid_nxt;
    end
  end

  // Second stage: columns forward, rows inverse. Both the DCT and the DST
  // sums are formed with fixed coefficients, and the registered DST choice
  // picks one of them at the end.
  always_comb begin
    logic signed [1:0][SUM_W-1:0] kind_sum;
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] round;
    logic [4:0] shift;
    logic signed [MID_W-1:0] sample;
    shift = INVERSE ? 5'd20 - 5'(bd) : 5'd8;
    round = 1;
    round = round <<< (shift - 5'd1);
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        for (int kind = 0; kind < 2; kind++) begin
          kind_sum[kind] = round;
          for (int t = 0; t < 4; t++) begin
            if (INVERSE) begin
              sample = mid_r[r*4+t];
              kind_sum[kind] = kind_sum[kind] +
                  SUM_W'(sample) * SUM_W'(xfm_coef(3'd2, 1'(kind), 5'(t), 5'(c)));
            end else begin
              sample = mid_r[t*4+c];
              kind_sum[kind] = kind_sum[kind] +
                  SUM_W'(sample) * SUM_W'(xfm_coef(3'd2, 1'(kind), 5'(r), 5'(t)));
            end
          end
        end
        sum = mid_dst_r ? kind_sum[1] : kind_sum[0];
        sample = mid_r[r*4+c];
        if (mid_cmd_r.ts) begin
          if (INVERSE) begin
            sum = ((SUM_W'(sample) <<< 7) + round) >>> shift;
          end else begin
            sum = SUM_W'(sample) <<< (5'd13 - 5'(bd));
          end
        end else begin
          sum = sum >>> shift;
        end
        out_nxt[r*4+c] = OUT_W'(sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= mid_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mid_valid_r) begin
      out_cmd_r <= mid_cmd_r;
    end
  end

  // The forward flavour clears its coefficients between blocks, for the
  // quantizer's OR with the column pass
  if (INVERSE) begin : g_hold
    always_ff @(posedge i_clk) begin
      if (mid_valid_r) begin
        out_r <= out_nxt;
      end
    end
  end else begin : g_clear
    always_ff @(posedge i_clk) begin
      out_r <= mid_valid_r ? out_nxt : '0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_cmd   = out_cmd_r;
  assign o_data  = out_r;
  assign o_idle  = !mid_valid_r && !out_valid_r;

  // Only a few job fields are used here
  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

`ifndef SYNTHESIS
  a_only_4x4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_cmd.log2_size == 3'd2);
`endif

endmodule
