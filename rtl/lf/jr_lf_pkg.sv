// Loop filter local types, window geometry and filter tables
package jr_lf_pkg;
  import jr_pkg::*;

  // Window of 4x4 blocks: column and row 0 hold the deferred samples of the
  // left and upper neighbours, 1 to 16 (luma) or 1 to 8 (chroma) the CTU
  localparam int WIN_LUMA = 17;
  localparam int WIN_CHROMA = 9;
  localparam int BLK_IDX_W = 5;

  // Work buffer: two banks split by block parity, so both blocks of an edge
  // segment are read and written in one cycle
  localparam int WORK_DEPTH = 256;
  localparam int WORK_AW = 8;
  localparam logic [WORK_AW-1:0] WORK_BASE_CB = 8'd145;
  localparam logic [WORK_AW-1:0] WORK_BASE_CR = 8'd186;

  // Samples of one staged window row, interleaved for chroma. With SAO the
  // last CTU of a row stages ten chroma blocks.
  localparam int STAGE_SAMPLES = 80;

  // SAO statistics entries: 32 bands, then four edge categories of each class
  localparam int SAO_BANDS = 32;
  localparam int SAO_ENTRIES = SAO_BANDS + 16;
  localparam int SAO_ENTRY_W = 6;
  localparam int SAO_COUNT_W = 13;
  localparam int SAO_SUM_W = 23;
  localparam int SAO_LAMBDA_W = 25;

  typedef enum logic [1:0] {
    PASS_LUMA_V   = 2'd0,
    PASS_CHROMA_V = 2'd1,
    PASS_LUMA_H   = 2'd2,
    PASS_CHROMA_H = 2'd3
  } jr_lf_pass_e;

  // Work buffer location of a window block
  function automatic logic [WORK_AW:0] work_loc(
      input logic [1:0] comp, input logic [BLK_IDX_W-1:0] bx, input logic [BLK_IDX_W-1:0] by);
    logic [8:0] index;
    logic [WORK_AW-1:0] base;
    if (comp == COMP_Y) begin
      index = 9'(by) * 9'd17 + 9'(bx);
      base  = '0;
    end else begin
      index = 9'(by) * 9'd9 + 9'(bx);
      base  = (comp == COMP_CB) ? WORK_BASE_CB : WORK_BASE_CR;
    end
    return {index[0], base + WORK_AW'(index[8:1])};
  endfunction

  // Beta' for Q 0 to 51 and tc' for Q 0 to 53, H.265 table 8-12
  function automatic logic [6:0] beta_prime(input logic [5:0] q);
    logic [6:0] value;
    if (q < 6'd16) begin
      value = 7'd0;
    end else if (q < 6'd29) begin
      value = 7'(q) - 7'd10;
    end else begin
      value = 7'((q - 6'd19) << 1);
    end
    return value;
  endfunction

  function automatic logic [4:0] tc_prime(input logic [5:0] q);
    logic [4:0] value;
    case (q)
      6'd18, 6'd19, 6'd20, 6'd21, 6'd22, 6'd23, 6'd24, 6'd25, 6'd26: value = 5'd1;
      6'd27, 6'd28, 6'd29, 6'd30: value = 5'd2;
      6'd31, 6'd32, 6'd33, 6'd34: value = 5'd3;
      6'd35, 6'd36, 6'd37: value = 5'd4;
      6'd38, 6'd39: value = 5'd5;
      6'd40, 6'd41: value = 5'd6;
      6'd42: value = 5'd7;
      6'd43: value = 5'd8;
      6'd44: value = 5'd9;
      6'd45: value = 5'd10;
      6'd46: value = 5'd11;
      6'd47: value = 5'd13;
      6'd48: value = 5'd14;
      6'd49: value = 5'd16;
      6'd50: value = 5'd18;
      6'd51: value = 5'd20;
      6'd52: value = 5'd22;
      6'd53: value = 5'd24;
      default: value = 5'd0;
    endcase
    return value;
  endfunction

  // QpC from qPi for 4:2:0, H.265 table 8-10
  function automatic logic signed [7:0] chroma_qp(input logic signed [7:0] qpi);
    logic signed [7:0] value;
    if (qpi < 8'sd30) begin
      value = qpi;
    end else if (qpi > 8'sd43) begin
      value = qpi - 8'sd6;
    end else begin
      case (qpi)
        8'sd30: value = 8'sd29;
        8'sd31: value = 8'sd30;
        8'sd32: value = 8'sd31;
        8'sd33: value = 8'sd32;
        8'sd34, 8'sd35: value = 8'sd33;
        8'sd36, 8'sd37: value = 8'sd34;
        8'sd38, 8'sd39: value = 8'sd35;
        8'sd40, 8'sd41: value = 8'sd36;
        default: value = 8'sd37;
      endcase
    end
    return value;
  endfunction

  // Clip a signed table index into 0..max
  function automatic logic [5:0] clip_index(input logic signed [8:0] value, input logic [5:0] max);
    logic [5:0] result;
    if (value < 9'sd0) begin
      result = 6'd0;
    end else if (value > $signed({3'b000, max})) begin
      result = max;
    end else begin
      result = value[5:0];
    end
    return result;
  endfunction

endpackage
