// Byte packer for released coder bits and segment markers
//
// A packet is taken apart into pieces of at most 19 bits (the lead bit, up to
// eight run bits and, with the last run chunk, the literals), which are
// appended to a 32-bit buffer. One byte or one marker token leaves per cycle.
// A segment end pads the buffer to a byte boundary with zero bits.
module jr_cabac_pack
  import jr_pkg::*;
  import jr_cabac_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_pkt_valid,
    output logic        o_pkt_pop,
    input  jr_bit_pkt_t i_pkt,

    output logic    o_tok_valid,
    input  logic    i_tok_ready,
    output jr_tok_t o_tok,
    output logic    o_drained,
    output logic    o_idle
);

  localparam int BUF_W = 32;
  localparam int CNT_W = 6;
  localparam int PIECE_W = 19;
  localparam int RUN_CHUNK = 8;

  typedef enum logic [1:0] {
    PH_HEAD = 2'd0,
    PH_RUN  = 2'd1,
    PH_MARK = 2'd2
  } phase_e;

  phase_e phase_r;
  logic [OUTSTANDING_W-1:0] run_left_r;
  logic [BUF_W-1:0] buf_r;
  logic [CNT_W-1:0] cnt_r;
  logic tok_valid_r;
  jr_tok_t tok_r;

  logic out_free;
  logic pop_byte;
  logic [CNT_W-1:0] cnt_after;
  logic [BUF_W-1:0] buf_after;

  logic [OUTSTANDING_W-1:0] run_now;
  logic [3:0] take;
  logic last_chunk;
  logic lead_now;
  logic [CNT_W-1:0] piece_len;
  logic [PIECE_W-1:0] piece;
  logic [CNT_W-1:0] pad_len;
  logic append;
  logic emit_mark;

  assign out_free  = !tok_valid_r || i_tok_ready;
  assign pop_byte  = out_free && cnt_r >= CNT_W'(8);
  assign cnt_after = pop_byte ? cnt_r - CNT_W'(8) : cnt_r;
  assign buf_after = pop_byte ? buf_r << 8 : buf_r;

  // Next piece of the head packet
  always_comb begin
    run_now = (phase_r == PH_HEAD) ? i_pkt.run_len : run_left_r;
    last_chunk = run_now <= OUTSTANDING_W'(RUN_CHUNK);
    take = last_chunk ? 4'(run_now) : 4'(RUN_CHUNK);
    lead_now = phase_r == PH_HEAD && i_pkt.lead_en;

    piece = PIECE_W'(lead_now & i_pkt.lead);
    piece = (piece << take) | (i_pkt.run_bit ? (PIECE_W'(1) << take) - 1'b1 : '0);
    if (last_chunk) begin
      piece = (piece << i_pkt.lit_len) | PIECE_W'(i_pkt.lits);
    end
    piece_len = CNT_W'(lead_now) + CNT_W'(take) + (last_chunk ? CNT_W'(i_pkt.lit_len) : '0);
    pad_len = CNT_W'(3'(CNT_W'(8) - cnt_after));

    append = 1'b0;
    emit_mark = 1'b0;
    if (i_pkt_valid) begin
      if (i_pkt.kind == PKT_BITS && phase_r != PH_MARK) begin
        append = cnt_after + piece_len <= CNT_W'(BUF_W);
      end else if (i_pkt.kind == PKT_SEG_END && phase_r == PH_HEAD) begin
        append = 1'b1;
      end else if (phase_r == PH_MARK || i_pkt.kind != PKT_SEG_END) begin
        emit_mark = cnt_r == '0 && out_free;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_HEAD;
      run_left_r <= '0;
    end else if (append && i_pkt.kind == PKT_BITS) begin
      phase_r <= last_chunk ? PH_HEAD : PH_RUN;
      run_left_r <= run_now - OUTSTANDING_W'(take);
    end else if (append) begin
      phase_r <= PH_MARK;
    end else if (emit_mark) begin
      phase_r <= PH_HEAD;
    end
  end

  assign o_pkt_pop = (append && i_pkt.kind == PKT_BITS && last_chunk) || emit_mark;

  // Bit buffer, first bit on top
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r <= '0;
      cnt_r <= '0;
    end else if (append && i_pkt.kind == PKT_BITS) begin
      buf_r <= buf_after | BUF_W'(64'(piece) << (CNT_W'(BUF_W) - cnt_after - piece_len));
      cnt_r <= cnt_after + piece_len;
    end else if (append) begin
      buf_r <= buf_after;
      cnt_r <= cnt_after + pad_len;
    end else if (pop_byte) begin
      buf_r <= buf_after;
      cnt_r <= cnt_after;
    end
  end

  // Token register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_valid_r <= 1'b0;
    end else if (out_free) begin
      tok_valid_r <= pop_byte || emit_mark;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_byte) begin
      tok_r.kind <= TOK_BYTE;
      tok_r.data <= buf_r[BUF_W-1-:8];
      tok_r.dependent <= 1'b0;
      tok_r.addr <= '0;
    end else if (emit_mark) begin
      case (i_pkt.kind)
        PKT_SEG_START: tok_r.kind <= TOK_SEG_START;
        PKT_SEG_END: tok_r.kind <= TOK_SEG_END;
        default: tok_r.kind <= TOK_FRAME_END;
      endcase
      tok_r.data <= '0;
      tok_r.dependent <= i_pkt.dependent;
      tok_r.addr <= i_pkt.addr;
    end
  end

  assign o_tok_valid = tok_valid_r;
  assign o_tok = tok_r;
  assign o_drained = phase_r == PH_HEAD && cnt_r < CNT_W'(8) && !tok_valid_r;
  // Fewer than eight bits wait for the next packet without a clock, so they leave us idle
  assign o_idle = phase_r == PH_HEAD && cnt_r < CNT_W'(8) && !tok_valid_r;

`ifndef SYNTHESIS
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r <= CNT_W'(BUF_W));

  a_token_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tok_valid && !i_tok_ready |=> o_tok_valid && $stable(
      o_tok
  ));

  a_marker_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_mark |-> cnt_r == '0);
`endif

endmodule
