// Hard bit bound of the reconstruction pass. We keep a copy of the CTU's ring words
// as the record writer writes them and walk it in coding order like the coder does:
// each CU word gives its non-residual bins, each coded TB goes through the coder's
// own residual binarizer. Every regular bin is charged the largest cost its adapted
// state allows and adapts the state, bypass bins cost 256, and each CU and TB is
// rounded up to whole bits on its own.
module jr_rdo_allow
  import jr_pkg::*;
  import jr_cabac_pkg::*;
  import jr_cabac_bin_pkg::*;
  import jr_rdo_cost_pkg::*;
  import jr_rdo_pkg::CTU_MAX_WORDS;
#(
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame settings
    input logic i_sdh_en,
    input logic i_ts_en,
    input logic i_bd10,
    input logic i_sao_luma,
    input logic i_sao_chroma,
    input logic i_byte_limit,

    // Context states of a new slice
    input jr_ctx_set_t i_init_ctx,

    // CTU control
    input logic                   i_ctu_open,
    input logic [      RING_AW:0] i_base_ptr,
    input logic                   i_first_in_slice,
    input logic                   i_minimal,
    input logic [CTU_COORD_W-1:0] i_ctu_x,
    input logic [            3:0] i_lim8_x,
    input logic [            3:0] i_lim8_y,
    input logic                   i_left_avail,
    input logic                   i_above_avail,
    input logic                   i_rollback,
    input logic                   i_commit,

    // Ring writes of the record writer, and the word it reserves for each CU
    input logic               i_cu_slot,
    input logic [RING_AW-1:0] i_cu_slot_addr,
    input logic               i_wr_en,
    input logic [RING_AW-1:0] i_wr_addr,
    input logic [ RING_W-1:0] i_wr_data,

    output logic [31:0] o_bound,
    output logic        o_idle
);

  localparam int COPY_DEPTH = 512;
  localparam int COPY_AW = $clog2(COPY_DEPTH);
  localparam int PENDING_DEPTH = 4;
  localparam int LINE_CTUS = MAX_PIC_WIDTH / CTB_SIZE;
  localparam int BOUND_W = 32;
  localparam int ACC_W = 24;
  localparam int SLOTS = 28;
  localparam int STATELESS_BITS = 6;
  localparam int TERMINATE_BITS = 26;
  localparam int SEGMENT_HEADER_BITS = 96;

  typedef enum logic [2:0] {
    A_WAIT,
    A_READ,
    A_CU,
    A_TB_START,
    A_TB
  } allow_state_e;

  // One charge: an optional regular bin, bypass bins and whole bits, and whether it
  // closes the CU or TB
  typedef struct packed {
    logic                 regular;
    logic [CTX_IDX_W-1:0] ctx;
    logic                 bin;
    logic [5:0]           bypass;
    logic [6:0]           bits;
    logic                 close;
  } charge_t;

  // Fixed charges of the CTU
  logic [BOUND_W-1:0] start_bits;
  logic [        5:0] sao_max;
  logic [        2:0] sao_flags;

  always_comb begin
    sao_max = i_bd10 ? 6'd31 : 6'd7;
    sao_flags = (i_sao_luma || i_sao_chroma) ? 3'd2 + 3'(i_sao_luma) + 3'(i_sao_chroma) : '0;
    start_bits = BOUND_W'(TERMINATE_BITS) + (i_byte_limit ? BOUND_W'(SEGMENT_HEADER_BITS) : '0) +
        BOUND_W'(STATELESS_BITS) * BOUND_W'(sao_flags);
    // A minimal CTU codes its SAO as off, which is just the flags
    if (!i_minimal) begin
      if (i_sao_luma) start_bits = start_bits + BOUND_W'(4) * BOUND_W'(sao_max) + BOUND_W'(10);
      if (i_sao_chroma) start_bits = start_bits + BOUND_W'(8) * BOUND_W'(sao_max) + BOUND_W'(19);
    end
  end

  // Copy of the ring
  logic                          copy_rd_en;
  logic         [   COPY_AW-1:0] copy_rd_addr;
  logic         [    RING_W-1:0] copy_rd_data;
  logic         [COPY_DEPTH-1:0] written_r;
  jr_rec_kind_e                  wr_kind;
  jr_rec_kind_e                  rd_kind;

  assign wr_kind = jr_rec_kind_e'(i_wr_data[RING_KIND_LSB+:2]);
  assign rd_kind = jr_rec_kind_e'(copy_rd_data[RING_KIND_LSB+:2]);

  jr_ram_1r1w #(
      .DEPTH(COPY_DEPTH),
      .WIDTH(RING_W)
  ) u_copy (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr[COPY_AW-1:0]),
      .i_wr_data(i_wr_data),
      .i_rd_en  (copy_rd_en),
      .i_rd_addr(copy_rd_addr),
      .o_rd_data(copy_rd_data)
  );

  // Walk in coding order
  allow_state_e               state_r;
  logic         [  RING_AW:0] ptr_r;
  logic         [  RING_AW:0] base_r;
  logic         [COPY_AW-1:0] ptr_index;
  jr_rec_cu_t                 cu_r;
  jr_rec_tu_t                 tb_hdr_r;
  logic         [  SLOTS-1:0] slots_left_r;
  logic                       walk_read;
  logic                       minimal_r;
  logic                       resid_done;
  logic                       resid_busy;
  logic                       resid_free;
  logic                       resid_rd_en;
  logic         [RING_AW-1:0] resid_rd_addr;
  logic                       resid_op_valid;
  jr_bin_op_t                 resid_op;
  logic                       cu_last_slot;
  jr_rec_cu_t                 read_cu;
  jr_rec_tu_t                 read_hdr;
  logic         [RING_AW-1:0] tb_base_r;

  assign read_cu  = copy_rd_data[$bits(jr_rec_cu_t)-1:0];
  assign read_hdr = copy_rd_data[RING_TU_LSB+:$bits(jr_rec_tu_t)];

  // A CU word is written after the CU's TBs. We skip its reserved word and take it
  // up once written, so that the TBs are charged while the CU is still coding.
  logic [COPY_DEPTH-1:0] cu_slot_r;
  logic                  pending_push;
  logic                  pending_pop;
  logic [   COPY_AW-1:0] pending_head;
  logic                  pending_empty;
  logic                  pending_full;
  logic                  pending_ready;
  logic                  read_pending;
  logic                  skip_slot;
  logic                  from_pending_r;
  logic                  port_free;

  always_comb begin
    port_free = (state_r == A_WAIT) && resid_free && !resid_rd_en;
    pending_ready = !pending_empty && written_r[pending_head];
    read_pending = port_free && pending_ready;
    walk_read = port_free && !pending_ready && written_r[ptr_index];
    skip_slot = (state_r == A_WAIT) && !pending_ready && !written_r[ptr_index] &&
        cu_slot_r[ptr_index] && !pending_full;
    pending_push = skip_slot;
    pending_pop = read_pending;
  end

  assign ptr_index  = ptr_r[COPY_AW-1:0];
  assign copy_rd_en = walk_read || read_pending || resid_rd_en;
  always_comb begin
    if (read_pending) begin
      copy_rd_addr = pending_head;
    end else if (walk_read) begin
      copy_rd_addr = ptr_index;
    end else begin
      copy_rd_addr = resid_rd_addr[COPY_AW-1:0];
    end
  end

  jr_fifo #(
      .DEPTH(PENDING_DEPTH),
      .WIDTH(COPY_AW)
  ) u_pending (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pending_push),
      .i_data (ptr_index),
      .o_full (pending_full),
      .i_pop  (pending_pop),
      .o_data (pending_head),
      .o_empty(pending_empty),
      .o_count()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= A_WAIT;
      ptr_r          <= '0;
      base_r         <= '0;
      written_r      <= '0;
      cu_slot_r      <= '0;
      minimal_r      <= 1'b0;
      from_pending_r <= 1'b0;
    end else if (i_ctu_open || i_rollback) begin
      state_r   <= A_WAIT;
      ptr_r     <= (i_ctu_open ? i_base_ptr : base_r) + 1'b1;
      written_r <= '0;
      cu_slot_r <= '0;
      if (i_ctu_open) begin
        base_r    <= i_base_ptr;
        minimal_r <= i_minimal;
      end
    end else begin
      if (i_wr_en && (wr_kind == REC_CU || wr_kind == REC_TU)) begin
        written_r[i_wr_addr[COPY_AW-1:0]] <= 1'b1;
      end
      if (i_cu_slot) begin
        cu_slot_r[i_cu_slot_addr[COPY_AW-1:0]] <= 1'b1;
      end
      case (state_r)
        A_WAIT: begin
          if (read_pending) begin
            written_r[pending_head] <= 1'b0;
            from_pending_r <= 1'b1;
            state_r <= A_READ;
          end else if (walk_read) begin
            written_r[ptr_index] <= 1'b0;
            cu_slot_r[ptr_index] <= 1'b0;
            from_pending_r <= 1'b0;
            state_r <= A_READ;
          end else if (skip_slot) begin
            cu_slot_r[ptr_index] <= 1'b0;
            ptr_r <= ptr_r + 1'b1;
          end
        end
        A_READ: begin
          if (rd_kind == REC_CU) begin
            if (!from_pending_r) ptr_r <= ptr_r + 1'b1;
            state_r <= A_CU;
          end else begin
            ptr_r   <= ptr_r + (RING_AW + 1)'(read_hdr.num_cg);
            state_r <= A_TB_START;
          end
        end
        A_CU:       if (cu_last_slot) state_r <= A_WAIT;
        A_TB_START: state_r <= A_TB;
        A_TB:       if (resid_done) state_r <= A_WAIT;
        default:    state_r <= A_WAIT;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == A_READ) begin
      cu_r      <= read_cu;
      tb_hdr_r  <= read_hdr;
      tb_base_r <= ptr_r[RING_AW-1:0];
    end
  end

  // Depths of the CTU's CUs by 8x8 cell, its left neighbour's right column and the line above
  logic [            7:0][7:0][1:0] depth_map_r;
  logic [            7:0][1:0]      left_col_r;
  logic [  LINE_CTUS-1:0][7:0][1:0] line_r;
  logic [CTU_COORD_W-1:0]           ctu_x_r;
  logic                             left_avail_r;
  logic                             above_avail_r;
  logic [            3:0]           lim8_x_r;
  logic [            3:0]           lim8_y_r;
  logic [            3:0]           read_size8;

  assign read_size8 = 4'd1 << read_cu.log2_size_m3;

  always_ff @(posedge i_clk) begin
    if (i_ctu_open) begin
      ctu_x_r       <= i_ctu_x;
      left_avail_r  <= i_left_avail;
      above_avail_r <= i_above_avail;
      lim8_x_r      <= i_lim8_x;
      lim8_y_r      <= i_lim8_y;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_map_r <= '0;
      left_col_r  <= '0;
      line_r      <= '0;
    end else if (i_ctu_open || i_rollback) begin
      depth_map_r <= '0;
    end else begin
      if (state_r == A_READ && rd_kind == REC_CU) begin
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            if (x >= int'(read_cu.x8) && x < int'(read_cu.x8) + int'(read_size8) &&
                y >= int'(read_cu.y8) && y < int'(read_cu.y8) + int'(read_size8)) begin
              depth_map_r[y][x] <= 2'd3 - read_cu.log2_size_m3;
            end
          end
        end
      end
      if (i_commit) begin
        for (int y = 0; y < 8; y++) left_col_r[y] <= depth_map_r[y][7];
        if (int'(ctu_x_r) < LINE_CTUS) line_r[ctu_x_r] <= depth_map_r[7];
      end
    end
  end

  // Regular bins of the CU in coding order, one slot each: split flags, part_mode,
  // prev_intra_luma_pred_flag, the chroma mode, the cbf flags and the cu_qp_delta prefix.
  // Only the order of bins that share a context matters, so the second-level chroma
  // flags, the luma flags and the cu_qp_delta bins each sit in a group of their own
  // rather than TU by TU.
  logic [SLOTS-1:0]                slot_valid;
  logic [SLOTS-1:0][CTX_IDX_W-1:0] slot_ctx;
  logic [SLOTS-1:0]                slot_bin;
  logic [      5:0]                cu_bypass;
  logic [      6:0]                cu_minimal_bits;
  logic                            is64;
  logic [      1:0]                cu_depth;
  logic [      2:0]                pu_count;
  logic                            root_cb;
  logic                            root_cr;
  logic [      6:0]                qp_abs;
  logic [      2:0]                qp_prefix;
  logic [      7:0]                qp_suffix;
  logic [      1:0]                depth_left;
  logic [      1:0]                depth_up;

  always_comb begin
    is64      = cu_r.log2_size_m3 == 2'd3;
    cu_depth  = 2'd3 - cu_r.log2_size_m3;
    pu_count  = cu_r.part_nxn ? 3'd4 : 3'd1;
    root_cb   = is64 ? (cu_r.cbf_cb != '0) : cu_r.cbf_cb[0];
    root_cr   = is64 ? (cu_r.cbf_cr != '0) : cu_r.cbf_cr[0];
    qp_abs    = cu_r.qp_delta[6] ? 7'(-cu_r.qp_delta) : 7'(cu_r.qp_delta);
    qp_prefix = (qp_abs >= 7'd5) ? 3'd5 : 3'(qp_abs) + 3'd1;
    qp_suffix = '0;
    if (qp_abs >= 7'd5) begin
      qp_suffix = 8'd1;
      for (int b = 1; b < 7; b++) begin
        if ((qp_abs - 7'd4) >= (7'd1 << b)) qp_suffix = qp_suffix + 8'd2;
      end
    end
    if (qp_abs != '0) qp_suffix = qp_suffix + 8'd1;

    depth_left = (cu_r.x8 != 3'd0) ? depth_map_r[cu_r.y8][cu_r.x8-3'd1] : left_col_r[cu_r.y8];
    depth_up   = '0;
    if (cu_r.y8 != 3'd0) begin
      depth_up = depth_map_r[cu_r.y8-3'd1][cu_r.x8];
    end else if ((CTU_COORD_W + 1)'(ctu_x_r) <= (CTU_COORD_W + 1)'(LINE_CTUS - 1)) begin
      depth_up = line_r[ctu_x_r][cu_r.x8];
    end

    slot_valid = '0;
    slot_ctx   = '0;
    slot_bin   = '0;

    // Split flags of the nodes that share the CU's corner
    for (int d = 0; d < 3; d++) begin
      logic [3:0] cells;
      logic aligned;
      logic in_picture;
      logic [1:0] inc;
      cells = 4'd8 >> d;
      aligned = ((cu_r.x8 & 3'(cells - 4'd1)) == 3'd0) && ((cu_r.y8 & 3'(cells - 4'd1)) == 3'd0);
      in_picture = ({1'b0, cu_r.x8} + cells <= lim8_x_r) && ({1'b0, cu_r.y8} + cells <= lim8_y_r);
      inc = 2'((cu_r.x8 != 3'd0 || left_avail_r) && depth_left > 2'(d)) +
          2'((cu_r.y8 != 3'd0 || above_avail_r) && depth_up > 2'(d));
      slot_valid[d] = aligned && in_picture && 2'(d) <= cu_depth;
      slot_ctx[d] = CTX_IDX_W'(CTX_SPLIT_CU) + CTX_IDX_W'(inc);
      slot_bin[d] = 2'(d) != cu_depth;
    end

    slot_valid[3] = cu_r.log2_size_m3 == 2'd0;
    slot_ctx[3]   = CTX_IDX_W'(CTX_PART_MODE);
    slot_bin[3]   = !cu_r.part_nxn;

    for (int p = 0; p < 4; p++) begin
      slot_valid[4+p] = 3'(p) < pu_count;
      slot_ctx[4+p]   = CTX_IDX_W'(CTX_PREV_INTRA);
      slot_bin[4+p]   = cu_r.prev_intra_luma_pred_flag[p];
    end

    slot_valid[8] = 1'b1;
    slot_ctx[8] = CTX_IDX_W'(CTX_CHROMA_MODE);
    slot_bin[8] = cu_r.chroma_pred_mode != 3'd4;

    slot_valid[9] = 1'b1;
    slot_ctx[9] = CTX_IDX_W'(CTX_CBF_CHROMA);
    slot_bin[9] = root_cb;
    slot_valid[10] = 1'b1;
    slot_ctx[10] = CTX_IDX_W'(CTX_CBF_CHROMA);
    slot_bin[10] = root_cr;

    // Second-level chroma flags of a 64x64 CU, then the luma flag of each TU
    for (int t = 0; t < 4; t++) begin
      slot_valid[11+2*t] = is64 && root_cb;
      slot_ctx[11+2*t] = CTX_IDX_W'(CTX_CBF_CHROMA + 1);
      slot_bin[11+2*t] = cu_r.cbf_cb[t];
      slot_valid[12+2*t] = is64 && root_cr;
      slot_ctx[12+2*t] = CTX_IDX_W'(CTX_CBF_CHROMA + 1);
      slot_bin[12+2*t] = cu_r.cbf_cr[t];
      slot_valid[19+t] = (t == 0) || is64 || cu_r.part_nxn;
      slot_ctx[19+t] = CTX_IDX_W'(CTX_CBF_LUMA) + CTX_IDX_W'(!is64 && !cu_r.part_nxn);
      slot_bin[19+t] = cu_r.cbf_luma[t];
    end

    for (int b = 0; b < 5; b++) begin
      slot_valid[23+b] = cu_r.qp_delta_coded && 3'(b) < qp_prefix;
      slot_ctx[23+b]   = CTX_IDX_W'(CTX_QP_DELTA) + CTX_IDX_W'(b != 0);
      slot_bin[23+b]   = 7'(b) < qp_abs;
    end

    // Bypass bins: the modes, the chroma mode's index and the cu_qp_delta suffix and sign
    cu_bypass = (cu_r.chroma_pred_mode != 3'd4) ? 6'd2 : '0;
    for (int p = 0; p < 4; p++) begin
      if (3'(p) < pu_count) begin
        if (!cu_r.prev_intra_luma_pred_flag[p]) begin
          cu_bypass = cu_bypass + 6'd5;
        end else begin
          cu_bypass = cu_bypass + ((cu_r.mpm_idx[p] == 2'd0) ? 6'd1 : 6'd2);
        end
      end
    end
    if (cu_r.qp_delta_coded) cu_bypass = cu_bypass + 6'(qp_suffix);

    // A minimal CU is charged without states, 9 regular bins for 64x64 and 6 otherwise
    cu_minimal_bits = is64 ? 7'(9 * STATELESS_BITS + 5) : 7'(6 * STATELESS_BITS + 5);
  end

  // The CU's slots go out one a cycle, the bypass bins with the first
  logic [SLOTS-1:0] cu_todo;
  logic [SLOTS-1:0] cu_after;
  logic [      4:0] cu_slot;
  logic             cu_first_r;

  always_comb begin
    cu_todo = cu_first_r ? slot_valid : slots_left_r;
    cu_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (cu_todo[s]) cu_slot = 5'(s);
    end
    cu_after = cu_todo;
    cu_after[cu_slot] = 1'b0;
    cu_last_slot = (state_r == A_CU) && (minimal_r || cu_after == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cu_first_r   <= 1'b0;
      slots_left_r <= '0;
    end else if (state_r == A_READ) begin
      cu_first_r <= 1'b1;
    end else if (state_r == A_CU) begin
      cu_first_r   <= 1'b0;
      slots_left_r <= cu_after;
    end
  end

  // Residual of each coded TB, by the coder's binarizer
  jr_cabac_resid u_resid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sdh_en   (i_sdh_en),
      .i_ts_en    (i_ts_en),
      .i_start    (state_r == A_TB_START),
      .i_hdr      (tb_hdr_r),
      .i_base     (tb_base_r),
      .o_done     (resid_done),
      .o_busy     (resid_busy),
      .o_port_free(resid_free),
      .o_rd_en    (resid_rd_en),
      .o_rd_addr  (resid_rd_addr),
      .i_rd_data  (copy_rd_data[RING_PAYLOAD_W-1:0]),
      .o_op_valid (resid_op_valid),
      .i_op_ready (1'b1),
      .o_op       (resid_op)
  );

  // Charges of this cycle
  logic    charge_valid;
  charge_t charge;

  always_comb begin
    charge = '0;
    charge_valid = 1'b0;
    if (state_r == A_CU) begin
      charge_valid = 1'b1;
      charge.close = cu_last_slot;
      if (minimal_r) begin
        charge.bits = cu_minimal_bits;
      end else begin
        charge.regular = 1'b1;
        if (cu_slot <= 5'(SLOTS - 1)) begin
          charge.ctx = slot_ctx[cu_slot];
          charge.bin = slot_bin[cu_slot];
        end
        charge.bypass = cu_first_r ? cu_bypass : '0;
      end
    end else if (state_r == A_TB) begin
      charge_valid = (resid_op_valid && resid_op.op == OP_BINS) || resid_done;
      charge.close = resid_done;
      if (resid_op_valid && resid_op.op == OP_BINS) begin
        charge.regular = resid_op.regular;
        charge.ctx = resid_op.ctx;
        charge.bin = resid_op.bin;
        charge.bypass = 6'(resid_op.byp_count);
      end
    end
  end

  // The charge is registered first, so that the binarizer's op logic and the state
  // look-up do not share a cycle
  logic    charge_valid_r;
  charge_t charge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_valid_r <= 1'b0;
    end else begin
      charge_valid_r <= charge_valid && !i_rollback && !i_ctu_open;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_valid) begin
      charge_r <= charge;
    end
  end

  // Context states: adapted as the coder adapts them, from the slice's initial states
  jr_ctx_set_t                   ctx_r;
  jr_ctx_set_t                   ctx_start_r;
  logic        [CTX_STATE_W-1:0] state_now;
  logic        [CTX_STATE_W-1:0] state_next;
  logic                          lps;

  always_comb begin
    state_now = (charge_r.ctx <= CTX_IDX_W'(NUM_CTX - 1)) ? ctx_r[charge_r.ctx] : '0;
    lps = charge_r.bin != state_now[6];
    if (lps) begin
      state_next = (state_now[5:0] == 6'd0) ?
          {~state_now[6], 6'd0} : {state_now[6], next_state_lps(state_now[5:0])};
    end else begin
      state_next = {
        state_now[6], (state_now[5:0] >= 6'd62) ? state_now[5:0] : state_now[5:0] + 6'd1
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r       <= '0;
      ctx_start_r <= '0;
    end else if (i_ctu_open) begin
      if (i_first_in_slice) begin
        ctx_r       <= i_init_ctx;
        ctx_start_r <= i_init_ctx;
      end else begin
        ctx_start_r <= ctx_r;
      end
    end else if (i_rollback) begin
      ctx_r <= ctx_start_r;
    end else if (charge_valid_r && charge_r.regular && !minimal_r) begin
      ctx_r[charge_r.ctx] <= state_next;
    end
  end

  // Costs a cycle after the state: the sum of the CU or TB, rounded up once when it closes
  logic               cost_valid_r;
  logic [        5:0] cost_state_r;
  logic               cost_lps_r;
  logic               cost_regular_r;
  logic [        5:0] cost_bypass_r;
  logic [        6:0] cost_bits_r;
  logic               cost_close_r;
  logic [  ACC_W-1:0] acc_r;
  logic [  ACC_W-1:0] acc_next;
  logic [BOUND_W-1:0] bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_valid_r <= 1'b0;
    end else begin
      cost_valid_r <= charge_valid_r && !i_rollback && !i_ctu_open;
    end
  end

  always_ff @(posedge i_clk) begin
    if (charge_valid_r) begin
      cost_state_r   <= state_now[5:0];
      cost_lps_r     <= lps;
      cost_regular_r <= charge_r.regular;
      cost_bypass_r  <= charge_r.bypass;
      cost_bits_r    <= charge_r.bits;
      cost_close_r   <= charge_r.close;
    end
  end

  logic [ACC_W-9:0] acc_rounded;

  always_comb begin
    acc_next = acc_r + ACC_W'({cost_bypass_r, 8'd0});
    if (cost_regular_r) begin
      if (cost_state_r <= 6'(BIN_COST_STATES - 1)) begin
        acc_next = acc_next + ACC_W'(BIN_COST[cost_state_r][cost_lps_r]);
      end
    end
    acc_rounded = (acc_next[ACC_W-1:8] + (ACC_W - 8)'(acc_next[7:0] != '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      bound_r <= '0;
    end else if (i_ctu_open || i_rollback) begin
      acc_r   <= '0;
      bound_r <= start_bits;
    end else if (cost_valid_r) begin
      if (cost_close_r) begin
        acc_r   <= '0;
        bound_r <= bound_r + BOUND_W'(acc_rounded) + BOUND_W'(cost_bits_r);
      end else begin
        acc_r <= acc_next;
      end
    end
  end

  // The 3/2 emulation-prevention factor
  assign o_bound = BOUND_W'((3 * {1'b0, bound_r} + 33'd1) >> 1);

  assign o_idle = (state_r == A_WAIT) && !written_r[ptr_index] && pending_empty && !i_wr_en &&
      !charge_valid_r && !cost_valid_r && !resid_busy;

  // The copy is indexed by the low ring address bits, and CU words carry more than the walk needs
  logic unused_fields;
  assign unused_fields = ^{i_wr_addr[RING_AW-1:COPY_AW], resid_rd_addr[RING_AW-1:COPY_AW],
                           i_cu_slot_addr[RING_AW-1:COPY_AW], cu_r,
                           copy_rd_data, resid_op};

  if (CTU_MAX_WORDS > COPY_DEPTH) begin : g_copy_size
    $error("jr_rdo_allow: the ring copy is smaller than a CTU");
  end

`ifndef SYNTHESIS
  a_walk_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == A_READ) |-> (rd_kind == REC_CU || rd_kind == REC_TU))
  else $error("jr_rdo_allow: walk reached a word that does not start a CU or TB");
  a_no_stray_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resid_done |-> (state_r == A_TB))
  else $error("jr_rdo_allow: residual done outside a TB");
  a_port_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((walk_read || read_pending) && resid_rd_en))
  else $error("jr_rdo_allow: copy read by the walk and the binarizer at once");
  a_pending_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctu_open || i_rollback) |-> pending_empty)
  else $error("jr_rdo_allow: CTU restarted with a CU word still pending");
`endif
endmodule
