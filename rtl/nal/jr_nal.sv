// Parameter sets, slice headers, emulation prevention and the stream ring
//
// A sequencer walks the header field tables into a bit writer at each frame
// start (VPS, SPS, PPS) and at each segment start token (slice segment
// header), then passes the coder's slice-data bytes through. Every byte goes
// through emulation prevention into a beat assembler that places it at its
// ring offset, and beats are written with INCR bursts of up to 16 beats, split
// at the ring end and at 4 KB and cut short while the ring is nearly full. The
// write pointer follows the write responses, and the coder is held off while
// the ring has no room.
module jr_nal
  import jr_pkg::*;
  import jr_nal_pkg::*;
#(
    parameter int BIT_DEPTH = 10
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input  logic           i_tok_valid,
    output logic           o_tok_ready,
    input  jr_tok_t        i_tok,
    output logic    [31:0] o_seg_bytes,

    // Stream writes
    output logic         o_aw_valid,
    input  logic         i_aw_ready,
    output jr_aw_t       o_aw,
    output logic         o_w_valid,
    input  logic         i_w_ready,
    output jr_w_t        o_w,
    input  logic         i_b_valid,
    output logic         o_b_ready,
    input  logic   [1:0] i_b_resp,

    // Stream ring
    input  logic [AXI_ADDR_W-1:0] i_ring_base,
    input  logic [AXI_ADDR_W-1:0] i_ring_size,
    input  logic [AXI_ADDR_W-1:0] i_ring_rptr,
    input  logic                  i_ring_set,
    output logic [AXI_ADDR_W-1:0] o_ring_wptr,

    // Frame result
    output logic [31:0] o_frame_bytes,
    output logic [31:0] o_frame_offset,
    output logic        o_param_valid,
    output logic [31:0] o_param_bytes,
    output logic        o_oversize_seg,
    output logic        o_err_write,
    output logic        o_idle
);

  localparam int ACC_W = 64;
  localparam int ACC_CNT_W = 7;
  localparam int BEAT_BYTES = AXI_STRB_W;
  localparam int BEAT_FIFO_DEPTH = 16;
  localparam int BURST_FIFO_DEPTH = 4;
  localparam int BURST_MAX = 16;
  localparam int OFF_W = AXI_ADDR_W;

  typedef enum logic [3:0] {
    SQ_IDLE,
    SQ_START_CODE,
    SQ_FIELD,
    SQ_TRAIL,
    SQ_DRAIN,
    SQ_WAIT_TOK,
    SQ_DATA,
    SQ_FLUSH,
    SQ_FINISH
  } seq_e;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic [OFF_W-1:0]      offset;
    logic [OFF_W-1:0]      end_offset;
  } beat_t;

  seq_e seq_r;
  jr_nal_kind_e kind_r;
  logic [FIELD_STEP_W-1:0] step_r;
  logic [1:0] start_byte_r;
  logic dependent_r;
  logic [CTU_ADDR_W-1:0] seg_addr_r;
  logic [4:0] addr_bits_r;

  // Job fields and ring geometry, registered at our ports
  // The header fields, the slice address width and the ring arithmetic read these
  // copies, so their deep logic does not start at the register block's outputs. The
  // job fields change a cycle before the frame start, and our first header field is
  // looked up four cycles after it. The ring geometry only changes while we are idle
  // and is followed by i_ring_set. The read pointer copy lags the host by a cycle, and
  // as the pointer only ever frees space, the room flag stays safe.
  jr_nal_cfg_t header_cfg_r;
  logic [15:0] slice_bytes_r;
  logic frame_start_r;
  logic [AXI_ADDR_W-1:0] ring_base_r;
  logic [AXI_ADDR_W-1:0] ring_size_r;
  logic [AXI_ADDR_W-1:0] ring_rptr_r;

  always_ff @(posedge i_clk) begin
    header_cfg_r <= '{
        fmt_p010: i_cfg.fmt_p010,
        pic_w: i_cfg.pic_w,
        pic_h: i_cfg.pic_h,
        qp: i_cfg.qp,
        qg_depth: i_cfg.qg_depth,
        slice_bytes_set: i_cfg.slice_bytes != '0,
        deblock_dis: i_cfg.deblock_dis,
        beta_offset_div2: i_cfg.beta_offset_div2,
        tc_offset_div2: i_cfg.tc_offset_div2,
        sao_luma: i_cfg.sao_luma,
        sao_chroma: i_cfg.sao_chroma,
        cb_qp_offset: i_cfg.cb_qp_offset,
        cr_qp_offset: i_cfg.cr_qp_offset,
        sdh_en: i_cfg.sdh_en,
        ts_en: i_cfg.ts_en
    };
    slice_bytes_r <= i_cfg.slice_bytes;
    ring_base_r <= i_ring_base;
    ring_size_r <= i_ring_size;
    ring_rptr_r <= i_ring_rptr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_start_r <= 1'b0;
    end else begin
      frame_start_r <= i_frame_start;
    end
  end

  // ------------------------------------------------------------------
  // Slice address width, Ceil(Log2(PicSizeInCtbsY))
  // ------------------------------------------------------------------
  logic [CTU_ADDR_W:0] ctbs;
  logic [4:0] addr_bits;

  always_comb begin
    logic [CTU_COORD_W:0] w_ctb;
    logic [CTU_COORD_W:0] h_ctb;
    w_ctb = (CTU_COORD_W + 1)'((header_cfg_r.pic_w + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
    h_ctb = (CTU_COORD_W + 1)'((header_cfg_r.pic_h + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
    ctbs = (CTU_ADDR_W + 1)'(w_ctb * h_ctb);
    addr_bits = '0;
    for (int b = 0; b <= CTU_ADDR_W; b++) begin
      if ((CTU_ADDR_W + 1)'(1) << b < ctbs) begin
        addr_bits = 5'(b + 1);
      end
    end
  end

  // ------------------------------------------------------------------
  // Header fields and bit writer
  // ------------------------------------------------------------------
  jr_field_t field;

  jr_nal_fields #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_fields (
      .i_cfg      (header_cfg_r),
      .i_addr_bits(addr_bits_r),
      .i_kind     (kind_r),
      .i_step     (step_r),
      .i_dependent(dependent_r),
      .i_addr     (seg_addr_r),
      .o_field    (field)
  );

  logic [ACC_W-1:0] acc_r;
  logic [ACC_CNT_W-1:0] acc_cnt_r;
  logic acc_pop;
  logic [ACC_CNT_W-1:0] acc_cnt_after;
  logic [ACC_W-1:0] acc_after;
  logic [5:0] put_len;
  logic [31:0] put_bits;
  logic put_fits;
  logic put;
  logic ep_ready;

  // Exp-Golomb codes are a value of len bits with len / 2 leading zeros
  logic [5:0] code_len;
  logic [31:0] code_bits;

  always_comb begin
    logic [31:0] code_num;
    logic [32:0] x;
    int msb;
    code_num = field.value;
    if (field.code == CODE_SE) begin
      if (signed'(field.value) > 0) begin
        code_num = (field.value << 1) - 32'd1;
      end else begin
        code_num = (-field.value) << 1;
      end
    end
    x   = 33'(code_num) + 33'd1;
    msb = 0;
    for (int b = 0; b < 33; b++) begin
      if (x[b]) msb = b;
    end
    if (field.code == CODE_U) begin
      code_len  = field.len;
      code_bits = field.value;
    end else begin
      code_len  = 6'(2 * msb + 1);
      code_bits = x[31:0];
    end
  end

  // We look up and code each field a cycle ahead of the bit writer, because
  // look-up, code and accumulator shift do not fit one cycle. step_r runs one
  // field ahead, and the first field loads on the last start-code byte, so the
  // stage costs no cycle.
  logic code_load;
  logic code_end_r;
  logic [5:0] code_len_r;
  logic [31:0] code_bits_r;

  assign code_load = (seq_r == SQ_START_CODE && start_byte_r == 2'd3 && ep_ready) ||
                     (seq_r == SQ_FIELD && put);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_end_r <= 1'b0;
    end else if (code_load) begin
      code_end_r <= field.code == CODE_END;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_load) begin
      code_len_r  <= code_len;
      code_bits_r <= code_bits;
    end
  end

  always_comb begin
    put_len  = code_len_r;
    put_bits = code_bits_r;
    if (seq_r == SQ_TRAIL) begin
      put_len  = 6'(4'd8 - {1'b0, acc_cnt_after[2:0]});
      put_bits = 32'd1 << (put_len - 6'd1);
    end
  end

  assign acc_cnt_after = acc_pop ? acc_cnt_r - ACC_CNT_W'(8) : acc_cnt_r;
  assign acc_after = acc_pop ? acc_r << 8 : acc_r;
  assign put_fits = ACC_CNT_W'(acc_cnt_after) + ACC_CNT_W'(put_len) <= ACC_CNT_W'(ACC_W);
  assign put = put_fits && ((seq_r == SQ_FIELD && !code_end_r) || seq_r == SQ_TRAIL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      acc_cnt_r <= '0;
    end else if (i_abort) begin
      acc_r <= '0;
      acc_cnt_r <= '0;
    end else if (put) begin
      acc_r <= acc_after | ACC_W'((96'(put_bits) << (ACC_W - 32)) <<
                                 (7'(32) - 7'(put_len)) >> acc_cnt_after);
      acc_cnt_r <= acc_cnt_after + ACC_CNT_W'(put_len);
    end else if (acc_pop) begin
      acc_r <= acc_after;
      acc_cnt_r <= acc_cnt_after;
    end
  end

  // ------------------------------------------------------------------
  // Byte source and emulation prevention
  // ------------------------------------------------------------------
  logic src_valid;
  logic [7:0] src_byte;
  logic src_raw;
  logic src_seg_first;

  always_comb begin
    src_valid = 1'b0;
    src_byte = '0;
    src_raw = 1'b0;
    src_seg_first = 1'b0;
    acc_pop = 1'b0;
    if (seq_r == SQ_START_CODE) begin
      src_valid = 1'b1;
      src_byte = (start_byte_r == 2'd3) ? 8'h01 : 8'h00;
      src_raw = 1'b1;
      src_seg_first = kind_r == NAL_SLICE && start_byte_r == 2'd0;
    end else if (acc_cnt_r >= ACC_CNT_W'(8)) begin
      src_valid = 1'b1;
      src_byte  = acc_r[ACC_W-1-:8];
      acc_pop   = ep_ready;
    end else if (seq_r == SQ_DATA && i_tok_valid && i_tok.kind == TOK_BYTE) begin
      src_valid = 1'b1;
      src_byte  = i_tok.data;
    end
  end

  // A payload byte of 0 to 3 after two zero bytes gets a 0x03 ahead of it
  logic ep_valid_r;
  logic [7:0] ep_byte_r;
  logic ep_raw_r;
  logic ep_seg_first_r;
  logic [1:0] zeros_r;
  logic ep_insert;
  logic out_valid;
  logic [7:0] out_byte;
  logic out_ready;

  assign ep_insert = ep_valid_r && !ep_raw_r && zeros_r == 2'd2 && ep_byte_r <= 8'd3;
  assign out_valid = ep_valid_r;
  assign out_byte  = ep_insert ? 8'h03 : ep_byte_r;
  assign ep_ready  = !ep_valid_r || (out_ready && !ep_insert);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ep_valid_r <= 1'b0;
      zeros_r <= '0;
    end else if (i_abort) begin
      ep_valid_r <= 1'b0;
      zeros_r <= '0;
    end else begin
      if (ep_ready) begin
        ep_valid_r <= src_valid;
      end
      if (out_valid && out_ready) begin
        if (ep_insert || ep_raw_r || ep_byte_r != 8'd0) begin
          zeros_r <= '0;
        end else if (zeros_r != 2'd2) begin
          zeros_r <= zeros_r + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ep_ready && src_valid) begin
      ep_byte_r <= src_byte;
      ep_raw_r <= src_raw;
      ep_seg_first_r <= src_seg_first;
    end
  end

  // ------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------
  logic byte_path_empty;
  logic partial_flushed;
  logic axi_drained;

  assign byte_path_empty = acc_cnt_r == '0 && !ep_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SQ_IDLE;
      kind_r <= NAL_NONE;
      step_r <= '0;
      start_byte_r <= '0;
    end else if (i_abort) begin
      seq_r  <= SQ_IDLE;
      kind_r <= NAL_NONE;
    end else begin
      case (seq_r)
        SQ_IDLE: begin
          if (i_frame_start && !i_cfg.first_pass) begin
            seq_r <= SQ_START_CODE;
            kind_r <= NAL_VPS;
            start_byte_r <= '0;
          end
        end
        SQ_START_CODE: begin
          step_r <= '0;
          if (ep_ready) begin
            start_byte_r <= start_byte_r + 2'd1;
            if (start_byte_r == 2'd3) begin
              seq_r  <= SQ_FIELD;
              step_r <= FIELD_STEP_W'(1);
            end
          end
        end
        SQ_FIELD: begin
          if (code_end_r) begin
            seq_r <= SQ_TRAIL;
          end else if (put) begin
            step_r <= step_r + 1'b1;
          end
        end
        SQ_TRAIL: begin
          if (put) begin
            seq_r <= SQ_DRAIN;
          end
        end
        SQ_DRAIN: begin
          if (acc_cnt_r == '0) begin
            case (kind_r)
              NAL_VPS: begin
                kind_r <= NAL_SPS;
                seq_r  <= SQ_START_CODE;
              end
              NAL_SPS: begin
                kind_r <= NAL_PPS;
                seq_r  <= SQ_START_CODE;
              end
              NAL_PPS: seq_r <= SQ_WAIT_TOK;
              default: seq_r <= SQ_DATA;
            endcase
            start_byte_r <= '0;
          end
        end
        SQ_WAIT_TOK: begin
          if (i_tok_valid && i_tok.kind == TOK_SEG_START) begin
            kind_r <= NAL_SLICE;
            seq_r <= SQ_START_CODE;
            start_byte_r <= '0;
          end else if (i_tok_valid && i_tok.kind == TOK_FRAME_END) begin
            seq_r <= SQ_FLUSH;
          end
        end
        SQ_DATA: begin
          if (i_tok_valid && ep_ready && i_tok.kind == TOK_SEG_END) begin
            seq_r <= SQ_WAIT_TOK;
          end
        end
        SQ_FLUSH: begin
          if (byte_path_empty && partial_flushed) begin
            seq_r <= SQ_FINISH;
          end
        end
        SQ_FINISH: begin
          if (axi_drained) begin
            seq_r  <= SQ_IDLE;
            kind_r <= NAL_NONE;
          end
        end
        default: seq_r <= SQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_r == SQ_WAIT_TOK && i_tok_valid && i_tok.kind == TOK_SEG_START) begin
      dependent_r <= i_tok.dependent;
      seg_addr_r  <= i_tok.addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_bits_r <= '0;
    end else if (frame_start_r) begin
      addr_bits_r <= addr_bits;
    end
  end

  // The first pass of a two-pass frame writes nothing, so its tokens are dropped here.
  // In slice data every token waits for the emulation stage, so the ready does not
  // depend on the token's kind and the coder's token register sees only our registers.
  assign o_tok_ready = i_cfg.first_pass || (seq_r == SQ_WAIT_TOK) ||
                       (seq_r == SQ_DATA && ep_ready);

  // ------------------------------------------------------------------
  // Beat assembly at the ring offset
  // ------------------------------------------------------------------
  logic [OFF_W-1:0] pos_r;
  logic [OFF_W-1:0] pos_next;
  logic [AXI_DATA_W-1:0] beat_data_r;
  logic [AXI_STRB_W-1:0] beat_strb_r;
  logic beat_push;
  beat_t beat_in;
  logic beat_full;
  logic beat_empty;
  logic beat_pop;
  beat_t beat_head;
  logic [$clog2(BEAT_FIFO_DEPTH+1)-1:0] beat_count;
  logic byte_in;
  logic flush_partial;
  logic [OFF_W-1:0] issue_r;
  logic drop_r;
  logic ring_end;
  logic [OFF_W:0] fill;
  logic room_r;

  assign out_ready = !beat_full && room_r;
  assign byte_in = out_valid && out_ready;
  assign ring_end = pos_r + OFF_W'(1) == ring_size_r;
  assign pos_next = ring_end ? '0 : pos_r + OFF_W'(1);
  assign flush_partial = seq_r == SQ_FLUSH && byte_path_empty && beat_strb_r != '0 && !beat_full;
  assign partial_flushed = beat_strb_r == '0;

  always_comb begin
    beat_push = 1'b0;
    beat_in.data = beat_data_r;
    beat_in.strb = beat_strb_r;
    beat_in.offset = {pos_r[OFF_W-1:4], 4'd0};
    beat_in.end_offset = pos_r;
    if (byte_in && (pos_r[3:0] == 4'hf || ring_end)) begin
      beat_push = 1'b1;
      beat_in.data[8*pos_r[3:0]+:8] = out_byte;
      beat_in.strb[pos_r[3:0]] = 1'b1;
      beat_in.end_offset = pos_next;
    end else if (flush_partial) begin
      beat_push = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      beat_strb_r <= '0;
    end else if (i_ring_set) begin
      pos_r <= '0;
      beat_strb_r <= '0;
    end else if (i_abort || drop_r) begin
      pos_r <= issue_r;
      beat_strb_r <= '0;
    end else if (byte_in) begin
      pos_r <= pos_next;
      if (pos_r[3:0] == 4'hf || ring_end) begin
        beat_strb_r <= '0;
      end else begin
        beat_strb_r[pos_r[3:0]] <= 1'b1;
      end
    end else if (flush_partial) begin
      beat_strb_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (byte_in) begin
      beat_data_r[8*pos_r[3:0]+:8] <= out_byte;
    end
  end

  // Ring room
  // A byte enters a beat only if the ring keeps 16 bytes free after it, counting
  // every byte from the read pointer up to the byte position, so every beat
  // in the FIFO can be written without a check. The flag is registered for
  // timing. It is worked out for the position after this cycle's byte, and the
  // read pointer only ever frees space, so the flag is never late to fall.
  always_comb begin
    if (pos_r >= ring_rptr_r) begin
      fill = {1'b0, pos_r - ring_rptr_r};
    end else begin
      fill = {1'b0, pos_r} + {1'b0, ring_size_r} - {1'b0, ring_rptr_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_set) begin
      room_r <= 1'b0;
    end else begin
      room_r <= fill + (OFF_W + 1)'(byte_in) + (OFF_W + 1)'(BEAT_BYTES + 1) <= {1'b0, ring_size_r};
    end
  end

  jr_fifo #(
      .DEPTH(BEAT_FIFO_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_push),
      .i_data (beat_in),
      .o_full (beat_full),
      .i_pop  (beat_pop),
      .o_data (beat_head),
      .o_empty(beat_empty),
      .o_count(beat_count)
  );

  // Beat FIFO head offset
  // We keep the head's offset in a register of its own, so the burst checks and the
  // idle output do not start at the FIFO's wide read multiplexer. Beats are pushed
  // back to back, so the beat behind the head starts at the head's end offset
  // rounded down to a beat. Only the abort drop breaks that, and it empties the FIFO.
  logic [OFF_W-1:0] head_offset_r;
  logic head_load;
  logic head_new_r;

  assign head_load = beat_push && (beat_empty || (beat_pop && beat_count == $bits(beat_count)'(1)));

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_offset_r <= beat_in.offset;
    end else if (beat_pop) begin
      head_offset_r <= {beat_head.end_offset[OFF_W-1:4], 4'd0};
    end
  end

  // The burst limit below is registered, so it trails a new head offset by a cycle.
  // No burst starts and we do not report idle in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_new_r <= 1'b0;
    end else begin
      head_new_r <= head_load || beat_pop;
    end
  end

  // ------------------------------------------------------------------
  // Bursts: at most 16 beats, never across 4 KB or the ring end
  // ------------------------------------------------------------------
  logic aw_valid_r;
  logic burst_busy;
  logic w_fire;
  logic [4:0] burst_len_r;
  logic [4:0] w_left_r;
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic [8:0] to_4k;
  logic [OFF_W-1:0] to_end;
  logic [4:0] burst_max;
  logic [4:0] burst_max_r;
  logic [4:0] burst_len;
  logic burst_go;
  logic b_full;
  logic b_empty;
  logic [OFF_W-1:0] b_end;
  logic w_last;
  logic [$clog2(BURST_FIFO_DEPTH+1)-1:0] b_count;

  always_comb begin
    burst_addr = ring_base_r + head_offset_r;
    to_4k = 9'((13'd4096 - {1'b0, burst_addr[11:0]}) >> 4);
    to_end = (ring_size_r - head_offset_r + OFF_W'(BEAT_BYTES - 1)) >> 4;
    burst_max = 5'(BURST_MAX);
    if (to_4k < 9'(burst_max)) burst_max = 5'(to_4k);
    if (to_end < OFF_W'(burst_max)) burst_max = 5'(to_end);
  end

  always_ff @(posedge i_clk) begin
    burst_max_r <= burst_max;
  end

  // A short ring cannot fill a whole burst, so the beats go as soon as bytes wait for room
  always_comb begin
    burst_len = (5'(beat_count) < burst_max_r) ? 5'(beat_count) : burst_max_r;
    burst_go = !burst_busy && !beat_empty && !b_full && !i_abort && !drop_r && !head_new_r &&
               (5'(beat_count) >= burst_max_r || seq_r == SQ_FINISH || !room_r);
  end

  // A burst offers its first beat together with its address, because the slave
  // may wait for WVALID before it takes the address
  assign w_last = w_left_r == 5'd1;
  assign w_fire = o_w_valid && i_w_ready;
  assign burst_busy = aw_valid_r || w_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_left_r   <= '0;
    end else if (burst_go) begin
      aw_valid_r <= 1'b1;
      w_left_r   <= burst_len;
    end else begin
      if (i_aw_ready) aw_valid_r <= 1'b0;
      if (w_fire) w_left_r <= w_left_r - 5'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_go) begin
      burst_len_r <= burst_len;
      o_aw.addr   <= burst_addr;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw.len   = AXI_LEN_W'(burst_len_r - 5'd1);
  assign o_w_valid  = w_left_r != '0;
  assign o_w.data   = beat_head.data;
  assign o_w.strb   = beat_head.strb;
  assign o_w.last   = w_last;

  // Abort drop
  // A burst that has started is finished with its own beats, because the slave
  // may already hold its address or some of its data. Every beat behind it is
  // dropped, one per cycle, and the next frame starts at the end of the last
  // beat written, so no stale beat can reach the ring.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else if (i_abort) begin
      drop_r <= 1'b1;
    end else if (drop_r && !burst_busy && beat_empty) begin
      drop_r <= 1'b0;
    end
  end

  assign beat_pop = w_fire || ((i_abort || drop_r) && !burst_busy && !beat_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ring_set) begin
      issue_r <= '0;
    end else if (w_fire) begin
      issue_r <= beat_head.end_offset;
    end
  end

  // Write responses
  jr_fifo #(
      .DEPTH(BURST_FIFO_DEPTH),
      .WIDTH(OFF_W)
  ) u_burst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_fire && w_last),
      .i_data (beat_head.end_offset),
      .o_full (b_full),
      .i_pop  (i_b_valid),
      .o_data (b_end),
      .o_empty(b_empty),
      .o_count(b_count)
  );

  assign o_b_ready = 1'b1;

  logic [OFF_W-1:0] wptr_r;
  logic err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
      err_r  <= 1'b0;
    end else if (i_ring_set) begin
      wptr_r <= '0;
    end else begin
      if (i_b_valid && !b_empty) begin
        wptr_r <= b_end;
        if (i_b_resp != AXI_RESP_OKAY) err_r <= 1'b1;
      end else if (i_frame_start) begin
        err_r <= 1'b0;
      end
    end
  end

  assign axi_drained = beat_empty && b_empty && !burst_busy;
  assign o_ring_wptr = wptr_r;
  assign o_err_write = err_r;

  // ------------------------------------------------------------------
  // Sizes
  // ------------------------------------------------------------------
  logic [31:0] frame_bytes_r;
  logic [31:0] seg_bytes_r;
  logic [31:0] frame_offset_r;
  logic in_slice_r;
  logic oversize_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_bytes_r  <= '0;
      frame_offset_r <= '0;
    end else begin
      if (i_frame_start && seq_r == SQ_IDLE) begin
        frame_bytes_r  <= '0;
        frame_offset_r <= pos_r;
      end else if (byte_in) begin
        frame_bytes_r <= frame_bytes_r + 32'd1;
      end
    end
  end

  // Segment size as the byte limit counts it: the NAL unit after emulation
  // prevention, without its start code
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_bytes_r <= '0;
      in_slice_r  <= 1'b0;
      oversize_r  <= 1'b0;
    end else if (i_frame_start && seq_r == SQ_IDLE) begin
      seg_bytes_r <= '0;
      in_slice_r  <= 1'b0;
      oversize_r  <= 1'b0;
    end else begin
      if (byte_in && ep_seg_first_r) begin
        seg_bytes_r <= '0;
        in_slice_r  <= 1'b1;
      end else if (byte_in && !ep_raw_r) begin
        seg_bytes_r <= seg_bytes_r + 32'd1;
      end
      if (in_slice_r && slice_bytes_r != '0 && seg_bytes_r > 32'(slice_bytes_r)) begin
        oversize_r <= 1'b1;
      end
    end
  end

  // Size of the parameter sets for the frame room, taken once they have left the byte path
  logic        param_valid_r;
  logic [31:0] param_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      param_valid_r <= 1'b0;
    end else if (i_frame_start && seq_r == SQ_IDLE) begin
      param_valid_r <= 1'b0;
    end else if (seq_r == SQ_WAIT_TOK && byte_path_empty && !param_valid_r) begin
      param_valid_r <= 1'b1;
      param_bytes_r <= frame_bytes_r;
    end
  end

  assign o_param_valid = param_valid_r;
  assign o_param_bytes = param_bytes_r;
  assign o_frame_bytes = frame_bytes_r;
  assign o_frame_offset = frame_offset_r;
  assign o_seg_bytes = seg_bytes_r;
  assign o_oversize_seg = oversize_r;
  // Waiting for a token or for ring space needs no clock. Tokens and host writes of
  // the read pointer open our gate at the top level. The first wait for a token holds
  // the clock until the parameter sets' size is taken, because rate control waits for
  // it before the frame's first CTU, and no token comes before that CTU.
  assign o_idle = (seq_r == SQ_IDLE || (seq_r == SQ_WAIT_TOK && param_valid_r) ||
                   seq_r == SQ_DATA) &&
      !burst_busy && b_empty && !burst_go && byte_path_empty && !drop_r && !head_new_r;

`ifndef SYNTHESIS
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));

  a_w_has_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_valid |-> !beat_empty);

  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> (17'(o_aw.addr[11:0]) + 17'({o_aw.len, 4'd0}) < 17'd4096));

  a_burst_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_count <= $bits(
      b_count
  )'(BURST_FIFO_DEPTH));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !b_empty);

  a_no_burst_while_dropping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r |-> !burst_go);

  a_head_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !beat_empty && !drop_r |-> head_offset_r == beat_head.offset)
  else $error("jr_nal: the registered head offset differs from the beat FIFO head");

  a_beat_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_push |-> !beat_full);

  // The register block refuses a job whose ring is smaller than two beats or
  // whose base is not a multiple of 16 bytes
  a_ring_geometry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_r != SQ_IDLE |-> i_ring_size >= 32 && i_ring_base[3:0] == '0);

  a_ring_set_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ring_set |-> seq_r == SQ_IDLE && axi_drained && !drop_r);

  a_pos_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_r != SQ_IDLE |-> pos_r < i_ring_size);

  a_burst_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> 33'(o_aw.addr - i_ring_base) + 33'({o_aw.len, 4'd0}) < 33'(i_ring_size));

  a_room_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    byte_in |-> fill + (OFF_W + 1)'(BEAT_BYTES + 1) <= {1'b0, ring_size_r});
`endif

endmodule
