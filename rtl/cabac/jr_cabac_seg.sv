// Segment break decision under a byte limit
//
// We follow the size of the open segment from the coder's own outputs: the
// header length from the segment start op, the bits put out from the per-CTU
// shift counts, and the emulation prevention bytes from the byte tokens. When
// the walker asks after a CTU's last bin and the coder has drained, the size
// plus the next CTU's bound is compared with the limit, so the answer depends
// only on the bins and never on how far the stream writes have run.
module jr_cabac_seg
  import jr_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,

    // Segment start op, as the coder takes it
    input logic                  i_seg_start,
    input logic                  i_seg_dependent,
    input logic [CTU_ADDR_W-1:0] i_seg_addr,

    // Shifts put out, per finished CTU and in the running CTU
    input logic        i_fb_valid,
    input logic [31:0] i_fb_bits,
    input logic [31:0] i_ctu_bits,

    // Tokens to the NAL packer
    input logic       i_tok_valid,
    input logic       i_tok_ready,
    input logic [1:0] i_tok_kind,
    input logic [7:0] i_tok_data,

    // Check after a CTU's last bin
    input  logic        i_drained,
    input  logic        i_check,
    input  logic [31:0] i_bound,
    output logic        o_done,
    output logic        o_break
);

  localparam int SIZE_W = 36;
  localparam int HDR_W = 4;
  localparam int HDR_BITS_W = 5;

  typedef enum logic [2:0] {
    S_IDLE,
    S_BYTES,
    S_SIZE,
    S_TOTAL,
    S_COMPARE
  } seg_state_e;

  // Slice address width, Ceil(Log2(PicSizeInCtbsY)). It is taken at the
  // frame's first segment, whose own header does not need it.
  logic [CTU_ADDR_W:0] ctbs;
  logic [4:0] addr_bits;
  logic [4:0] addr_bits_r;

  always_comb begin
    logic [CTU_COORD_W:0] w_ctb;
    logic [CTU_COORD_W:0] h_ctb;
    w_ctb = (CTU_COORD_W + 1)'((i_cfg.pic_w + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
    h_ctb = (CTU_COORD_W + 1)'((i_cfg.pic_h + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
    ctbs = (CTU_ADDR_W + 1)'(w_ctb * h_ctb);
    addr_bits = '0;
    for (int b = 0; b <= CTU_ADDR_W; b++) begin
      if ((CTU_ADDR_W + 1)'(1) << b < ctbs) begin
        addr_bits = 5'(b + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_bits_r <= '0;
    end else if (i_seg_start && i_seg_addr == '0) begin
      addr_bits_r <= addr_bits;
    end
  end

  // Header bytes of the segment that starts
  logic lf_flag;
  logic [HDR_BITS_W-1:0] hdr_bits;
  logic [HDR_W-1:0] hdr_bytes_r;

  assign lf_flag = i_cfg.sao_luma || i_cfg.sao_chroma || !i_cfg.deblock_dis;

  always_comb begin
    if (i_seg_dependent) begin
      hdr_bits = HDR_BITS_W'(5) + HDR_BITS_W'(addr_bits_r);
    end else if (i_seg_addr == '0) begin
      hdr_bits = HDR_BITS_W'(10) + HDR_BITS_W'(lf_flag);
    end else begin
      hdr_bits = HDR_BITS_W'(11) + HDR_BITS_W'(addr_bits_r) + HDR_BITS_W'(lf_flag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_bytes_r <= '0;
    end else if (i_seg_start) begin
      hdr_bytes_r <= HDR_W'(2) + HDR_W'((hdr_bits + HDR_BITS_W'(7)) >> 3);
    end
  end

  // Shifts of the finished CTUs of the segment. We clear the sum at the
  // segment start token, not at the op, because the previous segment's last
  // CTU is closed by its segment end op and its feedback can come after the
  // next segment start op has been taken. The token always comes later, and
  // before the new segment's first check, which waits for the coder to drain.
  logic limit_on;
  logic tok_take;
  logic [SIZE_W-1:0] seg_bits_r;

  assign limit_on = i_cfg.slice_bytes != '0;
  assign tok_take = i_tok_valid && i_tok_ready && limit_on;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_bits_r <= '0;
    end else if (tok_take && i_tok_kind == TOK_SEG_START) begin
      seg_bits_r <= '0;
    end else if (i_fb_valid && limit_on) begin
      seg_bits_r <= seg_bits_r + SIZE_W'(i_fb_bits);
    end
  end

  // Emulation prevention over the byte tokens. The header ends in the
  // alignment bit, so the zero run starts afresh at each segment start token.
  logic [1:0] zeros_r;
  logic [SIZE_W-1:0] ep_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zeros_r <= '0;
      ep_bytes_r <= '0;
    end else if (tok_take && i_tok_kind == TOK_SEG_START) begin
      zeros_r <= '0;
      ep_bytes_r <= '0;
    end else if (tok_take && i_tok_kind == TOK_BYTE) begin
      if (zeros_r == 2'd2 && i_tok_data <= 8'd3) begin
        ep_bytes_r <= ep_bytes_r + 1'b1;
        zeros_r <= (i_tok_data == 8'd0) ? 2'd1 : 2'd0;
      end else if (i_tok_data == 8'd0) begin
        zeros_r <= zeros_r + 2'd1;
      end else begin
        zeros_r <= '0;
      end
    end
  end

  // Size and comparison, one adder per step. The first bit of a segment is
  // never written, and (n + 6) >> 3 is ceil((n - 1) / 8) for every n > 0
  // and 0 for n = 0.
  seg_state_e state_r;
  logic [SIZE_W-1:0] put_out_r;
  logic [SIZE_W-1:0] data_bytes_r;
  logic [SIZE_W-1:0] other_bytes_r;
  logic [SIZE_W-1:0] size_bytes_r;
  logic [SIZE_W-1:0] total_bits_r;
  logic [31:0] bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE:  if (i_check && i_drained) state_r <= S_BYTES;
        S_BYTES: state_r <= S_SIZE;
        S_SIZE:  state_r <= S_TOTAL;
        S_TOTAL: state_r <= S_COMPARE;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_check && i_drained) begin
      put_out_r <= seg_bits_r + SIZE_W'(i_ctu_bits);
      bound_r   <= i_bound;
    end
    if (state_r == S_BYTES) begin
      data_bytes_r  <= (put_out_r + SIZE_W'(6)) >> 3;
      other_bytes_r <= SIZE_W'(hdr_bytes_r) + ep_bytes_r;
    end
    if (state_r == S_SIZE) begin
      size_bytes_r <= data_bytes_r + other_bytes_r;
    end
    if (state_r == S_TOTAL) begin
      total_bits_r <= (size_bytes_r << 3) + SIZE_W'(bound_r);
    end
  end

  assign o_done  = state_r == S_COMPARE;
  assign o_break = total_bits_r > SIZE_W'({i_cfg.slice_bytes, 3'd0});

`ifndef SYNTHESIS
  a_done_answers_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> i_check);

  a_check_only_with_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> i_cfg.slice_bytes != '0);

  a_drained_while_deciding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_IDLE |-> i_drained);

  a_no_feedback_while_deciding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_IDLE |-> !i_fb_valid);

  a_no_start_while_deciding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != S_IDLE |-> !i_seg_start);
`endif

endmodule
