// SAO syntax of one CTU (sao, H.265 clause 7.3.8.3)
//
// The walker starts us with the CTU's SAO parameters and the availability of
// the left and upper CTUs in the slice. The merge flags and the first type bin
// of luma and of chroma go out as regular bins. Everything bypass-coded behind a
// type bin (its second bin, the offsets, and the signs and band position or the
// edge class, for Cb and then Cr under the chroma type) is one string that
// rides with it and then goes out four bins a cycle. We lay out both strings
// when the parameters are taken and pick each bin by its position.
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

  localparam int POS_W = 9;
  localparam int TAIL_W = 9;

  typedef enum logic [2:0] {
    S_IDLE,
    S_LEFT,
    S_UP,
    S_TYPE,
    S_STRING
  } sao_state_e;

  // Layout of one component inside its string: where each offset starts and
  // where its ones end, and the tail (signs and band position, or edge class)
  typedef struct packed {
    logic [3:0][POS_W-1:0] offset_start;
    logic [3:0][POS_W-1:0] ones_end;
    logic [POS_W-1:0]      tail_start;
    logic [TAIL_W-1:0]     tail_bits;
    logic [POS_W-1:0]      end_pos;
  } part_t;

  // sao_offset_abs is TR with cMax (1 << (Min(bitDepth, 10) - 5)) - 1
  function automatic part_t part_layout(input logic [3:0][5:0] offsets, input logic [4:0] band,
                                        input logic band_type, input logic has_class,
                                        input logic [1:0] eo_class, input logic [4:0] cmax,
                                        input logic [POS_W-1:0] start);
    part_t part;
    logic [POS_W-1:0] at;
    logic [5:0] magnitude;
    logic [TAIL_W-1:0] tail;
    logic [3:0] tail_len;
    at = start;
    tail = '0;
    tail_len = '0;
    for (int i = 0; i < 4; i++) begin
      magnitude = offsets[i][5] ? 6'(-offsets[i]) : offsets[i];
      part.offset_start[i] = at;
      part.ones_end[i] = at + POS_W'(magnitude);
      at = at + ((magnitude >= 6'(cmax)) ? POS_W'(cmax) : POS_W'(magnitude) + 1'b1);
      if (band_type && offsets[i] != '0) begin
        tail = (tail << 1) | TAIL_W'(offsets[i][5]);
        tail_len = tail_len + 1'b1;
      end
    end
    if (band_type) begin
      tail = (tail << 5) | TAIL_W'(band);
      tail_len = tail_len + 4'd5;
    end else if (has_class) begin
      tail = TAIL_W'(eo_class);
      tail_len = 4'd2;
    end
    part.tail_start = at;
    part.tail_bits = tail << (TAIL_W - int'(tail_len));
    part.end_pos = at + POS_W'(tail_len);
    return part;
  endfunction

  // Bin at position pos of a part, and whether the part holds it
  function automatic logic [1:0] part_bin(input part_t part, input logic [POS_W-1:0] pos);
    logic [3:0] tail_index;
    logic held;
    logic bin;
    held = 1'b0;
    bin  = 1'b0;
    for (int i = 0; i < 4; i++) begin
      if (pos >= part.offset_start[i] &&
          pos < ((i == 3) ? part.tail_start : part.offset_start[(i+1)%4])) begin
        held = 1'b1;
        bin  = pos < part.ones_end[i];
      end
    end
    tail_index = 4'(pos - part.tail_start);
    if (pos >= part.tail_start && pos < part.end_pos) begin
      held = 1'b1;
      bin  = part.tail_bits[TAIL_W-1-int'(tail_index)];
    end
    return {held, bin};
  endfunction

  sao_state_e state_r, state_nxt;
  logic merge_left_r;
  logic merge_up_r;
  logic [1:0] type_luma_r;
  logic [1:0] type_chroma_r;
  logic up_ok_r;
  logic chroma_r, chroma_nxt;
  logic [POS_W-1:0] pos_r, pos_nxt;
  part_t luma_r;
  part_t cb_r;
  part_t cr_r;

  jr_bin_op_t op;
  logic op_valid;

  // Both strings, laid out as the parameters are taken. Each starts with the
  // second type bin at position 0.
  logic [4:0] cmax;
  part_t luma_part;
  part_t cb_part;
  part_t cr_part;

  assign cmax = (BIT_DEPTH == 10 && i_p010) ? 5'd31 : 5'd7;

  always_comb begin
    luma_part = part_layout(
      i_sao.offset[0],
      i_sao.band_pos[0],
      i_sao.type_luma == 2'd1,
      1'b1,
      i_sao.eo_luma,
      cmax,
      POS_W'(1)
    );
    cb_part = part_layout(
      i_sao.offset[1],
      i_sao.band_pos[1],
      i_sao.type_chroma == 2'd1,
      1'b1,
      i_sao.eo_chroma,
      cmax,
      POS_W'(1)
    );
    cr_part = part_layout(
      i_sao.offset[2],
      i_sao.band_pos[2],
      i_sao.type_chroma == 2'd1,
      1'b0,
      2'd0,
      cmax,
      cb_part.end_pos
    );
  end

  // Four bins of the current string from pos_r
  logic [1:0] sao_type;
  logic [POS_W-1:0] string_len;
  logic [POS_W-1:0] left;
  logic [BYPASS_MAX-1:0] chunk;
  logic [BYPASS_CNT_W-1:0] chunk_len;
  logic string_last;

  always_comb begin
    sao_type = chroma_r ? type_chroma_r : type_luma_r;
    if (sao_type == 2'd0) begin
      string_len = '0;
    end else begin
      string_len = chroma_r ? cr_r.end_pos : luma_r.end_pos;
    end
    for (int k = 0; k < BYPASS_MAX; k++) begin
      logic [POS_W-1:0] pos;
      logic [1:0] first;
      logic [1:0] second;
      pos = pos_r + POS_W'(k);
      first = part_bin(chroma_r ? cb_r : luma_r, pos);
      second = part_bin(cr_r, pos);
      if (pos == '0) begin
        chunk[BYPASS_MAX-1-k] = sao_type == 2'd2;
      end else if (first[1]) begin
        chunk[BYPASS_MAX-1-k] = first[0];
      end else begin
        chunk[BYPASS_MAX-1-k] = chroma_r && second[1] && second[0];
      end
    end
    left = string_len - pos_r;
    chunk_len = (left < POS_W'(BYPASS_MAX)) ? BYPASS_CNT_W'(left) : BYPASS_CNT_W'(BYPASS_MAX);
    string_last = left <= POS_W'(BYPASS_MAX);
  end

  // What follows the current string
  logic last_string;
  assign last_string = chroma_r || !i_sao_chroma;

  always_comb begin
    state_nxt = state_r;
    chroma_nxt = chroma_r;
    pos_nxt = pos_r;
    op = '0;
    op.op = OP_BINS;
    op_valid = 1'b0;
    o_done = 1'b0;

    case (state_r)
      S_IDLE: begin
        if (i_start) begin
          chroma_nxt = !i_sao_luma;
          pos_nxt = '0;
          state_nxt = i_left_ok ? S_LEFT : i_up_ok ? S_UP : S_TYPE;
        end
      end

      // A merge flag of 1 ends the syntax
      S_LEFT, S_UP: begin
        op_valid = 1'b1;
        op.regular = 1'b1;
        op.ctx = CTX_IDX_W'(CTX_SAO_MERGE);
        op.bin = (state_r == S_LEFT) ? merge_left_r : merge_up_r;
        if (i_op_ready) begin
          if (op.bin) begin
            o_done = 1'b1;
            state_nxt = S_IDLE;
          end else begin
            state_nxt = (state_r == S_LEFT && up_ok_r) ? S_UP : S_TYPE;
          end
        end
      end

      // Cr shares the chroma type and class, so only luma and Cb code a type
      S_TYPE, S_STRING: begin
        op_valid = 1'b1;
        op.regular = state_r == S_TYPE;
        op.ctx = CTX_IDX_W'(CTX_SAO_TYPE);
        op.bin = state_r == S_TYPE && sao_type != 2'd0;
        op.byp_count = chunk_len;
        op.byp_bits = chunk_bits(chunk, chunk_len);
        if (i_op_ready) begin
          pos_nxt = pos_r + POS_W'(BYPASS_MAX);
          if (string_last) begin
            pos_nxt = '0;
            chroma_nxt = 1'b1;
            o_done = last_string;
            state_nxt = last_string ? S_IDLE : S_TYPE;
          end else begin
            state_nxt = S_STRING;
          end
        end
      end

      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= S_IDLE;
      chroma_r <= 1'b0;
      pos_r    <= '0;
    end else begin
      state_r  <= state_nxt;
      chroma_r <= chroma_nxt;
      pos_r    <= pos_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_start) begin
      merge_left_r  <= i_sao.merge_left;
      merge_up_r    <= i_sao.merge_up;
      type_luma_r   <= i_sao.type_luma;
      type_chroma_r <= i_sao.type_chroma;
      up_ok_r       <= i_up_ok;
      luma_r        <= luma_part;
      cb_r          <= cb_part;
      cr_r          <= cr_part;
    end
  end

  assign o_op_valid = op_valid;
  assign o_op = op;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);

  a_string_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_STRING |-> pos_r < string_len);
`endif

endmodule
