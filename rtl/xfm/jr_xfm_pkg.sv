// Transform unit constants, latencies and coefficient helpers
package jr_xfm_pkg;
  import jr_pkg::*;

  // Latency from the first block of a TU in to its first block out, in
  // cycles. It holds when every TU still in flight ahead is no larger and
  // was itself on time; for a 4x4 TU it needs the unit to hold no larger TU
  // at all, since only then does it take the direct path. Otherwise the TU
  // leaves right behind the one ahead of it, so order is always kept.
  localparam int XFM_LAT_4 = 8;
  localparam int XFM_LAT_8 = 18;
  localparam int XFM_LAT_16 = 44;
  localparam int XFM_LAT_32 = 140;

  localparam int ITX_LAT_4 = 4;
  localparam int ITX_LAT_8 = 10;
  localparam int ITX_LAT_16 = 24;
  localparam int ITX_LAT_32 = 72;

  // Block in to residual out on the direct 4x4 path of jr_itx
  localparam int ITX_DIRECT_LAT = 3;

  // Datapath widths
  localparam int XFM_COEF_W = 8;
  localparam int XFM_ACC_W = 32;
  localparam int XFM_MID_W = 18;
  localparam int XFM_FULL_W = 20;
  localparam int XFM_DELTA_W = 10;
  localparam int XFM_MAG_W = 16;
  localparam int XFM_TAPS = 32;
  localparam int XFM_SCALE_W = 15;

  // Ring depths of a lane, in 4x4 blocks. The small lane's rings only hold
  // 4x4 and 8x8 TBs, so it has no 32x32 transpose store.
  function automatic int lane_row_depth(input int lane);
    return (lane == LANE_LARGE) ? 16 : 8;
  endfunction

  function automatic int lane_col_depth(input int lane);
    return (lane == LANE_LARGE) ? 128 : 16;
  endfunction

  function automatic int lane_sdh_depth(input int lane);
    return (lane == LANE_LARGE) ? 128 : 32;
  endfunction

  // Hold queues of the issue-order merge behind the lanes. A small-lane TB
  // waits there while an older large-lane TB is still in its lane, and a
  // large-lane TB while the small-lane TBs before it leave.
  localparam int MERGE_SMALL_DEPTH = 256;
  localparam int MERGE_LARGE_DEPTH = 128;
  localparam int MERGE_ORDER_DEPTH = 256;

  // TB size as a lane sees it, so that sizes it never takes are constant
  function automatic logic [2:0] lane_log2n(input int lane, input logic [2:0] log2n);
    if (log2n < 3'(lane_min_log2(lane))) begin
      return 3'(lane_min_log2(lane));
    end else if (log2n > 3'(lane_max_log2(lane))) begin
      return 3'(lane_max_log2(lane));
    end
    return log2n;
  endfunction

  // Quantizer step of a block
  typedef struct packed {
    logic [XFM_SCALE_W-1:0] scale;
    logic [4:0]             qbits;
  } jr_qstep_t;

  // Pass flavours of jr_xfm_pass
  localparam int PASS_FWD_ROW = 0;
  localparam int PASS_FWD_COL = 1;
  localparam int PASS_INV_COL = 2;
  localparam int PASS_INV_ROW = 3;

  // Scan orders (H.265 clause 7.4.9.11)
  localparam logic [1:0] SCAN_DIAG = 2'd0;
  localparam logic [1:0] SCAN_HOR = 2'd1;
  localparam logic [1:0] SCAN_VER = 2'd2;

  // Quarter-wave magnitudes of the 32-point DCT, indexed by angle m in
  // units of pi/64
  function automatic logic [6:0] dct_wave(input logic [5:0] m);
    logic [6:0] value;
    case (m)
      6'd0, 6'd1, 6'd2, 6'd3: value = 7'd90;
      6'd4: value = 7'd89;
      6'd5: value = 7'd88;
      6'd6: value = 7'd87;
      6'd7: value = 7'd85;
      6'd8: value = 7'd83;
      6'd9: value = 7'd82;
      6'd10: value = 7'd80;
      6'd11: value = 7'd78;
      6'd12: value = 7'd75;
      6'd13: value = 7'd73;
      6'd14: value = 7'd70;
      6'd15: value = 7'd67;
      6'd16: value = 7'd64;
      6'd17: value = 7'd61;
      6'd18: value = 7'd57;
      6'd19: value = 7'd54;
      6'd20: value = 7'd50;
      6'd21: value = 7'd46;
      6'd22: value = 7'd43;
      6'd23: value = 7'd38;
      6'd24: value = 7'd36;
      6'd25: value = 7'd31;
      6'd26: value = 7'd25;
      6'd27: value = 7'd22;
      6'd28: value = 7'd18;
      6'd29: value = 7'd13;
      6'd30: value = 7'd9;
      6'd31: value = 7'd4;
      default: value = 7'd0;
    endcase
    return value;
  endfunction

  // Basis k, sample n of the N-point DCT (H.265 clause 8.6.4.2), or of the
  // 4-point DST when dst is set
  function automatic logic signed [XFM_COEF_W-1:0] xfm_coef(
      input logic [2:0] log2n, input logic dst, input logic [4:0] k, input logic [4:0] n);
    logic [4:0] k32;
    logic [6:0] angle;
    logic [6:0] m;
    logic signed [XFM_COEF_W-1:0] value;
    k32   = k << (3'd5 - log2n);
    angle = 7'(({2'd0, n} * 7'd2 + 7'd1) * {2'd0, k32});
    m     = angle[6] ? 7'(8'd128 - {1'b0, angle}) : angle;
    if (k32 == 5'd0) begin
      value = 8'sd64;
    end else if (m <= 7'd32) begin
      value = $signed({1'b0, dct_wave(m[5:0])});
    end else begin
      value = -$signed({1'b0, dct_wave(6'(7'd64 - m))});
    end
    if (dst) begin
      case ({
        k[1:0], n[1:0]
      })
        4'h0: value = 8'sd29;
        4'h1: value = 8'sd55;
        4'h2: value = 8'sd74;
        4'h3: value = 8'sd84;
        4'h4: value = 8'sd74;
        4'h5: value = 8'sd74;
        4'h6: value = 8'sd0;
        4'h7: value = -8'sd74;
        4'h8: value = 8'sd84;
        4'h9: value = -8'sd29;
        4'ha: value = -8'sd74;
        4'hb: value = 8'sd55;
        4'hc: value = 8'sd55;
        4'hd: value = -8'sd84;
        4'he: value = 8'sd74;
        default: value = -8'sd29;
      endcase
    end
    return value;
  endfunction

  function automatic logic [3:0] bit_depth(input logic fmt_p010, input int build_bd);
    return (build_bd == 10 && fmt_p010) ? 4'd10 : 4'd8;
  endfunction

  function automatic logic use_dst(input logic [1:0] comp, input logic [2:0] log2n, input logic ts);
    return comp == COMP_Y && log2n == 3'd2 && !ts;
  endfunction

  // Qp' of the component, QpBdOffset included (H.265 clause 8.6.1, 4:2:0)
  function automatic logic [5:0] qp_prime(input logic [QP_W-1:0] qpy, input logic [1:0] comp,
                                          input logic signed [4:0] cb_offset,
                                          input logic signed [4:0] cr_offset, input logic [3:0] bd);
    logic signed [7:0] bd_offset;
    logic signed [7:0] qpi;
    logic signed [7:0] qpc;
    bd_offset = (bd == 4'd10) ? 8'sd12 : 8'sd0;
    if (comp == COMP_Y) begin
      qpc = $signed({2'b0, qpy});
    end else begin
      qpi = $signed({2'b0, qpy}) + ((comp == COMP_CB) ? 8'(cb_offset) : 8'(cr_offset));
      if (qpi < -bd_offset) begin
        qpi = -bd_offset;
      end else if (qpi > 8'sd57) begin
        qpi = 8'sd57;
      end
      if (qpi < 8'sd30) begin
        qpc = qpi;
      end else if (qpi > 8'sd43) begin
        qpc = qpi - 8'sd6;
      end else begin
        case (qpi)
          8'sd30: qpc = 8'sd29;
          8'sd31: qpc = 8'sd30;
          8'sd32: qpc = 8'sd31;
          8'sd33: qpc = 8'sd32;
          8'sd34, 8'sd35: qpc = 8'sd33;
          8'sd36, 8'sd37: qpc = 8'sd34;
          8'sd38, 8'sd39: qpc = 8'sd35;
          8'sd40, 8'sd41: qpc = 8'sd36;
          default: qpc = 8'sd37;
        endcase
      end
    end
    return 6'(qpc + bd_offset);
  endfunction

  // Quantizer scale and shift for Qp' (qp), with tshift = 15 - BD - log2(N)
  function automatic jr_qstep_t quant_step(input logic [5:0] qp, input logic [2:0] log2n,
                                           input logic [3:0] bd);
    jr_qstep_t step;
    logic [11:0] qp_x43;
    logic [3:0] per;
    logic [2:0] rem;
    qp_x43 = 12'({6'd0, qp} * 12'd43);
    per    = 4'(qp_x43 >> 8);
    rem    = 3'(qp - 6'(per * 4'd6));
    case (rem)
      3'd0: step.scale = 15'd26214;
      3'd1: step.scale = 15'd23302;
      3'd2: step.scale = 15'd20560;
      3'd3: step.scale = 15'd18396;
      3'd4: step.scale = 15'd16384;
      default: step.scale = 15'd14564;
    endcase
    step.qbits = 5'd14 + 5'(per) + 5'd15 - 5'(bd) - 5'(log2n);
    return step;
  endfunction

  function automatic logic [1:0] scan_idx(input logic [2:0] log2n, input logic [1:0] comp,
                                          input logic [MODE_W-1:0] mode);
    logic [1:0] scan;
    scan = SCAN_DIAG;
    if (log2n == 3'd2 || (log2n == 3'd3 && comp == COMP_Y)) begin
      if (mode >= 6'd6 && mode <= 6'd14) begin
        scan = SCAN_VER;
      end else if (mode >= 6'd22 && mode <= 6'd30) begin
        scan = SCAN_HOR;
      end
    end
    return scan;
  endfunction

  // Raster position r*4+c inside a 4x4 group of scan position n
  function automatic logic [3:0] scan_pos(input logic [1:0] scan, input logic [3:0] n);
    logic [3:0] pos;
    case (scan)
      SCAN_HOR: pos = n;
      SCAN_VER: pos = {n[1:0], n[3:2]};
      default: begin
        case (n)
          4'd0: pos = 4'd0;
          4'd1: pos = 4'd4;
          4'd2: pos = 4'd1;
          4'd3: pos = 4'd8;
          4'd4: pos = 4'd5;
          4'd5: pos = 4'd2;
          4'd6: pos = 4'd12;
          4'd7: pos = 4'd9;
          4'd8: pos = 4'd6;
          4'd9: pos = 4'd3;
          4'd10: pos = 4'd13;
          4'd11: pos = 4'd10;
          4'd12: pos = 4'd7;
          4'd13: pos = 4'd14;
          4'd14: pos = 4'd11;
          default: pos = 4'd15;
        endcase
      end
    endcase
    return pos;
  endfunction

  // A key that orders the CGs of a TB as its scan does
  function automatic logic [6:0] cg_scan_key(input logic [1:0] scan, input logic [2:0] log2n,
                                             input logic [5:0] blk);
    logic [2:0] x;
    logic [2:0] y;
    logic [6:0] key;
    case (log2n)
      3'd5: begin
        x = blk[2:0];
        y = blk[5:3];
      end
      3'd4: begin
        x = {1'b0, blk[1:0]};
        y = {1'b0, blk[3:2]};
      end
      3'd3: begin
        x = {2'b0, blk[0]};
        y = {2'b0, blk[1]};
      end
      default: begin
        x = 3'd0;
        y = 3'd0;
      end
    endcase
    case (scan)
      SCAN_HOR: key = {1'b0, y, x};
      SCAN_VER: key = {1'b0, x, y};
      default:  key = {4'({1'b0, x} + {1'b0, y}), x};
    endcase
    return key;
  endfunction

endpackage
