// Recon write-back: staged window rows to AXI4 write bursts
//
// The caller fills a staging buffer of four sample rows one 4x4 block at a
// time (chroma blocks interleave Cb and Cr), then hands over the row
// addresses. Each enabled row becomes one INCR burst, or two where it crosses
// a 4 KB boundary, with byte strobes on the unaligned ends. Samples leave as
// bytes (NV12) or as 16-bit words with the value in bits 15:6 (P010).
module jr_lf_wb
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_frame_start,
    input logic i_p010,

    // Staging fill
    input logic                                i_blk_valid,
    input logic [BLK_IDX_W-1:0]                i_blk_pos,
    input logic [          1:0]                i_blk_comp,
    input logic [         15:0][BIT_DEPTH-1:0] i_blk,

    // Rows of the staged block row
    input  logic                  i_rows_valid,
    output logic                  o_rows_ready,
    input  logic [           3:0] i_rows_en,
    input  logic [AXI_ADDR_W-1:0] i_rows_addr,
    input  logic [          15:0] i_rows_stride,
    input  logic [           7:0] i_rows_bytes,
    input  logic [           1:0] i_rows_skip,

    // AXI4 write channels
    output logic         o_aw_valid,
    input  logic         i_aw_ready,
    output jr_aw_t       o_aw,
    output logic         o_w_valid,
    input  logic         i_w_ready,
    output jr_w_t        o_w,
    input  logic         i_b_valid,
    output logic         o_b_ready,
    input  logic   [1:0] i_b_resp,

    output logic o_err_write,
    output logic o_idle
);

  // Padded to cover every 4-bit beat index, so no chunk read passes the end
  localparam int PAD_BYTES = 16 * 17;
  localparam int AW_DEPTH = 4;
  localparam int OUTSTANDING_W = 10;

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_ROW,
    EMIT_SPAN,
    EMIT_SPLIT,
    EMIT_BEATS
  } emit_state_e;

  typedef logic [3:0][STAGE_SAMPLES-1:0][BIT_DEPTH-1:0] stage_t;

  stage_t stage_r;

  emit_state_e state_r;
  emit_state_e state_nxt;
  logic [3:0] rows_en_r;
  logic [1:0] row_r;
  logic [AXI_ADDR_W-1:0] row_addr_r;
  logic [15:0] stride_r;
  logic [7:0] bytes_r;
  logic [1:0] skip_r;
  logic [AXI_ADDR_W-1:4] last_addr_r;
  logic [3:0] beat_count_r;
  logic [3:0] first_len_r;
  logic crossing;
  logic [4:0] span_step;
  logic [3:0] unused_span_low;
  logic [3:0] beat_r;

  // AW queue
  logic aw_push;
  jr_aw_t aw_push_data;
  logic aw_full;
  logic aw_empty;
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;

  // Beat pipeline: chunk select, then byte shift
  logic gen_fire;
  logic advance_a;
  logic advance_b;
  logic a_valid_r;
  logic [31:0][7:0] chunk_r;
  logic [3:0] shift_r;
  logic [AXI_STRB_W-1:0] strb_a_r;
  logic last_a_r;
  logic w_valid_r;
  jr_w_t w_r;

  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic b_ready_r;
  logic err_r;

  // Staging fill, luma four samples per block, chroma interleaved
  for (genvar j = 0; j < STAGE_SAMPLES; j++) begin : g_stage
    logic load;
    logic [1:0] col;
    assign load = i_blk_valid && ((i_blk_comp == COMP_Y && i_blk_pos == BLK_IDX_W'(j / 4)) ||
                                  (i_blk_comp == (j % 2 == 0 ? COMP_CB : COMP_CR) &&
                                   i_blk_pos == BLK_IDX_W'(j / 8)));
    assign col = (i_blk_comp == COMP_Y) ? 2'(j % 4) : 2'((j % 8) / 2);
    for (genvar r = 0; r < 4; r++) begin : g_row
      always_ff @(posedge i_clk) begin
        if (load) begin
          stage_r[r][j] <= i_blk[r*4+32'(col)];
        end
      end
    end
  end

  // Row emission
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      EMIT_IDLE: begin
        if (i_rows_valid) begin
          state_nxt = EMIT_ROW;
        end
      end
      EMIT_ROW: begin
        state_nxt = rows_en_r[row_r] ? EMIT_SPAN : (row_r == 2'd3 ? EMIT_IDLE : EMIT_ROW);
      end
      EMIT_SPAN: begin
        if (!aw_full) begin
          state_nxt = crossing ? EMIT_SPLIT : EMIT_BEATS;
        end
      end
      EMIT_SPLIT: begin
        if (!aw_full) begin
          state_nxt = EMIT_BEATS;
        end
      end
      EMIT_BEATS: begin
        if (advance_a && beat_r == beat_count_r - 4'd1) begin
          state_nxt = (row_r == 2'd3) ? EMIT_IDLE : EMIT_ROW;
        end
      end
      default: state_nxt = EMIT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EMIT_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_rows_ready = (state_r == EMIT_IDLE);

  always_ff @(posedge i_clk) begin
    if (state_r == EMIT_IDLE && i_rows_valid) begin
      rows_en_r <= i_rows_en;
      row_addr_r <= i_rows_addr;
      stride_r <= i_rows_stride;
      bytes_r <= i_rows_bytes;
      skip_r <= i_rows_skip;
    end else if (state_r == EMIT_ROW && !rows_en_r[row_r]) begin
      row_addr_r <= row_addr_r + AXI_ADDR_W'(stride_r);
    end else if (state_r == EMIT_BEATS && state_nxt != EMIT_BEATS) begin
      row_addr_r <= row_addr_r + AXI_ADDR_W'(stride_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else if (state_r == EMIT_IDLE && i_rows_valid) begin
      row_r <= '0;
    end else if ((state_r == EMIT_ROW && !rows_en_r[row_r]) ||
                 (state_r == EMIT_BEATS && state_nxt != EMIT_BEATS)) begin
      row_r <= row_r + 2'd1;
    end
  end

  // Row span: beats, and the split at a 4 KB boundary. Rows are shorter than
  // 4 KB, so address bit 12 tells whether a row crosses one.
  always_ff @(posedge i_clk) begin
    if (state_r == EMIT_ROW && rows_en_r[row_r]) begin
      last_addr_r <= row_addr_r[AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(span_step);
    end
  end

  assign {span_step, unused_span_low} = 9'(row_addr_r[3:0]) + 9'(bytes_r) - 9'd1;
  assign crossing = last_addr_r[12] != row_addr_r[12];

  always_ff @(posedge i_clk) begin
    if (state_r == EMIT_SPAN && !aw_full) begin
      beat_count_r <= 4'(last_addr_r[11:4] - row_addr_r[11:4]) + 4'd1;
      first_len_r <= (crossing) ? 4'(8'h00 - row_addr_r[11:4]) :
          4'(last_addr_r[11:4] - row_addr_r[11:4]) + 4'd1;
    end
  end

  always_comb begin
    aw_push = 1'b0;
    aw_push_data.addr = {row_addr_r[AXI_ADDR_W-1:4], 4'h0};
    aw_push_data.len = AXI_LEN_W'(last_addr_r[11:4] - row_addr_r[11:4]);
    if (state_r == EMIT_SPAN && !aw_full) begin
      aw_push = 1'b1;
      if (crossing) begin
        aw_push_data.len = AXI_LEN_W'(8'hff - row_addr_r[11:4]);
      end
    end else if (state_r == EMIT_SPLIT && !aw_full) begin
      aw_push = 1'b1;
      aw_push_data.addr = {last_addr_r[AXI_ADDR_W-1:12], 12'h000};
      aw_push_data.len = AXI_LEN_W'(last_addr_r[11:4]);
    end
  end

  jr_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH($bits(jr_aw_t))
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data (aw_push_data),
      .o_full (aw_full),
      .i_pop  (o_aw_valid && i_aw_ready),
      .o_data (o_aw),
      .o_empty(aw_empty),
      .o_count(aw_count)
  );

  assign o_aw_valid = !aw_empty;

  // Beat counter
  assign advance_b  = !w_valid_r || i_w_ready;
  assign advance_a  = !a_valid_r || advance_b;
  assign gen_fire   = (state_r == EMIT_BEATS) && advance_a;

  always_ff @(posedge i_clk) begin
    if (state_r == EMIT_SPAN && !aw_full) begin
      beat_r <= '0;
    end else if (gen_fire) begin
      beat_r <= beat_r + 4'd1;
    end
  end

  // Stage A: 32-byte chunk of the formatted row, strobes and last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (advance_a) begin
      a_valid_r <= gen_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PAD_BYTES-1:0][7:0] padded;
    logic signed [9:0] lane_hi;
    if (gen_fire) begin
      padded = '0;
      // The row starts skip_r staged samples in, past the sample left of
      // the picture that SAO's shifted window stages at the first column
      for (int j = 0; j < STAGE_SAMPLES; j++) begin
        logic [BIT_DEPTH-1:0] sample;
        logic [6:0] position;
        position = 7'(j) + 7'(skip_r);
        sample   = (position <= 7'(STAGE_SAMPLES - 1)) ? stage_r[row_r][position] : '0;
        if (i_p010) begin
          padded[16+2*j]   = {sample[1:0], 6'b000000};
          padded[16+2*j+1] = 8'(sample >> 2);
        end else begin
          padded[16+j] = sample[7:0];
        end
      end
      for (int b = 0; b < 32; b++) begin
        chunk_r[b] <= padded[16*32'(beat_r)+b];
      end
      shift_r <= row_addr_r[3:0];
      // Lanes before the row start (first beat) and past its end are off
      lane_hi = 10'(row_addr_r[3:0]) + 10'(bytes_r) - 10'({beat_r, 4'h0});
      for (int l = 0; l < AXI_STRB_W; l++) begin
        strb_a_r[l] <= (beat_r != 4'd0 || 4'(l) >= row_addr_r[3:0]) && ($signed(10'(l)) < lane_hi);
      end
      last_a_r <= (beat_r == first_len_r - 4'd1) || (beat_r == beat_count_r - 4'd1);
    end
  end

  // Stage B: byte shift into the W register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (advance_b) begin
      w_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance_b && a_valid_r) begin
      for (int l = 0; l < AXI_STRB_W; l++) begin
        w_r.data[8*l+:8] <= chunk_r[16-32'(shift_r)+l];
      end
      w_r.strb <= strb_a_r;
      w_r.last <= last_a_r;
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w = w_r;

  // Responses, always taken except during reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_ready_r <= 1'b0;
    end else if (!b_ready_r) begin
      b_ready_r <= 1'b1;
    end
  end

  assign o_b_ready = b_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else if ((o_aw_valid && i_aw_ready) != (i_b_valid && b_ready_r)) begin
      outstanding_r <= (i_b_valid && b_ready_r) ? outstanding_r - 1'b1 : outstanding_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else if (i_frame_start) begin
      err_r <= 1'b0;
    end else if (i_b_valid && b_ready_r && i_b_resp != AXI_RESP_OKAY) begin
      err_r <= 1'b1;
    end
  end

  assign o_err_write = err_r;
  assign o_idle = (state_r == EMIT_IDLE) && aw_empty && !a_valid_r && !w_valid_r &&
      (outstanding_r == '0);

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_b_valid |-> outstanding_r != '0 || (o_aw_valid && i_aw_ready));
  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_push |-> aw_push_data.len < 8'd16);
  a_aw_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(aw_count) <= AW_DEPTH);
  a_rows_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_valid |-> state_r == EMIT_IDLE);
`endif
endmodule
