// Frame room of each CTU under a cap: the allowance and minimal mark that rate
// control hands stage 2
//
// The room is the cap less the parameter sets, a header charge per slice, the
// reported shifts of the CTUs rate control has seen, the final bounds of the two
// CTUs in flight with the 3/2 factor, and the reserves of the CTUs still to come.
// We sum every term but the bound of the CTU just before, wait for stage 2 to
// commit that CTU, then form the allowance and the mark in three more steps.
module jr_rc_room
  import jr_pkg::*;
  import jr_rc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    // Frame shape
    input logic [CTU_ADDR_W:0] i_ctus_total,
    input logic [         6:0] i_ctu_cols,
    input logic [         6:0] i_ctu_rows,
    input logic [        31:0] i_ctu_limit,

    // Parameter-set bytes, and stage 2's final bounds with the 3/2 factor
    input logic        i_param_valid,
    input logic [31:0] i_param_bytes,
    input logic        i_bound_valid,
    input logic [31:0] i_bound,

    // CTU of the sequencer, with the reports it has taken in
    input logic                        i_active,
    input jr_ctu_desc_t                i_desc,
    input logic         [        31:0] i_spent,
    input logic         [CTU_ADDR_W:0] i_seen,

    output logic        o_done,
    output logic [31:0] o_allowance,
    output logic        o_minimal,
    output logic        o_busy
);

  localparam int FB_COUNT_W = CTU_ADDR_W + 1;
  localparam int ROOM_W = 36;
  localparam int RESERVE_W = 13;
  localparam int RESERVE_SUM_W = 26;
  localparam logic [ROOM_W-1:0] SEGMENT_HEADER_BITS = 36'd96;
  // floor(x / 3) is (x * 349526) >> 20 for every x below 2^19
  localparam int THIRD_W = 19;
  localparam logic [20:0] THIRD_SCALE = 21'd349526;

  logic        [              3:0] room_step_r;
  logic                            room_done;
  logic signed [       ROOM_W-1:0] room_acc_r;
  logic signed [       ROOM_W-1:0] room_r;
  logic        [        SUM_W-1:0] allowance_r;
  logic                            minimal_r;
  logic        [     THIRD_W+20:0] third_r;
  logic                            room_big_r;
  logic                            room_none_r;
  logic                            param_seen_r;
  logic        [        SUM_W-1:0] param_bits_r;
  logic        [   FB_COUNT_W-1:0] bounds_r;
  logic        [        SUM_W-1:0] bound_last_r;
  logic        [        SUM_W-1:0] bound_prev_r;
  logic        [RESERVE_SUM_W-1:0] reserve_used_r;
  logic        [RESERVE_SUM_W-1:0] reserve_ahead_r;
  logic        [    RESERVE_W-1:0] reserve_r;
  logic        [    RESERVE_W-1:0] reserve_scaled_r;
  logic                            walk_busy_r;
  logic        [              1:0] walk_delay_r;
  logic        [   CTU_ADDR_W+1:0] walk_addr_r;
  logic        [   FB_COUNT_W-1:0] slices_total_r;

  // Reserve of a CTU: its minimal coding charged without states, which is the
  // partition the picture edge forces, SAO coded as off and the terminating bin.
  // cw and ch are the CTU's width and height inside the picture in 8x8 cells.
  function automatic logic [RESERVE_W-1:0] reserve_bits(
      input logic [3:0] cw, input logic [3:0] ch, input logic sao_luma, input logic sao_chroma,
      input logic byte_limit);
    logic [6:0] cus;
    logic [RESERVE_W-1:0] bits;
    cus = '0;
    for (int y32 = 0; y32 < 8; y32 += 4) begin
      for (int x32 = 0; x32 < 8; x32 += 4) begin
        if (x32 < int'(cw) && y32 < int'(ch)) begin
          if (x32 + 4 <= int'(cw) && y32 + 4 <= int'(ch)) begin
            cus = cus + 1'b1;
          end else begin
            for (int y16 = y32; y16 < y32 + 4; y16 += 2) begin
              for (int x16 = x32; x16 < x32 + 4; x16 += 2) begin
                if (x16 < int'(cw) && y16 < int'(ch)) begin
                  if (x16 + 2 <= int'(cw) && y16 + 2 <= int'(ch)) begin
                    cus = cus + 1'b1;
                  end else begin
                    for (int y8 = y16; y8 < y16 + 2; y8++) begin
                      for (int x8 = x16; x8 < x16 + 2; x8++) begin
                        if (x8 < int'(cw) && y8 < int'(ch)) cus = cus + 1'b1;
                      end
                    end
                  end
                end
              end
            end
          end
        end
      end
    end
    // Six regular bins and five bypass bins a CU, nine regular bins for 64x64
    if (cw == 4'd8 && ch == 4'd8) begin
      bits = RESERVE_W'(9 * 6 + 5);
    end else begin
      bits = RESERVE_W'(cus) * RESERVE_W'(6 * 6 + 5);
    end
    if (sao_luma || sao_chroma) begin
      bits = bits + RESERVE_W'(6) * (RESERVE_W'(2) + RESERVE_W'(sao_luma) + RESERVE_W'(sao_chroma));
    end
    bits = bits + RESERVE_W'(26) + (byte_limit ? RESERVE_W'(96) : '0);
    return bits;
  endfunction

  function automatic logic [RESERVE_W-1:0] scaled_reserve(input logic [RESERVE_W-1:0] bits);
    return RESERVE_W'((3 * (RESERVE_W + 2)'(bits) + 1) >> 1);
  endfunction

  // Cells of the last CTU column and row
  logic [3:0] last_cw_r;
  logic [3:0] last_ch_r;
  logic       byte_limit_r;
  logic       sao_luma_r;
  logic       sao_chroma_r;
  logic [31:0] cap_bits_r;

  logic [2:0] cells_w;
  logic [2:0] cells_h;

  // Cells past the last whole CTU, from the picture size rounded up to 8. The frame
  // settings behind the reserves are registered first, so the reserve logic does not
  // start at the register block's output.
  assign cells_w = 3'((i_cfg.pic_w + PIC_DIM_W'(7)) >> 3);
  assign cells_h = 3'((i_cfg.pic_h + PIC_DIM_W'(7)) >> 3);

  always_ff @(posedge i_clk) begin
    last_cw_r    <= (cells_w[2:0] == '0) ? 4'd8 : {1'b0, cells_w[2:0]};
    last_ch_r    <= (cells_h[2:0] == '0) ? 4'd8 : {1'b0, cells_h[2:0]};
    byte_limit_r <= i_cfg.slice_bytes != '0;
    sao_luma_r   <= i_cfg.sao_luma;
    sao_chroma_r <= i_cfg.sao_chroma;
    cap_bits_r   <= i_cfg.cap_bits;
  end

  // Reserves of the four CTU shapes, and the scaled reserves of the whole frame,
  // pipelined from the frame settings. The frame's first CTU comes thousands of cycles
  // after these settle.
  logic [RESERVE_W-1:0] r_full_r;
  logic [RESERVE_W-1:0] r_right_r;
  logic [RESERVE_W-1:0] r_bottom_r;
  logic [RESERVE_W-1:0] r_corner_r;
  logic [RESERVE_W-1:0] sr_full_r;
  logic [RESERVE_W-1:0] sr_right_r;
  logic [RESERVE_W-1:0] sr_bottom_r;
  logic [RESERVE_W-1:0] sr_corner_r;
  logic [6:0] cols_less_r;
  logic [6:0] rows_less_r;
  logic [13:0] inner_ctus_r;
  logic [RESERVE_SUM_W-1:0] edge_sum_r;
  logic [RESERVE_SUM_W-1:0] inner_sum_r;
  logic [RESERVE_SUM_W-1:0] reserve_total_r;

  always_ff @(posedge i_clk) begin
    r_full_r   <= reserve_bits(4'd8, 4'd8, sao_luma_r, sao_chroma_r, byte_limit_r);
    r_right_r  <= reserve_bits(last_cw_r, 4'd8, sao_luma_r, sao_chroma_r, byte_limit_r);
    r_bottom_r <= reserve_bits(4'd8, last_ch_r, sao_luma_r, sao_chroma_r, byte_limit_r);
    r_corner_r <= reserve_bits(last_cw_r, last_ch_r, sao_luma_r, sao_chroma_r, byte_limit_r);
    sr_full_r <= scaled_reserve(
        reserve_bits(4'd8, 4'd8, sao_luma_r, sao_chroma_r, byte_limit_r)
    );
    sr_right_r <= scaled_reserve(
        reserve_bits(last_cw_r, 4'd8, sao_luma_r, sao_chroma_r, byte_limit_r)
    );
    sr_bottom_r <= scaled_reserve(
        reserve_bits(4'd8, last_ch_r, sao_luma_r, sao_chroma_r, byte_limit_r)
    );
    sr_corner_r <= scaled_reserve(
        reserve_bits(last_cw_r, last_ch_r, sao_luma_r, sao_chroma_r, byte_limit_r)
    );
    cols_less_r <= i_ctu_cols - 1'b1;
    rows_less_r <= i_ctu_rows - 1'b1;
    inner_ctus_r <= cols_less_r * rows_less_r;
    edge_sum_r <= RESERVE_SUM_W'(rows_less_r) * RESERVE_SUM_W'(sr_right_r) +
        RESERVE_SUM_W'(cols_less_r) * RESERVE_SUM_W'(sr_bottom_r) + RESERVE_SUM_W'(sr_corner_r);
    inner_sum_r <= RESERVE_SUM_W'(inner_ctus_r) * RESERVE_SUM_W'(sr_full_r);
    reserve_total_r <= inner_sum_r + edge_sum_r;
  end

  // Independent slices of the frame, counted by stepping from slice start to
  // slice start after the settings have settled
  logic [CTU_ADDR_W+1:0] walk_step;

  assign walk_step = (i_cfg.slice_ctus == '0) ? (CTU_ADDR_W + 2)'(i_ctus_total) :
      (CTU_ADDR_W + 2)'(i_cfg.slice_ctus);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      walk_busy_r    <= 1'b0;
      walk_delay_r   <= '0;
      walk_addr_r    <= '0;
      slices_total_r <= '0;
    end else if (i_frame_start) begin
      walk_busy_r    <= 1'b1;
      walk_delay_r   <= 2'd3;
      walk_addr_r    <= '0;
      slices_total_r <= '0;
    end else if (walk_busy_r) begin
      if (walk_delay_r != '0) begin
        walk_delay_r <= walk_delay_r - 1'b1;
      end else if (walk_addr_r < (CTU_ADDR_W + 2)'(i_ctus_total)) begin
        walk_addr_r    <= walk_addr_r + walk_step;
        slices_total_r <= slices_total_r + 1'b1;
      end else begin
        walk_busy_r <= 1'b0;
      end
    end
  end

  // Parameter sets and the bounds of the CTUs stage 2 has committed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start || i_abort) begin
      param_seen_r <= 1'b0;
      bounds_r     <= '0;
    end else begin
      if (i_param_valid && !param_seen_r) begin
        param_seen_r <= 1'b1;
      end
      if (i_bound_valid) begin
        bounds_r <= bounds_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_param_valid && !param_seen_r) begin
      param_bits_r <= {i_param_bytes[SUM_W-4:0], 3'b000};
    end
    if (i_bound_valid) begin
      bound_prev_r <= bound_last_r;
      bound_last_r <= i_bound;
    end
  end

  // Room of CTU k, with n = max(0, k - 2):
  //   cap - parameter sets - 96 per slice - reports of CTUs below n
  //   - 96 per CTU below n under a byte limit - bounds of CTUs n to k - 1
  //   - scaled reserves of the CTUs after k
  // Every term but the bound of CTU k - 1 is taken while stage 2 still works on it.
  logic [CTU_ADDR_W-1:0] room_addr;
  logic [ROOM_W-1:0] slice_headers_r;
  logic [ROOM_W-1:0] seen_headers_r;
  logic room_last_col;
  logic room_last_row;
  logic [RESERVE_W-1:0] room_reserve;
  logic room_go;
  logic signed [ROOM_W-1:0] room_twice;
  logic signed [ROOM_W-1:0] reserve_thrice;

  assign room_addr = i_desc.addr;
  // Header charges, registered ahead of the steps that subtract them. The slice count
  // is final when the walk ends and the count of CTUs seen when the CTU is taken.
  always_ff @(posedge i_clk) begin
    slice_headers_r <= ROOM_W'(slices_total_r) * SEGMENT_HEADER_BITS;
    seen_headers_r  <= ROOM_W'(i_seen) * SEGMENT_HEADER_BITS;
  end

  assign room_last_col = 7'(i_desc.x) == cols_less_r;
  assign room_last_row = 7'(i_desc.y) == rows_less_r;

  always_comb begin
    case ({room_last_row, room_last_col})
      2'b00:   room_reserve = r_full_r;
      2'b01:   room_reserve = r_right_r;
      2'b10:   room_reserve = r_bottom_r;
      default: room_reserve = r_corner_r;
    endcase
  end
  assign room_go = i_active && (room_step_r != 4'd0 || (param_seen_r && !walk_busy_r)) &&
      (room_step_r != 4'd6 || bounds_r == FB_COUNT_W'(room_addr));
  assign room_done = i_active && room_step_r == 4'd8;
  assign room_twice = room_r <<< 1;
  assign reserve_thrice = $signed(ROOM_W'(3 * (RESERVE_W + 2)'(reserve_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start || i_abort) begin
      room_step_r <= '0;
    end else if (room_done) begin
      room_step_r <= '0;
    end else if (room_go) begin
      room_step_r <= room_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (room_go) begin
      case (room_step_r)
        4'd0: begin
          room_acc_r <= $signed(ROOM_W'(cap_bits_r)) - $signed(ROOM_W'(param_bits_r));
          reserve_r <= room_reserve;
        end
        4'd1: begin
          room_acc_r <= room_acc_r - $signed(slice_headers_r);
          reserve_scaled_r <= scaled_reserve(reserve_r);
        end
        4'd2: begin
          room_acc_r <= room_acc_r - $signed(ROOM_W'(i_spent));
          reserve_ahead_r <= reserve_total_r - reserve_used_r;
        end
        4'd3: begin
          if (byte_limit_r) begin
            room_acc_r <= room_acc_r - $signed(seen_headers_r);
          end
          reserve_ahead_r <= reserve_ahead_r - RESERVE_SUM_W'(reserve_scaled_r);
        end
        4'd4: begin
          if (room_addr >= CTU_ADDR_W'(2)) begin
            room_acc_r <= room_acc_r - $signed(
                ROOM_W'((bounds_r == FB_COUNT_W'(room_addr)) ? bound_prev_r : bound_last_r));
          end
        end
        4'd5: begin
          room_acc_r <= room_acc_r - $signed(ROOM_W'(reserve_ahead_r));
        end
        4'd6: begin
          room_r <= (room_addr != '0) ? room_acc_r - $signed(ROOM_W'(bound_last_r)) : room_acc_r;
        end
        4'd7: begin
          room_big_r <= room_twice >= $signed(ROOM_W'(3 * i_ctu_limit));
          room_none_r <= room_r <= 0;
          third_r <= (THIRD_W + 21)'(room_twice[THIRD_W-1:0]) * (THIRD_W + 21)'(THIRD_SCALE);
          minimal_r <= reserve_thrice > room_twice;
        end
        default: begin
          if (room_big_r) begin
            allowance_r <= i_ctu_limit;
          end else if (room_none_r) begin
            allowance_r <= '0;
          end else begin
            allowance_r <= SUM_W'(third_r >> 20);
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start || i_abort) begin
      reserve_used_r <= '0;
    end else if (room_done) begin
      reserve_used_r <= reserve_used_r + RESERVE_SUM_W'(reserve_scaled_r);
    end
  end

  assign o_done      = room_done;
  assign o_allowance = allowance_r;
  assign o_minimal   = minimal_r;
  assign o_busy      = walk_busy_r;

  // The packer counts fewer than 2^29 bytes in a frame, and only the CTU's place is needed
  logic unused_inputs;
  assign unused_inputs = ^{i_param_bytes[31:29], i_desc};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start || i_abort)
    i_bound_valid |-> bounds_r != '1);
`endif
endmodule
