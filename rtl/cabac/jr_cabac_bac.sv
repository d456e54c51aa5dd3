// CABAC arithmetic coder, one regular bin and up to four bypass bins a cycle
//
// We keep the low register in its carry form: an LPS adds to it without the
// rebias of H.265 clause 9.3.4.2, and every renormalisation shifts its top
// digits out, with a carry that can reach back into digits already shifted
// out. The range loop (stage B) and the low loop (stage D) are one stage each,
// and stage E resolves carries with the classic tail of a zero followed by
// outstanding ones. Released bits go through a packet FIFO to the byte packer,
// which also passes the segment and frame markers on as tokens.
module jr_cabac_bac
  import jr_pkg::*;
  import jr_cabac_pkg::*;
#(
    parameter int FIFO_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_valid,
    output logic        o_ready,
    input  jr_bin_op_t  i_op,
    input  jr_ctx_set_t i_init_ctx,

    output jr_ctx_set_t                   o_ctx,
    output logic                          o_ctu_done,
    output logic        [           31:0] o_ctu_bits,
    output logic        [           23:0] o_ctu_bins,
    output logic        [FRAME_TAG_W-1:0] o_ctu_tag,
    output logic        [ CTU_ADDR_W-1:0] o_ctu_addr,
    output logic        [           31:0] o_ctu_bits_run,

    output logic    o_tok_valid,
    input  logic    i_tok_ready,
    output jr_tok_t o_tok,
    output logic    o_drained,
    output logic    o_empty
);

  localparam int LOW_W = 10;
  localparam int RANGE_W = 9;
  localparam int FULL_W = LOW_W + DIGIT_W;
  localparam int Q_W = 20;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PIPE_SLOTS = 6;
  localparam logic [RANGE_W-1:0] RANGE_INIT = 9'd510;

  // ------------------------------------------------------------------
  // Stage A: context read and LPS table
  // ------------------------------------------------------------------
  logic a_valid_r;
  jr_bin_op_t a_op_r;
  logic c_valid_r;
  jr_op_mark_t c_op_r;
  logic d_valid_r;
  jr_op_mark_t d_op_r;

  logic b_valid_r;
  jr_bin_op_t b_op_r;
  logic b_lps_r;
  logic [3:0][7:0] b_rlps_r;
  logic [3:0][2:0] b_lps_shift_r;
  logic [CTX_STATE_W-1:0] b_state_next_r;

  jr_ctx_set_t ctx_r;
  logic [RANGE_W-1:0] range_r;

  logic fifo_full;
  logic fifo_empty;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  logic [CTX_STATE_W-1:0] a_state;
  logic [3:0][7:0] a_rlps;
  logic [3:0][2:0] a_lps_shift;
  logic [CTX_STATE_W-1:0] a_state_next;
  logic a_lps;

  assign o_ready = fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH - PIPE_SLOTS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid && o_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      a_op_r <= i_op;
    end
  end

  // The state written by stage B this cycle is forwarded. Context indexes
  // past the last context read zero.
  always_comb begin
    a_state = '0;
    if (a_op_r.ctx <= CTX_IDX_W'(NUM_CTX - 1)) begin
      if (b_valid_r && b_op_r.op == OP_CTX_LOAD) begin
        a_state = i_init_ctx[a_op_r.ctx];
      end else if (b_valid_r && b_op_r.op == OP_BINS && b_op_r.regular &&
                   b_op_r.ctx == a_op_r.ctx) begin
        a_state = b_state_next_r;
      end else begin
        a_state = ctx_r[a_op_r.ctx];
      end
    end

    a_rlps = range_lps_row(a_state[5:0]);
    for (int q = 0; q < 4; q++) begin
      a_lps_shift[q] = 3'd1;
      for (int s = 1; s < 7; s++) begin
        if (9'(a_rlps[q]) < (9'd256 >> s)) begin
          a_lps_shift[q] = 3'(s + 1);
        end
      end
    end

    a_lps = a_op_r.bin != a_state[6];
    if (a_lps) begin
      if (a_state[5:0] == 6'd0) begin
        a_state_next = {~a_state[6], 6'd0};
      end else begin
        a_state_next = {a_state[6], next_state_lps(a_state[5:0])};
      end
    end else begin
      a_state_next = {
        a_state[6],
        (a_state[5:0] == 6'd62 || a_state[5:0] == 6'd63) ? a_state[5:0] : a_state[5:0] + 6'd1
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_op_r         <= a_op_r;
      b_lps_r        <= a_lps;
      b_rlps_r       <= a_rlps;
      b_lps_shift_r  <= a_lps_shift;
      b_state_next_r <= a_state_next;
    end
  end

  // ------------------------------------------------------------------
  // Stage B: range loop and context update
  // ------------------------------------------------------------------
  logic [RANGE_W-1:0] b_rlps;
  logic [RANGE_W-1:0] b_rmps;
  logic [RANGE_W-1:0] b_range_sel;
  logic [RANGE_W-1:0] b_range_next;
  logic [RANGE_W-1:0] b_addend;
  logic [2:0] b_renorm;
  logic [SHIFT_W-1:0] b_shift;
  logic b_flush;
  logic [3:0] b_bypass_value;
  logic [2:0] b_bin_count;

  always_comb begin
    b_rlps = {1'b0, b_rlps_r[range_r[7:6]]};
    b_addend = '0;
    b_renorm = '0;
    b_flush = 1'b0;
    b_range_sel = range_r;
    b_bypass_value = '0;
    b_bin_count = '0;
    b_rmps = range_r - b_rlps;

    if (b_op_r.op == OP_BINS) begin
      if (b_op_r.regular) begin
        if (b_lps_r) begin
          b_range_sel = b_rlps;
          b_addend = b_rmps;
          b_renorm = b_lps_shift_r[range_r[7:6]];
        end else begin
          b_range_sel = b_rmps;
          b_renorm = {2'd0, ~b_rmps[8]};
        end
      end
      b_bypass_value = b_op_r.byp_bits & ((4'd1 << b_op_r.byp_count) - 4'd1);
      b_bin_count = 3'(b_op_r.regular) + b_op_r.byp_count;
    end else if (b_op_r.op == OP_TERM) begin
      b_rmps = range_r - 9'd2;
      b_bin_count = 3'd1;
      if (b_op_r.bin) begin
        b_range_sel = 9'd2;
        b_addend = b_rmps;
        b_flush = 1'b1;
      end else begin
        b_range_sel = b_rmps;
        b_renorm = {2'd0, ~b_rmps[8]};
      end
    end

    b_range_next = b_range_sel << b_renorm;
    if (b_flush) begin
      b_shift = SHIFT_W'(10);
    end else if (b_op_r.op == OP_BINS) begin
      b_shift = SHIFT_W'(b_renorm) + SHIFT_W'(b_op_r.byp_count);
    end else begin
      b_shift = SHIFT_W'(b_renorm);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_r <= RANGE_INIT;
    end else if (b_valid_r && (b_op_r.op == OP_BINS || b_op_r.op == OP_TERM)) begin
      range_r <= b_flush ? RANGE_INIT : b_range_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
    end else if (b_valid_r && b_op_r.op == OP_CTX_LOAD) begin
      ctx_r <= i_init_ctx;
    end else if (b_valid_r && b_op_r.op == OP_BINS && b_op_r.regular) begin
      ctx_r[b_op_r.ctx] <= b_state_next_r;
    end
  end

  assign o_ctx = ctx_r;

  // Per-CTU counts, closed by the op that ends the CTU. The context set is
  // still the one after that CTU in the cycle o_ctu_done is high, because the
  // op behind it reaches ctx_r one cycle later.
  logic b_codes;
  logic [31:0] ctu_bits_r;
  logic [23:0] ctu_bins_r;

  assign b_codes = b_op_r.op == OP_BINS || b_op_r.op == OP_TERM;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_bits_r <= '0;
      ctu_bins_r <= '0;
      o_ctu_done <= 1'b0;
    end else begin
      o_ctu_done <= b_valid_r && b_op_r.ctu_end;
      if (b_valid_r && b_op_r.ctu_end) begin
        ctu_bits_r <= '0;
        ctu_bins_r <= '0;
      end else if (b_valid_r && b_codes) begin
        ctu_bits_r <= ctu_bits_r + 32'(b_shift);
        ctu_bins_r <= ctu_bins_r + 24'(b_bin_count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r && b_op_r.ctu_end) begin
      o_ctu_bits <= ctu_bits_r + (b_codes ? 32'(b_shift) : 32'd0);
      o_ctu_bins <= ctu_bins_r + (b_codes ? 24'(b_bin_count) : 24'd0);
    end
  end

  // The segment and frame end markers carry no CTU address, so the CTU is named
  // by its end_of_slice_segment_flag, which comes before its closing op
  always_ff @(posedge i_clk) begin
    if (b_valid_r && b_op_r.op == OP_TERM) begin
      o_ctu_tag  <= b_op_r.tag;
      o_ctu_addr <= b_op_r.addr;
    end
  end

  logic [RANGE_W-1:0] c_addend_r;
  logic [RANGE_W-1:0] c_range_r;
  logic [3:0] c_bypass_value_r;
  logic [SHIFT_W-1:0] c_shift_r;
  logic c_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_op_r           <= '{b_op_r.op, b_op_r.dependent, b_op_r.addr};
      c_addend_r       <= b_addend;
      c_range_r        <= b_range_next;
      c_bypass_value_r <= b_bypass_value;
      c_shift_r        <= b_shift;
      c_flush_r        <= b_flush;
    end
  end

  // ------------------------------------------------------------------
  // Stage C: the part of the low update that does not need the low
  // ------------------------------------------------------------------
  logic [Q_W-1:0] c_q;

  always_comb begin
    c_q = (Q_W'(c_addend_r) << c_shift_r) + Q_W'(c_range_r) * Q_W'(c_bypass_value_r);
  end

  logic [Q_W-1:0] d_q_r;
  logic [SHIFT_W-1:0] d_shift_r;
  logic d_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_op_r    <= c_op_r;
      d_q_r     <= c_q;
      d_shift_r <= c_shift_r;
      d_flush_r <= c_flush_r;
    end
  end

  // ------------------------------------------------------------------
  // Stage D: low loop
  // ------------------------------------------------------------------
  logic [LOW_W-1:0] low_r;
  logic [FULL_W-1:0] d_full;
  logic d_codes;

  assign d_codes = d_op_r.op == OP_BINS || d_op_r.op == OP_TERM;

  always_comb begin
    d_full = (FULL_W'(low_r) << d_shift_r) + FULL_W'(d_q_r);
    if (d_flush_r) begin
      d_full[LOW_W] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= '0;
    end else if (d_valid_r && d_codes) begin
      low_r <= d_full[LOW_W-1:0];
    end
  end

  logic e_valid_r;
  jr_bin_op_e e_kind_r;
  logic e_dependent_r;
  logic [CTU_ADDR_W-1:0] e_addr_r;
  logic [DIGIT_W-1:0] e_digits_r;
  logic [SHIFT_W-1:0] e_shift_r;
  logic e_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      e_kind_r      <= d_op_r.op;
      e_dependent_r <= d_op_r.dependent;
      e_addr_r      <= d_op_r.addr;
      e_digits_r    <= d_codes ? d_full[FULL_W-1:LOW_W] : '0;
      e_shift_r     <= d_codes ? d_shift_r : '0;
      e_flush_r     <= d_flush_r && d_codes;
    end
  end

  // ------------------------------------------------------------------
  // Stage E: carry resolution
  // ------------------------------------------------------------------
  logic tail_zero_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic drop_first_r;

  logic e_carry;
  logic [LIT_W-1:0] e_digits;
  logic [SHIFT_W-1:0] e_trailing;
  logic e_zero_found;
  logic e_tail_zero_next;
  logic [OUTSTANDING_W-1:0] e_outstanding_next;
  jr_bit_pkt_t e_pkt;
  logic e_push;
  logic e_has_bits;

  always_comb begin
    e_carry = (e_shift_r <= SHIFT_W'(DIGIT_W - 1)) ? e_digits_r[e_shift_r] : 1'b0;
    e_digits = LIT_W'(e_digits_r) & ((LIT_W'(1) << e_shift_r) - LIT_W'(1));

    e_trailing = e_shift_r;
    for (int i = LIT_W - 1; i >= 0; i--) begin
      if (SHIFT_W'(i) < e_shift_r && !e_digits[i]) begin
        e_trailing = SHIFT_W'(i);
      end
    end
    e_zero_found = e_trailing < e_shift_r;

    e_pkt = '0;
    e_pkt.kind = PKT_BITS;
    e_pkt.dependent = e_dependent_r;
    e_pkt.addr = e_addr_r;
    e_tail_zero_next = tail_zero_r;
    e_outstanding_next = outstanding_r;

    if (e_flush_r) begin
      e_pkt.lead_en = tail_zero_r;
      e_pkt.lead = e_carry;
      e_pkt.run_bit = ~e_carry;
      e_pkt.run_len = outstanding_r;
      e_pkt.lit_len = LIT_LEN_W'(e_shift_r);
      e_pkt.lits = e_digits;
      e_tail_zero_next = 1'b0;
      e_outstanding_next = '0;
    end else if (e_carry) begin
      e_pkt.lead_en = 1'b1;
      e_pkt.lead = 1'b1;
      e_pkt.run_bit = 1'b0;
      if (e_zero_found) begin
        e_pkt.run_len = outstanding_r;
        e_pkt.lit_len = LIT_LEN_W'(e_shift_r - e_trailing - 1'b1);
        e_pkt.lits = e_digits >> (e_trailing + 1'b1);
        e_tail_zero_next = 1'b1;
        e_outstanding_next = OUTSTANDING_W'(e_trailing);
      end else if (outstanding_r != '0) begin
        e_pkt.run_len = outstanding_r - 1'b1;
        e_tail_zero_next = 1'b1;
        e_outstanding_next = OUTSTANDING_W'(e_shift_r);
      end else begin
        e_pkt.lit_len = LIT_LEN_W'(e_shift_r);
        e_pkt.lits = e_digits;
        e_tail_zero_next = 1'b0;
        e_outstanding_next = '0;
      end
    end else if (e_zero_found) begin
      e_pkt.lead_en = tail_zero_r;
      e_pkt.lead = 1'b0;
      e_pkt.run_bit = 1'b1;
      e_pkt.run_len = tail_zero_r ? outstanding_r : '0;
      e_pkt.lit_len = LIT_LEN_W'(e_shift_r - e_trailing - 1'b1);
      e_pkt.lits = e_digits >> (e_trailing + 1'b1);
      e_tail_zero_next = 1'b1;
      e_outstanding_next = OUTSTANDING_W'(e_trailing);
    end else if (tail_zero_r) begin
      e_outstanding_next = outstanding_r + OUTSTANDING_W'(e_shift_r);
    end else begin
      e_pkt.lit_len = LIT_LEN_W'(e_shift_r);
      e_pkt.lits = e_digits;
    end

    e_has_bits = e_pkt.lead_en || e_pkt.lit_len != '0;

    // The first bit of a segment is never written (H.265 clause 9.3.4.3)
    if (drop_first_r) begin
      if (e_pkt.lead_en) begin
        e_pkt.lead_en = 1'b0;
      end else if (e_pkt.lit_len != '0) begin
        e_pkt.lit_len = e_pkt.lit_len - 1'b1;
        e_pkt.lits = e_pkt.lits & ((LIT_W'(1) << e_pkt.lit_len) - LIT_W'(1));
      end
    end

    case (e_kind_r)
      OP_SEG_START: e_pkt.kind = PKT_SEG_START;
      OP_SEG_END: e_pkt.kind = PKT_SEG_END;
      OP_FRAME_END: e_pkt.kind = PKT_FRAME_END;
      default: e_pkt.kind = PKT_BITS;
    endcase

    e_push = e_valid_r && (e_pkt.kind != PKT_BITS ||
                           e_pkt.lead_en || e_pkt.lit_len != '0 || e_pkt.run_len != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_zero_r   <= 1'b0;
      outstanding_r <= '0;
      drop_first_r  <= 1'b1;
    end else if (e_valid_r) begin
      tail_zero_r   <= e_tail_zero_next;
      outstanding_r <= e_outstanding_next;
      if (e_flush_r) begin
        drop_first_r <= 1'b1;
      end else if (e_has_bits) begin
        drop_first_r <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Packet FIFO and byte packer
  // ------------------------------------------------------------------
  jr_bit_pkt_t fifo_pkt;
  logic fifo_pop;

  jr_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH($bits(jr_bit_pkt_t))
  ) u_pkt_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (e_push),
      .i_data (e_pkt),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_pkt),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  logic pack_idle;
  logic pack_drained;

  jr_cabac_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_pkt_valid(!fifo_empty),
      .o_pkt_pop  (fifo_pop),
      .i_pkt      (fifo_pkt),
      .o_tok_valid(o_tok_valid),
      .i_tok_ready(i_tok_ready),
      .o_tok      (o_tok),
      .o_drained  (pack_drained),
      .o_idle     (pack_idle)
  );

  // Every whole byte of the released bits has been taken as a token
  assign o_drained = !a_valid_r && !b_valid_r && !c_valid_r && !d_valid_r && !e_valid_r &&
                     fifo_empty && pack_drained;
  assign o_ctu_bits_run = ctu_bits_r;

  assign o_empty = !a_valid_r && !b_valid_r && !c_valid_r && !d_valid_r && !e_valid_r &&
                   fifo_empty && pack_idle;

`ifndef SYNTHESIS
  // Range after every renormalisation, in a form the prover takes
  a_range_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (range_r >= 9'd256) && (range_r <= 9'd510));

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r < {OUTSTANDING_W{1'b1}} - OUTSTANDING_W'(LIT_W));

  a_carry_has_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (e_valid_r && !e_flush_r && e_carry) |-> tail_zero_r);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e_push |-> !fifo_full);

  a_context_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    a_valid_r && a_op_r.op == OP_BINS && a_op_r.regular |-> a_op_r.ctx <= CTX_IDX_W'(NUM_CTX - 1));

  a_shift_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e_valid_r |-> e_shift_r <= SHIFT_W'(DIGIT_W - 1));
`endif

endmodule
