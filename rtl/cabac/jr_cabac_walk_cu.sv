// Syntax of the CU being walked
//
// From the CU word, the CTU's splits and the depths of the neighbours we list the
// items that the CU and its TU tu_r code, and form the op of the first pending
// one. Its bypass string rides with it, and what does not fit in its cycle is
// handed back to the walker as a tail.
module jr_cabac_walk_cu
  import jr_pkg::*;
  import jr_cabac_pkg::*;
  import jr_cabac_bin_pkg::*;
#(
    parameter int CELL_W = 11
) (
    input jr_rec_ctu_t                   i_ctu,
    input jr_rec_cu_t                    i_cu,
    input logic        [       1:0]      i_tu,
    input logic        [       2:0]      i_step,
    input logic                          i_qp_done,
    input logic        [ ITEMS-1:0]      i_done,
    input logic                          i_left_ok,
    input logic                          i_up_ok,
    input logic        [      20:0]      i_prev_split,
    input logic        [       7:0][1:0] i_above,
    input logic        [CELL_W-1:0]      i_pic_cells_w,
    input logic        [CELL_W-1:0]      i_pic_cells_h,

    // Pending items
    output logic [ITEMS-1:0] o_todo,
    output logic [ITEMS-1:0] o_todo_after,
    output logic [      4:0] o_item,
    output logic [      4:0] o_next_item,
    output logic             o_item_is_tb,
    output logic             o_next_is_tb,
    output logic             o_last_tu,

    // Op of the first pending item when it is not a TB
    output logic                    o_syntax,
    output logic [   CTX_IDX_W-1:0] o_ctx,
    output logic                    o_bin,
    output logic [BYPASS_CNT_W-1:0] o_byp_count,
    output logic [  BYPASS_MAX-1:0] o_byp_bits,
    output logic                    o_item_ends,
    output logic                    o_tail,
    output logic [        BS_W-1:0] o_tail_bits,
    output logic [    BS_LEN_W-1:0] o_tail_len
);

  // CU shape
  logic is64;
  logic is8;
  logic [1:0] cu_depth;
  logic [2:0] pu_count;
  logic root_cb;
  logic root_cr;
  logic tu_cbf_luma;
  logic tu_cbf_cb;
  logic tu_cbf_cr;
  logic tu_res_cb;
  logic tu_res_cr;
  logic [6:0] qp_abs;

  always_comb begin
    is64 = i_cu.log2_size_m3 == 2'd3;
    is8 = i_cu.log2_size_m3 == 2'd0;
    cu_depth = 2'd3 - i_cu.log2_size_m3;
    pu_count = i_cu.part_nxn ? 3'd4 : 3'd1;
    root_cb = is64 ? (i_cu.cbf_cb != '0) : i_cu.cbf_cb[0];
    root_cr = is64 ? (i_cu.cbf_cr != '0) : i_cu.cbf_cr[0];
    tu_cbf_luma = i_cu.cbf_luma[i_tu];
    tu_cbf_cb = is64 ? i_cu.cbf_cb[i_tu] : i_cu.cbf_cb[0];
    tu_cbf_cr = is64 ? i_cu.cbf_cr[i_tu] : i_cu.cbf_cr[0];
    tu_res_cb = tu_cbf_cb && (!i_cu.part_nxn || i_tu == 2'd3);
    tu_res_cr = tu_cbf_cr && (!i_cu.part_nxn || i_tu == 2'd3);
    qp_abs = i_cu.qp_delta[6] ? 7'(-i_cu.qp_delta) : 7'(i_cu.qp_delta);
  end

  // Split flags of the nodes whose corner is the CU corner, by depth
  logic [3:0] split_coded;
  logic [3:0][1:0] split_inc;
  logic [1:0] depth_left;
  logic [1:0] depth_up;
  logic avail_left;
  logic avail_up;
  logic [1:0] left_x16;
  logic [1:0] up_y16;

  always_comb begin
    left_x16 = 2'((i_cu.x8 - 3'd1) >> 1);
    up_y16   = 2'((i_cu.y8 - 3'd1) >> 1);
    if (i_cu.x8 != 3'd0) begin
      avail_left = 1'b1;
      depth_left = cell_depth(i_ctu.split, left_x16, i_cu.y8[2:1]);
    end else begin
      avail_left = i_left_ok;
      depth_left = cell_depth(i_prev_split, 2'd3, i_cu.y8[2:1]);
    end
    if (i_cu.y8 != 3'd0) begin
      avail_up = 1'b1;
      depth_up = cell_depth(i_ctu.split, i_cu.x8[2:1], up_y16);
    end else begin
      avail_up = i_up_ok;
      depth_up = i_above[i_cu.x8];
    end
    for (int d = 0; d < 4; d++) begin
      logic [3:0] cells;
      logic aligned;
      logic in_picture;
      cells = 4'd8 >> d;
      aligned = ((i_cu.x8 & 3'(cells - 4'd1)) == 3'd0) && ((i_cu.y8 & 3'(cells - 4'd1)) == 3'd0);
      in_picture = (CELL_W'({i_ctu.x, i_cu.x8}) + CELL_W'(cells) <= i_pic_cells_w) &&
          (CELL_W'({i_ctu.y, i_cu.y8}) + CELL_W'(cells) <= i_pic_cells_h);
      split_coded[d] = aligned && in_picture && d < 3 && 2'(d) <= cu_depth;
      split_inc[d] = 2'(avail_left && depth_left > 2'(d)) + 2'(avail_up && depth_up > 2'(d));
    end
  end

  // Bypass strings: prediction modes and the cu_qp_delta tail
  logic [BS_W-1:0] modes_bits;
  logic [BS_LEN_W-1:0] modes_len;
  logic [BS_W-1:0] qp_bits;
  logic [BS_LEN_W-1:0] qp_len;
  logic [BS_W-1:0] qp_shifted;
  logic [BS_LEN_W-1:0] qp_order;

  always_comb begin
    modes_bits = '0;
    modes_len  = '0;
    for (int pu = 0; pu < 4; pu++) begin
      if (3'(pu) < pu_count) begin
        if (i_cu.prev_intra_luma_pred_flag[pu]) begin
          if (i_cu.mpm_idx[pu] == 2'd0) begin
            modes_bits = modes_bits << 1;
            modes_len  = modes_len + 1'b1;
          end else begin
            modes_bits = (modes_bits << 2) | BS_W'({1'b1, i_cu.mpm_idx[pu] == 2'd2});
            modes_len  = modes_len + BS_LEN_W'(2);
          end
        end else begin
          modes_bits = (modes_bits << 5) | BS_W'(i_cu.rem_mode[pu]);
          modes_len  = modes_len + BS_LEN_W'(5);
        end
      end
    end

    // EG0 suffix of cu_qp_delta_abs above 5, then the sign
    qp_bits = '0;
    qp_len = '0;
    qp_shifted = BS_W'(qp_abs - 7'd4);
    qp_order = top_bit(qp_shifted);
    if (qp_abs >= 7'd5) begin
      qp_bits = ((BS_W'(1) << (qp_order + 1'b1)) - BS_W'(2)) << qp_order;
      qp_bits = qp_bits | (qp_shifted & ((BS_W'(1) << qp_order) - 1'b1));
      qp_len  = (qp_order << 1) + 1'b1;
    end
    if (qp_abs != '0) begin
      qp_bits = (qp_bits << 1) | BS_W'(i_cu.qp_delta[6]);
      qp_len  = qp_len + 1'b1;
    end
    modes_bits = modes_bits << (BS_W - int'(modes_len));
    qp_bits = qp_bits << (BS_W - int'(qp_len));
  end

  logic [ITEMS-1:0] items;
  logic [ITEMS-1:0] todo;
  logic [4:0] item;
  logic [ITEMS-1:0] todo_after;
  logic [4:0] next_item;
  logic next_is_tb;
  logic item_is_tb;
  logic last_tu;

  always_comb begin
    items = '0;
    items[3:0] = split_coded;
    items[I_PART] = is8;
    for (int pu = 0; pu < 4; pu++) items[int'(I_PREV0)+pu] = 3'(pu) < pu_count;
    items[I_CHROMA] = 1'b1;
    items[I_ROOT_CB] = 1'b1;
    items[I_ROOT_CR] = 1'b1;
    items[I_TU_CB] = is64 && root_cb;
    items[I_TU_CR] = is64 && root_cr;
    items[I_TU_LUMA] = 1'b1;
    items[I_QP] = i_cu.qp_delta_coded && !i_qp_done && (tu_cbf_luma || tu_cbf_cb || tu_cbf_cr);
    items[I_RES_Y] = tu_cbf_luma;
    items[I_RES_CB] = tu_res_cb;
    items[I_RES_CR] = tu_res_cr;
    todo = items & ~i_done;
    item = '0;
    for (int i = ITEMS - 1; i >= 0; i--) begin
      if (todo[i]) item = 5'(i);
    end
    todo_after = todo;
    todo_after[item] = 1'b0;
    next_item = '0;
    for (int i = ITEMS - 1; i >= 0; i--) begin
      if (todo_after[i]) next_item = 5'(i);
    end
    next_is_tb = todo_after != '0 && next_item >= 5'(I_RES_Y);
    item_is_tb = todo != '0 && item >= 5'(I_RES_Y);
    last_tu = !(is64 || i_cu.part_nxn) || i_tu == 2'd3;
  end

  // Op of the first pending item. The last prev_intra_luma_pred_flag carries the
  // mode string, and the last cu_qp_delta_abs prefix bin the suffix and sign.
  logic [2:0] qp_prefix_bins;
  logic [BS_W-1:0] string_bits;
  logic [BS_LEN_W-1:0] string_len;
  logic string_rides;

  assign qp_prefix_bins = (qp_abs < 7'd5) ? 3'(qp_abs) + 3'd1 : 3'd5;

  always_comb begin
    o_ctx = '0;
    o_bin = 1'b0;
    o_item_ends = 1'b1;
    string_bits = '0;
    string_len = '0;
    string_rides = 1'b0;
    case (item)
      5'd0, 5'd1, 5'd2, 5'd3: begin
        o_ctx = CTX_IDX_W'(CTX_SPLIT_CU) + CTX_IDX_W'(split_inc[item[1:0]]);
        o_bin = item[1:0] != cu_depth;
      end
      I_PART: begin
        o_ctx = CTX_IDX_W'(CTX_PART_MODE);
        o_bin = !i_cu.part_nxn;
      end
      5'd5, 5'd6, 5'd7, 5'd8: begin
        o_ctx = CTX_IDX_W'(CTX_PREV_INTRA);
        o_bin = i_cu.prev_intra_luma_pred_flag[2'(item-5'd5)];
        if (3'(item - 5'd4) == pu_count) begin
          string_bits  = modes_bits;
          string_len   = modes_len;
          string_rides = 1'b1;
        end
      end
      I_CHROMA: begin
        o_ctx = CTX_IDX_W'(CTX_CHROMA_MODE);
        o_bin = i_cu.chroma_pred_mode != 3'd4;
        string_bits = {i_cu.chroma_pred_mode[1:0], (BS_W - 2)'(0)};
        string_len = (i_cu.chroma_pred_mode != 3'd4) ? BS_LEN_W'(2) : '0;
        string_rides = 1'b1;
      end
      I_ROOT_CB: begin
        o_ctx = CTX_IDX_W'(CTX_CBF_CHROMA);
        o_bin = root_cb;
      end
      I_ROOT_CR: begin
        o_ctx = CTX_IDX_W'(CTX_CBF_CHROMA);
        o_bin = root_cr;
      end
      I_TU_CB: begin
        o_ctx = CTX_IDX_W'(CTX_CBF_CHROMA + 1);
        o_bin = tu_cbf_cb;
      end
      I_TU_CR: begin
        o_ctx = CTX_IDX_W'(CTX_CBF_CHROMA + 1);
        o_bin = tu_cbf_cr;
      end
      I_TU_LUMA: begin
        o_ctx = CTX_IDX_W'(CTX_CBF_LUMA) + CTX_IDX_W'(!is64 && !i_cu.part_nxn);
        o_bin = tu_cbf_luma;
      end
      I_QP: begin
        o_ctx = CTX_IDX_W'(CTX_QP_DELTA) + CTX_IDX_W'(i_step != '0);
        o_bin = 7'(i_step) < qp_abs;
        o_item_ends = i_step + 1'b1 == qp_prefix_bins;
        if (o_item_ends) begin
          string_bits  = qp_bits;
          string_len   = qp_len;
          string_rides = 1'b1;
        end
      end
      default: ;
    endcase
    o_byp_count = string_rides ? chunk_count(string_len) : '0;
    o_byp_bits = chunk_bits(string_bits[BS_W-1-:BYPASS_MAX], o_byp_count);
    o_tail = string_rides && string_len > BS_LEN_W'(BYPASS_MAX);
    o_tail_bits = string_bits << BYPASS_MAX;
    o_tail_len = string_len - BS_LEN_W'(BYPASS_MAX);
  end

  logic unused_fields;
  assign unused_fields = ^{i_ctu, i_cu};

  assign o_todo = todo;
  assign o_todo_after = todo_after;
  assign o_item = item;
  assign o_next_item = next_item;
  assign o_item_is_tb = item_is_tb;
  assign o_next_is_tb = next_is_tb;
  assign o_last_tu = last_tu;
  assign o_syntax = todo != '0 && !item_is_tb;

endmodule
