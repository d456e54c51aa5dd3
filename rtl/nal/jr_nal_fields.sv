// Header field tables of the VPS, SPS, PPS and slice segment header
//
// Each NAL unit is a list of fields indexed by step, starting with the NAL
// unit header and ending with a CODE_END entry. The tables follow H.265
// clauses 7.3.1.2, 7.3.2.1 to 7.3.2.3, 7.3.3 and 7.3.6.1 with the values of
// the encoding algorithm. Fields that are absent in a configuration come out
// with length zero.
module jr_nal_fields
  import jr_pkg::*;
  import jr_nal_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input  jr_nal_cfg_t                     i_cfg,
    input  logic         [             4:0] i_addr_bits,
    input  jr_nal_kind_e                    i_kind,
    input  logic         [FIELD_STEP_W-1:0] i_step,
    input  logic                            i_dependent,
    input  logic         [  CTU_ADDR_W-1:0] i_addr,
    output jr_field_t                       o_field
);

  localparam logic [5:0] NAL_TYPE_VPS = 6'd32;
  localparam logic [5:0] NAL_TYPE_SPS = 6'd33;
  localparam logic [5:0] NAL_TYPE_PPS = 6'd34;
  localparam logic [5:0] NAL_TYPE_IDR_N_LP = 6'd20;
  localparam logic [7:0] LEVEL_5_1 = 8'd153;

  logic main10;
  logic [PIC_DIM_W-1:0] width8;
  logic [PIC_DIM_W-1:0] height8;
  logic conf_window;
  logic deblock_on;
  logic byte_limit;

  assign main10 = (BIT_DEPTH == 10) && i_cfg.fmt_p010;
  assign width8 = (i_cfg.pic_w + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
  assign height8 = (i_cfg.pic_h + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
  assign conf_window = (width8 != i_cfg.pic_w) || (height8 != i_cfg.pic_h);
  assign deblock_on = !i_cfg.deblock_dis;
  assign byte_limit = i_cfg.slice_bytes_set;

  function automatic jr_field_t u(input logic [5:0] len, input logic [31:0] value);
    return '{CODE_U, len, value};
  endfunction

  function automatic jr_field_t ue(input logic [31:0] value);
    return '{CODE_UE, 6'd0, value};
  endfunction

  function automatic jr_field_t se(input logic signed [31:0] value);
    return '{CODE_SE, 6'd0, value};
  endfunction

  localparam jr_field_t FIELD_END = '{CODE_END, 6'd0, 32'd0};
  localparam jr_field_t FIELD_NONE = '{CODE_U, 6'd0, 32'd0};

  // profile_tier_level(1, 0) of H.265 clause 7.3.3, steps 0 to 7
  function automatic jr_field_t ptl(input int step);
    case (step)
      0: return u(8, 32'({2'd0, 1'b0, main10 ? 5'd2 : 5'd1}));
      1: return u(32, 32'(main10 ? 32'h2000_0000 : 32'h6000_0000));
      2: return u(4, 32'(4'b1001));
      3: return u(32, 32'd0);
      4: return u(12, 32'(12'd0));
      5: return u(8, 32'(LEVEL_5_1));
      default: return FIELD_NONE;
    endcase
  endfunction

  always_comb begin
    o_field = FIELD_END;
    case (i_kind)
      NAL_VPS: begin
        case (int'(i_step))
          0: o_field = u(16, 32'({1'b0, NAL_TYPE_VPS, 6'd0, 3'd1}));
          1: o_field = u(4, 32'(0));
          2: o_field = u(2, 32'(2'b11));
          3: o_field = u(6, 32'(0));
          4: o_field = u(3, 32'(0));
          5: o_field = u(1, 32'(1));
          6: o_field = u(16, 32'(16'hffff));
          7, 8, 9, 10, 11, 12: o_field = ptl(int'(i_step) - 7);
          13: o_field = u(1, 32'(1));
          14, 15, 16: o_field = ue(0);
          17: o_field = u(6, 32'(0));
          18: o_field = ue(0);
          19: o_field = u(1, 32'(0));
          20: o_field = u(1, 32'(0));
          default: o_field = FIELD_END;
        endcase
      end

      NAL_SPS: begin
        case (int'(i_step))
          0: o_field = u(16, 32'({1'b0, NAL_TYPE_SPS, 6'd0, 3'd1}));
          1: o_field = u(4, 32'(0));
          2: o_field = u(3, 32'(0));
          3: o_field = u(1, 32'(1));
          4, 5, 6, 7, 8, 9: o_field = ptl(int'(i_step) - 4);
          10: o_field = ue(0);
          11: o_field = ue(1);
          12: o_field = ue(32'(width8));
          13: o_field = ue(32'(height8));
          14: o_field = u(1, 32'(conf_window));
          15: o_field = conf_window ? ue(0) : FIELD_NONE;
          16: o_field = conf_window ? ue(32'(13'(width8 - i_cfg.pic_w) >> 1)) : FIELD_NONE;
          17: o_field = conf_window ? ue(0) : FIELD_NONE;
          18: o_field = conf_window ? ue(32'(13'(height8 - i_cfg.pic_h) >> 1)) : FIELD_NONE;
          19, 20: o_field = ue(main10 ? 32'd2 : 32'd0);
          21: o_field = ue(0);
          22: o_field = u(1, 32'(1));
          23, 24, 25: o_field = ue(0);
          26: o_field = ue(0);
          27: o_field = ue(3);
          28: o_field = ue(0);
          29: o_field = ue(3);
          30, 31: o_field = ue(0);
          // scaling lists, AMP, SAO, PCM
          32: o_field = u(4, 32'(4'b0010));
          33: o_field = ue(0);
          // long-term refs, TMVP, strong smoothing, VUI, extension
          34: o_field = u(5, 32'(5'b00100));
          default: o_field = FIELD_END;
        endcase
      end

      NAL_PPS: begin
        case (int'(i_step))
          0: o_field = u(16, 32'({1'b0, NAL_TYPE_PPS, 6'd0, 3'd1}));
          1, 2: o_field = ue(0);
          3: o_field = u(1, 32'(byte_limit));
          4: o_field = u(4, 32'(0));
          5: o_field = u(1, 32'(i_cfg.sdh_en));
          6: o_field = u(1, 32'(0));
          7, 8: o_field = ue(0);
          9: o_field = se(32'(signed'({1'b0, i_cfg.qp})) - 32'sd26);
          10: o_field = u(1, 32'(0));
          11: o_field = u(1, 32'(i_cfg.ts_en));
          12: o_field = u(1, 32'(1));
          13: o_field = ue(32'(i_cfg.qg_depth));
          14: o_field = se(32'(i_cfg.cb_qp_offset));
          15: o_field = se(32'(i_cfg.cr_qp_offset));
          // chroma offsets, weighted pred and bipred, bypass, tiles, WPP
          16: o_field = u(6, 32'(0));
          // loop filter across slices, deblocking control, override
          17: o_field = u(3, 32'(3'b110));
          18: o_field = u(1, 32'(i_cfg.deblock_dis));
          19: o_field = deblock_on ? se(32'(i_cfg.beta_offset_div2)) : FIELD_NONE;
          20: o_field = deblock_on ? se(32'(i_cfg.tc_offset_div2)) : FIELD_NONE;
          21: o_field = u(2, 32'(0));
          22: o_field = ue(0);
          23: o_field = u(2, 32'(0));
          default: o_field = FIELD_END;
        endcase
      end

      NAL_SLICE: begin
        case (int'(i_step))
          0: o_field = u(16, 32'({1'b0, NAL_TYPE_IDR_N_LP, 6'd0, 3'd1}));
          1: o_field = u(1, 32'(i_addr == '0));
          2: o_field = u(1, 32'(0));
          3: o_field = ue(0);
          4: o_field = (i_addr != '0 && byte_limit) ? u(1, 32'(i_dependent)) : FIELD_NONE;
          5: o_field = (i_addr != '0) ? u(6'(i_addr_bits), 32'(i_addr)) : FIELD_NONE;
          6: o_field = i_dependent ? FIELD_NONE : ue(2);
          7: o_field = i_dependent ? FIELD_NONE : u(2, 32'({i_cfg.sao_luma, i_cfg.sao_chroma}));
          8: o_field = i_dependent ? FIELD_NONE : se(0);
          9: begin
            if (!i_dependent && (i_cfg.sao_luma || i_cfg.sao_chroma || deblock_on)) begin
              o_field = u(1, 32'(1));
            end else begin
              o_field = FIELD_NONE;
            end
          end
          default: o_field = FIELD_END;
        endcase
      end

      default: o_field = FIELD_END;
    endcase
  end

endmodule
