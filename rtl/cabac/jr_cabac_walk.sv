// CTU record walker of the coder
//
// We read the CTU, CU and TU header words of the coefficient ring in order and
// turn every syntax element outside the residual and SAO into coder ops: the
// segment start and context load, and per CU the items that jr_cabac_walk_cu
// lists (split flags on its path, modes, transform tree and cu_qp_delta). Each
// cycle the first pending item goes out, so elements that are not coded cost no
// cycle. Each coded TB is handed to jr_cabac_resid with its header and ring
// address. The word at the ring cursor is read ahead whenever the port is free.
// Under a byte limit we read the next CTU's word after the last CU and wait for
// jr_cabac_seg to say whether this CTU ends its segment.
module jr_cabac_walk
  import jr_pkg::*;
  import jr_cabac_pkg::*;
  import jr_cabac_bin_pkg::*;
#(
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_abort,

    // Coefficient ring
    input  logic [  RING_AW:0] i_commit_ptr,
    output logic [  RING_AW:0] o_rd_ptr,
    output logic               o_ring_rd_en,
    output logic [RING_AW-1:0] o_ring_rd_addr,
    input  logic [ RING_W-1:0] i_ring_rd_data,

    // SAO parameters
    input  logic i_sao_valid,
    output logic o_sao_ready,
    output logic o_sao_start,
    output logic o_left_ok,
    output logic o_up_ok,
    input  logic i_sao_done,

    // Context set of the frame
    input logic i_init_busy,

    // Residual coder
    output logic                     o_tb_start,
    output jr_rec_tu_t               o_tb_hdr,
    output logic       [RING_AW-1:0] o_tb_base,
    input  logic                     i_tb_done,
    input  logic                     i_port_free,

    // Segment check before each CTU under a byte limit
    output logic        o_seg_check,
    output logic [31:0] o_seg_bound,
    input  logic        i_seg_drained,
    input  logic        i_seg_done,
    input  logic        i_seg_break,

    // Coder ops
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output jr_bin_op_t o_op,

    // Cycle accounting
    output logic o_ctu_open,
    output logic o_ctu_close,
    output logic o_sao_wait,
    output logic o_init_wait,
    output logic o_ring_wait,
    output logic o_drain_wait,
    output logic o_busy
);

  localparam int PTR_W = RING_AW + 1;
  localparam int LINE_CTUS = MAX_PIC_WIDTH / CTB_SIZE;
  localparam int CELL_W = PIC_DIM_W - 2;

  typedef enum logic [5:0] {
    W_IDLE,
    W_CTU_RD,
    W_SEG_START,
    W_CTX_LOAD,
    W_SAO_WAIT,
    W_SAO_RUN,
    W_CU_CHECK,
    W_CU,
    W_TB_RUN,
    W_TERM,
    W_SEG_END,
    W_FRAME_END,
    W_BYPASS,
    W_SEG_PEEK,
    W_SEG_READ,
    W_SEG_WAIT
  } walk_state_e;

  walk_state_e state_r, state_nxt;
  walk_state_e bs_ret_r, bs_ret_nxt;
  logic [PTR_W-1:0] cursor_r, cursor_nxt;
  logic [PTR_W-1:0] ctu_end_r, ctu_end_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  jr_rec_ctu_t ctu_r;
  jr_rec_cu_t cu_r;
  logic [2:0] step_r, step_nxt;
  logic [1:0] tu_r, tu_nxt;
  logic qp_done_r, qp_done_nxt;
  logic [BS_W-1:0] bs_bits_r, bs_bits_nxt;
  logic [BS_LEN_W-1:0] bs_len_r, bs_len_nxt;
  logic left_ok_r;
  logic up_ok_r;
  logic [20:0] prev_split_r;
  logic [7:0][1:0] above_r;
  logic [LINE_CTUS-1:0][7:0][1:0] line_r;
  logic word_ready_r;
  logic seg_break_r;
  logic [31:0] seg_bound_r;

  logic load_ctu;
  logic load_cu;
  logic ctu_done;
  logic next_cu;

  jr_bin_op_t op;
  logic op_valid;

  // Ring word fields
  logic [1:0] rd_kind;
  jr_rec_ctu_t rd_ctu;
  jr_rec_cu_t rd_cu;
  jr_rec_tu_t rd_tu;

  assign rd_kind = i_ring_rd_data[RING_KIND_LSB+:2];
  assign rd_ctu  = i_ring_rd_data[$bits(jr_rec_ctu_t)-1:0];
  assign rd_cu   = i_ring_rd_data[$bits(jr_rec_cu_t)-1:0];
  assign rd_tu   = i_ring_rd_data[RING_TU_LSB+:$bits(jr_rec_tu_t)];

  // Picture geometry in 8x8 cells and CTUs
  logic [  CELL_W-1:0] pic_cells_w;
  logic [  CELL_W-1:0] pic_cells_h;
  logic [CTU_ADDR_W:0] pic_ctus_w;

  // Taken while no CTU is open, because the job fields hold for the whole frame
  always_ff @(posedge i_clk) begin
    if (state_r == W_IDLE) begin
      pic_cells_w <= CELL_W'((i_cfg.pic_w + PIC_DIM_W'(7)) >> 3);
      pic_cells_h <= CELL_W'((i_cfg.pic_h + PIC_DIM_W'(7)) >> 3);
      pic_ctus_w  <= (CTU_ADDR_W + 1)'((i_cfg.pic_w + PIC_DIM_W'(63)) >> 6);
    end
  end

  // CU syntax
  logic [ITEMS-1:0] done_r, done_nxt;
  logic [ITEMS-1:0] todo;
  logic [ITEMS-1:0] todo_after;
  logic [4:0] item;
  logic [4:0] next_item;
  logic item_is_tb;
  logic next_is_tb;
  logic last_tu;
  logic cu_syntax;
  logic [CTX_IDX_W-1:0] cu_ctx;
  logic cu_bin;
  logic [BYPASS_CNT_W-1:0] cu_byp_count;
  logic [BYPASS_MAX-1:0] cu_byp_bits;
  logic cu_item_ends;
  logic cu_tail;
  logic [BS_W-1:0] cu_tail_bits;
  logic [BS_LEN_W-1:0] cu_tail_len;

  jr_cabac_walk_cu #(
      .CELL_W(CELL_W)
  ) u_cu (
      .i_ctu        (ctu_r),
      .i_cu         (cu_r),
      .i_tu         (tu_r),
      .i_step       (step_r),
      .i_qp_done    (qp_done_r),
      .i_done       (done_r),
      .i_left_ok    (left_ok_r),
      .i_up_ok      (up_ok_r),
      .i_prev_split (prev_split_r),
      .i_above      (above_r),
      .i_pic_cells_w(pic_cells_w),
      .i_pic_cells_h(pic_cells_h),
      .o_todo       (todo),
      .o_todo_after (todo_after),
      .o_item       (item),
      .o_next_item  (next_item),
      .o_item_is_tb (item_is_tb),
      .o_next_is_tb (next_is_tb),
      .o_last_tu    (last_tu),
      .o_syntax     (cu_syntax),
      .o_ctx        (cu_ctx),
      .o_bin        (cu_bin),
      .o_byp_count  (cu_byp_count),
      .o_byp_bits   (cu_byp_bits),
      .o_item_ends  (cu_item_ends),
      .o_tail       (cu_tail),
      .o_tail_bits  (cu_tail_bits),
      .o_tail_len   (cu_tail_len)
  );

  // Next state and ops
  logic seg_last;
  logic seg_ends;
  logic seg_checked;
  walk_state_e after_cus;

  // Under a byte limit the next CTU's bound decides whether this CTU ends its segment
  assign seg_last = ctu_r.last_in_slice || ctu_r.last_in_frame;
  assign seg_ends = seg_last || seg_break_r;
  assign seg_checked = i_cfg.slice_bytes != '0 && !seg_last;
  assign after_cus = seg_checked ? W_SEG_PEEK : W_TERM;

  always_comb begin
    state_nxt = state_r;
    bs_ret_nxt = bs_ret_r;
    cursor_nxt = cursor_r;
    ctu_end_nxt = ctu_end_r;
    step_nxt = step_r;
    tu_nxt = tu_r;
    qp_done_nxt = qp_done_r;
    done_nxt = done_r;
    bs_bits_nxt = bs_bits_r;
    bs_len_nxt = bs_len_r;

    op = '0;
    op.op = OP_BINS;
    op.tag = ctu_r.tag;
    op.addr = ctu_r.addr;
    op_valid = 1'b0;
    o_ring_rd_en = 1'b0;
    o_ring_rd_addr = cursor_r[RING_AW-1:0];
    o_sao_ready = 1'b0;
    o_sao_start = 1'b0;
    next_cu = 1'b0;
    o_tb_start = 1'b0;
    load_ctu = 1'b0;
    load_cu = 1'b0;
    ctu_done = 1'b0;

    case (state_r)
      W_IDLE: begin
        if (cursor_r != i_commit_ptr) begin
          o_ring_rd_en = 1'b1;
          cursor_nxt = cursor_r + 1'b1;
          state_nxt = W_CTU_RD;
        end
      end

      // The first CU word is read while the CTU word is taken. A CTU always has one.
      W_CTU_RD: begin
        load_ctu = 1'b1;
        o_ring_rd_en = 1'b1;
        ctu_end_nxt = cursor_r - 1'b1 + PTR_W'(rd_ctu.words);
        state_nxt = (rd_ctu.first_in_slice || seg_break_r) ? W_SEG_START : W_SAO_WAIT;
      end

      // Segment start. A dependent segment keeps the contexts it has.
      W_SEG_START: begin
        op_valid = 1'b1;
        op.op = OP_SEG_START;
        op.dependent = !ctu_r.first_in_slice;
        if (i_op_ready) state_nxt = ctu_r.first_in_slice ? W_CTX_LOAD : W_SAO_WAIT;
      end

      W_CTX_LOAD: begin
        if (!i_init_busy) begin
          op_valid = 1'b1;
          op.op = OP_CTX_LOAD;
          if (i_op_ready) state_nxt = W_SAO_WAIT;
        end
      end

      // SAO syntax
      W_SAO_WAIT: begin
        if (i_sao_valid) begin
          o_sao_ready = 1'b1;
          o_sao_start = i_cfg.sao_luma || i_cfg.sao_chroma;
          if (i_cfg.sao_luma || i_cfg.sao_chroma) begin
            state_nxt = W_SAO_RUN;
          end else begin
            next_cu = 1'b1;
          end
        end
      end

      W_SAO_RUN: begin
        if (i_sao_done) next_cu = 1'b1;
      end

      // Coding units
      W_CU_CHECK: begin
        step_nxt = '0;
        tu_nxt = '0;
        qp_done_nxt = 1'b0;
        done_nxt = '0;
        if (cursor_r == ctu_end_r) begin
          state_nxt = after_cus;
        end else if (word_ready_r) begin
          load_cu = 1'b1;
          cursor_nxt = cursor_r + 1'b1;
          state_nxt = W_CU;
        end
      end

      W_CU: begin
        if (todo == '0) begin
          if (last_tu) begin
            next_cu = 1'b1;
          end else begin
            tu_nxt   = tu_r + 1'b1;
            done_nxt = done_r & ~TU_ITEMS;
          end
        end else if (cu_syntax) begin
          op_valid = 1'b1;
          op.regular = 1'b1;
          op.ctx = cu_ctx;
          op.bin = cu_bin;
          op.byp_count = cu_byp_count;
          op.byp_bits = cu_byp_bits;
          if (cu_tail) begin
            bs_bits_nxt = cu_tail_bits;
            bs_len_nxt  = cu_tail_len;
            bs_ret_nxt  = W_CU;
            if (i_op_ready) state_nxt = W_BYPASS;
          end
          if (i_op_ready) begin
            if (item == I_QP) begin
              step_nxt = step_r + 1'b1;
              if (cu_item_ends) begin
                qp_done_nxt = 1'b1;
                done_nxt[item] = 1'b1;
              end
            end else begin
              done_nxt[item] = 1'b1;
            end

            // A TB that follows starts with this op, so the residual goes on without a gap
            if (done_nxt[item] && state_nxt == W_CU && next_is_tb && word_ready_r) begin
              o_tb_start = 1'b1;
              cursor_nxt = cursor_r + PTR_W'(rd_tu.num_cg);
              done_nxt[next_item] = 1'b1;
              state_nxt = W_TB_RUN;
            end

            // The last item of a TU moves on to the next TU or CU at once
            if (done_nxt[item] && state_nxt == W_CU && todo_after == '0) begin
              if (last_tu) begin
                next_cu = 1'b1;
              end else begin
                tu_nxt   = tu_r + 1'b1;
                done_nxt = done_nxt & ~TU_ITEMS;
              end
            end
          end

          // Residual: the TU header is the word at the cursor
        end else if (word_ready_r) begin
          o_tb_start = 1'b1;
          cursor_nxt = cursor_r + PTR_W'(rd_tu.num_cg);
          done_nxt[item] = 1'b1;
          state_nxt = W_TB_RUN;
        end
      end

      // A TB right behind the one that ends starts in its last cycle
      W_TB_RUN: begin
        if (i_tb_done) begin
          if (item_is_tb && word_ready_r) begin
            o_tb_start = 1'b1;
            cursor_nxt = cursor_r + PTR_W'(rd_tu.num_cg);
            done_nxt[item] = 1'b1;
          end else if (todo == '0 && last_tu) begin
            next_cu = 1'b1;
          end else if (todo == '0) begin
            tu_nxt = tu_r + 1'b1;
            done_nxt = done_r & ~TU_ITEMS;
            state_nxt = W_CU;
          end else begin
            state_nxt = W_CU;
          end
        end
      end

      // Segment check. The cursor already points at the next CTU's word.
      W_SEG_PEEK: begin
        if (cursor_r != i_commit_ptr) begin
          o_ring_rd_en = 1'b1;
          state_nxt = W_SEG_READ;
        end
      end

      W_SEG_READ: begin
        state_nxt = W_SEG_WAIT;
      end

      W_SEG_WAIT: begin
        if (i_seg_done) state_nxt = W_TERM;
      end

      // CTU end, segment end and frame end. The last op of the CTU closes it.
      W_TERM: begin
        op_valid = 1'b1;
        op.op = OP_TERM;
        op.bin = seg_ends;
        op.ctu_end = !seg_ends;
        if (i_op_ready) begin
          ctu_done  = !seg_ends;
          state_nxt = seg_ends ? W_SEG_END : W_IDLE;
        end
      end

      W_SEG_END: begin
        op_valid = 1'b1;
        op.op = OP_SEG_END;
        op.addr = '0;
        op.ctu_end = !ctu_r.last_in_frame;
        if (i_op_ready) begin
          ctu_done  = !ctu_r.last_in_frame;
          state_nxt = ctu_r.last_in_frame ? W_FRAME_END : W_IDLE;
        end
      end

      W_FRAME_END: begin
        op_valid = 1'b1;
        op.op = OP_FRAME_END;
        op.addr = '0;
        op.ctu_end = 1'b1;
        if (i_op_ready) begin
          ctu_done  = 1'b1;
          state_nxt = W_IDLE;
        end
      end

      W_BYPASS: begin
        op_valid = 1'b1;
        op.byp_count = (bs_len_r >= BS_LEN_W'(BYPASS_MAX)) ? BYPASS_CNT_W'(BYPASS_MAX) :
            BYPASS_CNT_W'(bs_len_r);
        op.byp_bits = bs_bits_r[BS_W-1-:BYPASS_MAX] >> (BYPASS_MAX - int'(op.byp_count));
        if (i_op_ready) begin
          bs_bits_nxt = bs_bits_r << BYPASS_MAX;
          bs_len_nxt  = bs_len_r - BS_LEN_W'(op.byp_count);
          if (bs_len_r <= BS_LEN_W'(BYPASS_MAX)) begin
            state_nxt = bs_ret_r;

            // The item behind the string goes on without a gap, as after a regular bin
            if (todo == '0 && last_tu) begin
              next_cu = 1'b1;
            end else if (todo == '0) begin
              tu_nxt   = tu_r + 1'b1;
              done_nxt = done_r & ~TU_ITEMS;
            end else if (item_is_tb && word_ready_r) begin
              o_tb_start = 1'b1;
              cursor_nxt = cursor_r + PTR_W'(rd_tu.num_cg);
              done_nxt[item] = 1'b1;
              state_nxt = W_TB_RUN;
            end
          end
        end
      end

      default: state_nxt = W_IDLE;
    endcase

    // The next CU word is taken in the cycle the CU ends when it has been read
    if (next_cu) begin
      step_nxt = '0;
      tu_nxt = '0;
      qp_done_nxt = 1'b0;
      done_nxt = '0;
      if (cursor_r == ctu_end_r) begin
        state_nxt = after_cus;
      end else if (word_ready_r) begin
        load_cu = 1'b1;
        cursor_nxt = cursor_r + 1'b1;
        state_nxt = W_CU;
      end else begin
        state_nxt = W_CU_CHECK;
      end
    end

    // Read ahead the word at the cursor while the ring port is free
    if (state_r != W_IDLE && state_r != W_CTU_RD && cursor_r != ctu_end_r && !word_ready_r &&
        i_port_free) begin
      o_ring_rd_en = 1'b1;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= W_IDLE;
      bs_ret_r     <= W_IDLE;
      cursor_r     <= '0;
      ctu_end_r    <= '0;
      rd_ptr_r     <= '0;
      step_r       <= '0;
      tu_r         <= '0;
      qp_done_r    <= 1'b0;
      bs_len_r     <= '0;
      done_r       <= '0;
      word_ready_r <= 1'b0;
    end else if (i_abort) begin
      word_ready_r <= 1'b0;
      state_r <= W_IDLE;
      cursor_r <= i_commit_ptr;
      rd_ptr_r <= i_commit_ptr;
    end else begin
      state_r      <= state_nxt;
      bs_ret_r     <= bs_ret_nxt;
      cursor_r     <= cursor_nxt;
      ctu_end_r    <= ctu_end_nxt;
      step_r       <= step_nxt;
      tu_r         <= tu_nxt;
      qp_done_r    <= qp_done_nxt;
      bs_len_r     <= bs_len_nxt;
      done_r       <= done_nxt;
      word_ready_r <= cursor_nxt == cursor_r && (o_ring_rd_en || (word_ready_r && i_port_free));
      if (ctu_done) rd_ptr_r <= cursor_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_BYPASS || state_nxt == W_BYPASS) begin
      bs_bits_r <= bs_bits_nxt;
    end
  end

  // CTU and CU records
  always_ff @(posedge i_clk) begin
    if (load_ctu) begin
      ctu_r <= rd_ctu;
      left_ok_r <= rd_ctu.x != '0 && rd_ctu.addr != rd_ctu.slice_addr;
      up_ok_r <= rd_ctu.y != '0 &&
          (CTU_ADDR_W + 1)'(rd_ctu.addr) >= (CTU_ADDR_W + 1)'(rd_ctu.slice_addr) + pic_ctus_w;
      above_r <= ((CTU_COORD_W + 1)'(rd_ctu.x) <= (CTU_COORD_W + 1)'(LINE_CTUS - 1)) ?
          line_r[rd_ctu.x] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_cu) begin
      cu_r <= rd_cu;
    end
  end

  // Segment break, held from the check to the next CTU's start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_break_r <= 1'b0;
    end else if (i_abort || load_ctu) begin
      seg_break_r <= 1'b0;
    end else if (state_r == W_SEG_WAIT && i_seg_done) begin
      seg_break_r <= i_seg_break;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == W_SEG_READ) begin
      seg_bound_r <= rd_ctu.bound;
    end
  end

  // Depth line of the CTU row above and the left CTU's splits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_split_r <= '0;
      line_r <= '0;
    end else if (ctu_done) begin
      prev_split_r <= ctu_r.split;
      for (int x = 0; x < 8; x++) begin
        if (int'(ctu_r.x) < LINE_CTUS) begin
          line_r[ctu_r.x][x] <= cell_depth(ctu_r.split, 2'(x >> 1), 2'd3);
        end
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{i_cfg, i_ring_rd_data, ctu_r, cu_r};

  assign o_seg_check = state_r == W_SEG_WAIT;
  assign o_seg_bound = seg_bound_r;
  assign o_left_ok = left_ok_r;
  assign o_up_ok = up_ok_r;
  assign o_op_valid = op_valid;
  assign o_op = op;
  assign o_rd_ptr = rd_ptr_r;
  assign o_tb_hdr = rd_tu;
  assign o_tb_base = cursor_r[RING_AW-1:0];
  assign o_ctu_open = state_r != W_IDLE || o_ring_rd_en;
  assign o_ctu_close = ctu_done;
  assign o_sao_wait = state_r == W_SAO_WAIT && !i_sao_valid;
  assign o_init_wait = state_r == W_CTX_LOAD && i_init_busy;
  assign o_ring_wait = state_r == W_SEG_PEEK && cursor_r == i_commit_ptr;
  assign o_drain_wait = state_r == W_SEG_WAIT && !i_seg_drained;
  assign o_busy = state_r != W_IDLE;

`ifndef SYNTHESIS
  a_ctu_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_ctu |-> rd_kind == REC_CTU);

  a_cu_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_cu |-> rd_kind == REC_CU);

  a_tu_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_start |-> rd_kind == REC_TU);

  a_ctu_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_cu |-> (ctu_end_r - cursor_r) < PTR_W'(RING_DEPTH));

  a_seg_peek_ctu_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == W_SEG_READ |-> rd_kind == REC_CTU);

  a_seg_break_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_break_r |-> !seg_last);

  a_bypass_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == W_BYPASS |-> bs_len_r != '0);
`endif

endmodule
