// SAO syntax of one CTU (sao, H.265 clause 7.3.8.3)
//
// The walker starts us with the CTU's SAO parameters and the availability of
// the left and upper CTUs in the slice. The merge flags and type bins go out
// as regular bins, and each offset and each component's tail (signs and band
// position, or edge class) as a bypass string, four bins a cycle. Items that
// are not coded are skipped, so every cycle from start to done carries an op.
module jr_cabac_sao
  import jr_pkg::*;
  import jr_cabac_pkg::*;
  import jr_cabac_bin_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sao_luma,
    input logic i_sao_chroma,
    input logic i_p010,

    input  logic    i_start,
    input  jr_sao_t i_sao,
    input  logic    i_left_ok,
    input  logic    i_up_ok,
    output logic    o_done,

    output logic       o_op_valid,
    input  logic       i_op_ready,
    output jr_bin_op_t o_op
);

  localparam int TAIL_W = 9;

  typedef enum logic [2:0] {
    S_IDLE,
    S_LEFT,
    S_UP,
    S_TYPE,
    S_OFFSET,
    S_TAIL,
    S_BYPASS
  } sao_state_e;

  sao_state_e state_r, state_nxt;
  sao_state_e bs_ret_r, bs_ret_nxt;
  jr_sao_t sao_r;
  logic up_ok_r;
  logic [1:0] comp_r, comp_nxt;
  logic [1:0] index_r, index_nxt;
  logic [BS_W-1:0] bs_bits_r, bs_bits_nxt;
  logic [BS_LEN_W-1:0] bs_len_r, bs_len_nxt;

  jr_bin_op_t op;
  logic op_valid;

  // Offsets, type and strings of component comp_r
  logic [3:0][5:0] offsets;
  logic [4:0] band;
  logic [4:0] cmax;
  logic [1:0] sao_type;
  logic [5:0] offset_abs;
  logic [BS_W-1:0] offset_bits;
  logic [BS_LEN_W-1:0] offset_len;
  logic [TAIL_W-1:0] tail_short;
  logic [BS_W-1:0] tail_bits;
  logic [BS_LEN_W-1:0] tail_len;

  always_comb begin
    case (comp_r)
      2'd0: begin
        offsets = sao_r.offset[0];
        band = sao_r.band_pos[0];
      end
      2'd1: begin
        offsets = sao_r.offset[1];
        band = sao_r.band_pos[1];
      end
      default: begin
        offsets = sao_r.offset[2];
        band = sao_r.band_pos[2];
      end
    endcase

    // sao_offset_abs is TR with cMax (1 << (Min(bitDepth, 10) - 5)) - 1, built left aligned
    cmax = (BIT_DEPTH == 10 && i_p010) ? 5'd31 : 5'd7;
    sao_type = (comp_r == 2'd0) ? sao_r.type_luma : sao_r.type_chroma;
    offset_abs = offsets[index_r][5] ? 6'(-offsets[index_r]) : offsets[index_r];
    if (offset_abs >= 6'(cmax)) begin
      offset_bits = ~({BS_W{1'b1}} >> cmax);
      offset_len  = BS_LEN_W'(cmax);
    end else begin
      offset_bits = ~({BS_W{1'b1}} >> offset_abs);
      offset_len  = BS_LEN_W'(offset_abs) + 1'b1;
    end

    // Signs and band position, or the edge class of luma and Cb
    tail_short = '0;
    tail_len   = '0;
    if (sao_type == 2'd1) begin
      for (int i = 0; i < 4; i++) begin
        if (offsets[i] != '0) begin
          tail_short = (tail_short << 1) | TAIL_W'(offsets[i][5]);
          tail_len   = tail_len + 1'b1;
        end
      end
      tail_short = (tail_short << 5) | TAIL_W'(band);
      tail_len   = tail_len + BS_LEN_W'(5);
    end else if (comp_r == 2'd0) begin
      tail_short = TAIL_W'(sao_r.eo_luma);
      tail_len   = BS_LEN_W'(2);
    end else if (comp_r == 2'd1) begin
      tail_short = TAIL_W'(sao_r.eo_chroma);
      tail_len   = BS_LEN_W'(2);
    end
    tail_bits = {tail_short << (TAIL_W - int'(tail_len)), {(BS_W - TAIL_W) {1'b0}}};
  end

  // Item after the current one, skipping what is not coded, so that every cycle
  // from start to done carries an op
  sao_state_e type_first;
  logic [1:0] type_first_comp;
  sao_state_e after_state;
  logic [1:0] after_comp;
  logic [1:0] after_index;
  logic after_done;

  always_comb begin
    type_first = S_TYPE;
    type_first_comp = i_sao_luma ? 2'd0 : 2'd1;
    after_state = S_IDLE;
    after_comp = comp_r;
    after_index = '0;
    after_done = 1'b0;
    case (state_r)
      S_LEFT: begin
        after_state = up_ok_r ? S_UP : type_first;
        after_comp  = type_first_comp;
      end
      S_UP: begin
        after_state = type_first;
        after_comp  = type_first_comp;
      end
      S_TYPE: begin
        if (sao_type != 2'd0) begin
          after_state = S_OFFSET;
        end else if (comp_r == 2'd0 && i_sao_chroma) begin
          after_state = S_TYPE;
          after_comp  = 2'd1;
        end else begin
          after_done = 1'b1;
        end
      end
      S_OFFSET: begin
        after_index = index_r + 1'b1;
        if (index_r != 2'd3) begin
          after_state = S_OFFSET;
        end else if (tail_len != '0) begin
          after_state = S_TAIL;
        end else begin
          after_done = 1'b1;
        end
      end
      S_TAIL: begin
        if (comp_r == 2'd0 && i_sao_chroma) begin
          after_state = S_TYPE;
          after_comp  = 2'd1;
        end else if (comp_r == 2'd1) begin
          after_state = S_OFFSET;
          after_comp  = 2'd2;
        end else begin
          after_done = 1'b1;
        end
      end
      default: after_done = 1'b1;
    endcase
  end

  // Next state and ops
  logic [BS_W-1:0] item_bits;
  logic [BS_LEN_W-1:0] item_len;

  always_comb begin
    state_nxt = state_r;
    bs_ret_nxt = bs_ret_r;
    comp_nxt = comp_r;
    index_nxt = index_r;
    bs_bits_nxt = bs_bits_r;
    bs_len_nxt = bs_len_r;
    op = '0;
    op.op = OP_BINS;
    op_valid = 1'b0;
    o_done = 1'b0;
    item_bits = '0;
    item_len = '0;

    case (state_r)
      S_IDLE: begin
        if (i_start) begin
          comp_nxt  = i_sao_luma ? 2'd0 : 2'd1;
          index_nxt = '0;
          state_nxt = i_left_ok ? S_LEFT : i_up_ok ? S_UP : S_TYPE;
        end
      end

      S_LEFT, S_UP: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_SAO_MERGE);
        op.bin = (state_r == S_LEFT) ? sao_r.merge_left : sao_r.merge_up;
      end

      // Cr shares the chroma type and class, so only luma and Cb code a type
      S_TYPE: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_SAO_TYPE);
        op.bin = sao_type != 2'd0;
        op.byp_count = BYPASS_CNT_W'(sao_type != 2'd0);
        op.byp_bits = BYPASS_MAX'(sao_type == 2'd2);
      end

      S_OFFSET: begin
        op_valid  = 1'b1;
        item_bits = offset_bits;
        item_len  = offset_len;
      end

      S_TAIL: begin
        op_valid  = 1'b1;
        item_bits = tail_bits;
        item_len  = tail_len;
      end

      S_BYPASS: begin
        op_valid = 1'b1;
        op.byp_count = chunk_count(bs_len_r);
        op.byp_bits = chunk_bits(bs_bits_r[BS_W-1-:BYPASS_MAX], op.byp_count);
        if (i_op_ready) begin
          bs_bits_nxt = bs_bits_r << BYPASS_MAX;
          bs_len_nxt  = bs_len_r - BS_LEN_W'(op.byp_count);
          if (bs_len_r <= BS_LEN_W'(BYPASS_MAX)) begin
            state_nxt = bs_ret_r;
            o_done = bs_ret_r == S_IDLE;
          end
        end
      end

      default: state_nxt = S_IDLE;
    endcase

    // Bypass strings start in their own cycle, four bins at a time
    if (state_r == S_OFFSET || state_r == S_TAIL) begin
      op.byp_count = chunk_count(item_len);
      op.byp_bits  = chunk_bits(item_bits[BS_W-1-:BYPASS_MAX], op.byp_count);
    end

    // A merge flag of 1 ends the syntax, as does the last coded item
    if (op_valid && i_op_ready && state_r != S_BYPASS) begin
      comp_nxt  = after_comp;
      index_nxt = after_index;
      if ((state_r == S_LEFT && sao_r.merge_left) || (state_r == S_UP && sao_r.merge_up)) begin
        o_done = 1'b1;
        state_nxt = S_IDLE;
      end else if (item_len > BS_LEN_W'(BYPASS_MAX)) begin
        bs_bits_nxt = item_bits << BYPASS_MAX;
        bs_len_nxt  = item_len - BS_LEN_W'(BYPASS_MAX);
        bs_ret_nxt  = after_done ? S_IDLE : after_state;
        state_nxt   = S_BYPASS;
      end else begin
        o_done = after_done;
        state_nxt = after_done ? S_IDLE : after_state;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= S_IDLE;
      bs_ret_r <= S_IDLE;
      comp_r   <= '0;
      index_r  <= '0;
      bs_len_r <= '0;
    end else begin
      state_r  <= state_nxt;
      bs_ret_r <= bs_ret_nxt;
      comp_r   <= comp_nxt;
      index_r  <= index_nxt;
      bs_len_r <= bs_len_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_nxt == S_BYPASS) begin
      bs_bits_r <= bs_bits_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_start) begin
      sao_r   <= i_sao;
      up_ok_r <= i_up_ok;
    end
  end

  assign o_op_valid = op_valid;
  assign o_op = op;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);

  a_bypass_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_BYPASS |-> bs_len_r != '0);
`endif

endmodule
