// Rate control: CTU and QG QPs, and each CTU's bit allowance
//
// Each CTU descriptor from the rough decision gets its QG QPs here and goes on
// to stage 2 through a one-entry output register. With rate control off every
// QG takes the job QP. With it on, or with a frame cap, a small sequencer takes
// in the coder reports the CTU may use, then works through its log2 look-ups,
// offsets and QG QPs one step at a time, about 140 cycles against the rough
// decision's 4,096 per CTU. Under a cap it then forms the CTU's room in the
// frame, which needs stage 2's final bound of the CTU before, so the CTU leaves
// a few cycles after stage 2 commits that one.
module jr_rc
  import jr_pkg::*;
  import jr_rc_tab_pkg::*;
  import jr_rc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input  logic                                i_desc_valid,
    output logic                                o_desc_ready,
    input  jr_ctu_desc_t                        i_desc,
    input  logic         [          31:0]       i_satd_ctu,
    input  logic         [QG_PER_CTU-1:0][23:0] i_satd_qg,

    output logic         o_desc_valid,
    input  logic         i_desc_ready,
    output jr_ctu_desc_t o_desc,
    output jr_qp_set_t   o_qp_set,

    input logic   i_fb_valid,
    input jr_fb_t i_fb,

    // Parameter-set bytes of the frame, and stage 2's final bound of each CTU
    // with the 3/2 factor, in CTU order
    input logic        i_param_valid,
    input logic [31:0] i_param_bytes,
    input logic        i_bound_valid,
    input logic [31:0] i_bound,

    output logic [        31:0] o_qp_sum,
    output logic [BUDGET_W-1:0] o_coder_budget,
    output logic                o_floor_set,
    output logic                o_idle
);

  localparam int FB_LAG = 3;
  localparam int FB_COUNT_W = CTU_ADDR_W + 1;
  localparam int BITS_W = 20;
  localparam int FIRST_PASS_MAX = 128;
  localparam int FIRST_PASS_AW = 7;
  localparam int REPORT_DEPTH = 4;
  localparam int SATD_QG_W = 24;

  localparam logic [BITS_W-1:0] BITS_MAX = '1;
  localparam logic [SUM_W-1:0] HDR_FRAME_BITS = 32'd560;
  localparam logic [SUM_W-1:0] HDR_SLICE_BITS = 32'd72;
  localparam logic signed [DIFF_W-1:0] OFFSET_MIN = -14'sd512;
  localparam logic signed [DIFF_W-1:0] OFFSET_MAX = 14'sd511;
  localparam logic signed [DIFF_W-1:0] CTU_ADJ_LIMIT = 14'sd64;
  localparam logic signed [DIFF_W-1:0] QG_ADJ_LIMIT = 14'sd48;
  localparam logic signed [DIFF_W-1:0] FLOOR_KNEE = 14'sd1724;
  localparam int WINDOW_BELOW = 13;
  localparam int WINDOW_ABOVE = 12;
  localparam logic [31:0] CTU_LIMIT_8 = 32'd81920;
  localparam logic [31:0] CTU_LIMIT_10 = 32'd102400;
  localparam int ROOM_W = 36;
  localparam int RESERVE_W = 13;
  localparam int RESERVE_SUM_W = 26;
  localparam logic [ROOM_W-1:0] SEGMENT_HEADER_BITS = 36'd96;
  // floor(x / 3) is (x * 349526) >> 20 for every x below 2^19
  localparam int THIRD_W = 19;
  localparam logic [20:0] THIRD_SCALE = 21'd349526;

  typedef enum logic [2:0] {
    S_IDLE,
    S_WAIT,
    S_REPORT,
    S_STEP,
    S_ROOM,
    S_DONE
  } state_e;

  // Sequencer steps, three phases each
  localparam int STEP_W = 6;
  localparam logic [STEP_W-1:0] STEP_TARGET = 6'd0;
  localparam logic [STEP_W-1:0] STEP_LG_FIRST = 6'd1;
  localparam int LG_SATD = 0;
  localparam int LG_AVERAGE = 1;
  localparam int LG_COUNT = 2;
  localparam int LG_REMAIN = 3;
  localparam int LG_SPENT = 4;
  localparam int LG_LEFT = 5;
  localparam int LG_SEEN = 6;
  localparam int LG_SCALED = 7;
  localparam int LG_QG = 8;
  localparam int LG_VALUES = LG_QG + QG_PER_CTU;
  localparam logic [STEP_W-1:0] STEP_OFFSET = STEP_LG_FIRST + STEP_W'(LG_VALUES);
  localparam logic [STEP_W-1:0] STEP_BASE = STEP_OFFSET + 1'b1;
  localparam logic [STEP_W-1:0] STEP_QG_FIRST = STEP_BASE + 1'b1;
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_QG_FIRST + STEP_W'(QG_PER_CTU - 1);

  // Frame state
  logic                                         frame_active_r;
  logic                                         frame_active_nxt;
  logic         [FB_COUNT_W-1:0]                fb_count_r;
  logic         [          31:0]                qp_sum_r;
  logic         [FB_COUNT_W-1:0]                ctus_total_r;
  logic                                         second_r;
  logic                                         first_done_r;
  logic                                         drain_r;
  logic         [FB_COUNT_W-1:0]                slices_r;
  logic         [FB_COUNT_W-1:0]                consumed_r;
  logic         [     SUM_W-1:0]                satd_sum_r;
  logic         [     SUM_W-1:0]                spent_r;
  logic         [     SUM_W-1:0]                virtual_r;
  logic         [     SUM_W-1:0]                first_total_r;
  logic         [     SUM_W-1:0]                first_seen_r;
  logic         [    BITS_W-1:0]                first_bits_r     [FIRST_PASS_MAX];

  // Output register
  logic                                         out_valid_r;
  jr_ctu_desc_t                                 out_desc_r;
  jr_qp_set_t                                   out_qp_r;

  // Sequencer
  state_e                                       state_r;
  logic         [    STEP_W-1:0]                step_r;
  logic         [           1:0]                phase_r;
  jr_ctu_desc_t                                 desc_r;
  logic         [     SUM_W-1:0]                satd_r;
  logic         [QG_PER_CTU-1:0][SATD_QG_W-1:0] satd_qg_r;
  logic         [FB_COUNT_W-1:0]                need_r;
  logic         [FB_COUNT_W-1:0]                seen_r;
  logic         [     SUM_W-1:0]                hdr_r;
  logic         [     SUM_W-1:0]                capped_r;
  logic         [     SUM_W-1:0]                budget_r;
  logic         [     SUM_W-1:0]                remain_r;
  logic         [      LG_W-1:0]                lg_value_r       [     LG_VALUES];
  logic signed  [    DIFF_W-1:0]                offset_raw_r;
  logic signed  [    DIFF_W-1:0]                ctu_adj_raw_r;
  logic signed  [    DIFF_W-1:0]                floor_raw_r;
  logic signed  [  OFFSET_W-1:0]                offset_r;
  logic signed  [      Q4_W-1:0]                ctu_adj_r;
  logic         [      QP_W-1:0]                floor_r;
  logic signed  [      Q4_W-1:0]                offset_q4_r;
  logic signed  [      Q4_W-1:0]                base_r;
  logic         [      QP_W-1:0]                window_lo_r;
  logic         [      QP_W-1:0]                window_hi_r;
  logic signed  [      Q4_W-1:0]                qg_adj_r;
  logic signed  [      Q4_W-1:0]                qg_sum_r;
  logic         [QG_PER_CTU-1:0][     QP_W-1:0] qg_qp_r;

  // Log2 look-up, two stages
  logic         [     SUM_W-1:0]                lg_in_r;
  logic         [           4:0]                lg_exp_r;
  logic         [           6:0]                lg_mant_r;
  logic                                         lg_small_r;
  logic         [      LG_W-1:0]                lg_out;

  // Report intake
  logic         [    BITS_W-1:0]                report_in;
  logic         [    BITS_W-1:0]                report_head;
  logic                                         report_empty;
  logic                                         report_full;
  logic                                         report_pop;
  logic                                         report_push;
  logic         [           2:0]                report_count;
  logic signed  [  OFFSET_W-1:0]                offset_head;
  logic                                         offset_empty;
  logic                                         offset_full;
  logic                                         offset_pop;
  logic                                         offset_push;
  logic         [           2:0]                offset_count;
  logic                                         queue_rst_n;
  logic         [    BITS_W-1:0]                rpt_bits_r;
  logic signed  [  OFFSET_W-1:0]                rpt_offset_r;
  logic         [    BITS_W-1:0]                rpt_first_r;
  logic                                         rpt_is_first_r;
  logic         [           8:0]                rpt_scale_r;
  logic         [ PRODUCT_W-1:0]                rpt_product_r;
  logic         [     SUM_W-1:0]                rpt_virtual_r;

  // Frame room
  logic                                         room_on;
  logic                                         seq_on;
  logic         [           3:0]                room_step_r;
  logic                                         room_done;
  logic signed  [    ROOM_W-1:0]                room_acc_r;
  logic signed  [    ROOM_W-1:0]                room_r;
  logic         [     SUM_W-1:0]                allowance_r;
  logic                                         minimal_r;
  logic         [   THIRD_W+20:0]               third_r;
  logic                                         room_big_r;
  logic                                         room_none_r;
  logic                                         param_seen_r;
  logic         [     SUM_W-1:0]                param_bits_r;
  logic         [FB_COUNT_W-1:0]                bounds_r;
  logic         [     SUM_W-1:0]                bound_last_r;
  logic         [     SUM_W-1:0]                bound_prev_r;
  logic         [RESERVE_SUM_W-1:0]             reserve_used_r;
  logic         [RESERVE_SUM_W-1:0]             reserve_ahead_r;
  logic         [ RESERVE_W-1:0]                reserve_r;
  logic         [ RESERVE_W-1:0]                reserve_scaled_r;
  logic                                         walk_busy_r;
  logic         [           1:0]                walk_delay_r;
  logic         [        CTU_ADDR_W+1:0]        walk_addr_r;
  logic         [FB_COUNT_W-1:0]                slices_total_r;
  logic                                         floor_set_r;
  logic                                         out_floor_r;

  logic                                         rc_on;
  logic                                         lag_met;
  logic         [FB_COUNT_W-1:0]                ctu_in_slice;
  logic         [FB_COUNT_W-1:0]                fb_needed;
  logic                                         in_fire;
  logic                                         out_fire;
  logic                                         fb_take;
  logic                                         seq_load;
  logic                                         first_pass;
  logic                                         single_pass;
  logic                                         keep_first;
  logic         [FB_COUNT_W-1:0]                in_seen;
  logic         [           6:0]                ctu_cols;
  logic         [           6:0]                ctu_rows;
  jr_qp_set_t                                   qp_fixed;
  jr_qp_set_t                                   qp_rc;
  logic         [          31:0]                ctu_limit;

  assign rc_on = i_cfg.rc_en;

  // The first of two passes measures sizes for the second, so its cap is not checked
  assign room_on = (i_cfg.cap_bits != '0) && !i_cfg.first_pass;
  assign seq_on = rc_on || room_on;

  // Lag-3 check with rate control off. Feedback arrives in CTU order, so CTU a
  // needs a - 2 reports unless it is among the first three of its slice.
  assign ctu_in_slice = FB_COUNT_W'(i_desc.addr) - FB_COUNT_W'(i_desc.slice_addr);
  assign fb_needed = FB_COUNT_W'(i_desc.addr) - FB_COUNT_W'(FB_LAG - 1);
  assign lag_met = (ctu_in_slice < FB_COUNT_W'(FB_LAG)) || (fb_count_r >= fb_needed);

  // With the sequencer on, it does its own frame-wide wait
  assign out_fire = out_valid_r && i_desc_ready;
  always_comb begin
    if (seq_on) begin
      o_desc_ready = frame_active_r && (state_r == S_IDLE);
    end else begin
      o_desc_ready = frame_active_r && lag_met && (!out_valid_r || i_desc_ready);
    end
  end
  assign in_fire  = i_desc_valid && o_desc_ready;
  assign fb_take  = i_fb_valid && (frame_active_r || drain_r);
  assign seq_load = (state_r == S_DONE) && (!out_valid_r || i_desc_ready);

  // Picture size in CTUs
  assign ctu_cols = 7'((i_cfg.pic_w + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
  assign ctu_rows = 7'((i_cfg.pic_h + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctus_total_r <= '0;
    end else begin
      ctus_total_r <= FB_COUNT_W'(ctu_cols * ctu_rows);
    end
  end

  assign ctu_limit = i_cfg.fmt_p010 ? CTU_LIMIT_10 : CTU_LIMIT_8;

  // The shadow set holds still through the frame, so the budget needs no
  // register, and it stays right while our clock is gated
  assign o_coder_budget = coder_budget(
      i_cfg.coder_budget, i_cfg.fmt_p010, i_cfg.sao_luma, i_cfg.sao_chroma
  );

  // Fixed QP from the job
  always_comb begin
    qp_fixed.ctu_qp    = i_cfg.qp;
    qp_fixed.qg_qp     = {QG_PER_CTU{i_cfg.qp}};
    qp_fixed.allowance = ctu_limit;
    qp_fixed.minimal   = 1'b0;
  end

  always_comb begin
    qp_rc = qp_fixed;
    if (rc_on) begin
      qp_rc.ctu_qp = qg_qp_r[0];
      qp_rc.qg_qp  = qg_qp_r;
    end
    if (room_on) begin
      qp_rc.allowance = allowance_r;
      qp_rc.minimal   = minimal_r;
    end
  end

  always_comb begin
    frame_active_nxt = frame_active_r;
    if (i_abort) begin
      frame_active_nxt = 1'b0;
    end else if (i_frame_start) begin
      frame_active_nxt = 1'b1;
    end else if (out_fire && o_desc.last_in_frame) begin
      frame_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r <= 1'b0;
    end else begin
      frame_active_r <= frame_active_nxt;
    end
  end

  // Output handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_abort || i_frame_start) begin
      out_valid_r <= 1'b0;
    end else if ((in_fire && !seq_on) || seq_load) begin
      out_valid_r <= 1'b1;
    end else if (out_fire) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire && !seq_on) begin
      out_desc_r  <= i_desc;
      out_qp_r    <= qp_fixed;
      out_floor_r <= 1'b0;
    end else if (seq_load) begin
      out_desc_r  <= desc_r;
      out_qp_r    <= qp_rc;
      out_floor_r <= rc_on && floor_set_r;
    end
  end

  // Coder feedback count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_count_r <= '0;
    end else if (i_frame_start || i_abort) begin
      fb_count_r <= '0;
    end else if (fb_take) begin
      fb_count_r <= fb_count_r + 1'b1;
    end
  end

  // Frame QP sum over the coded pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qp_sum_r <= '0;
    end else if (i_frame_start) begin
      qp_sum_r <= '0;
    end else if (out_fire && !o_desc.pass1) begin
      qp_sum_r <= qp_sum_r + 32'(o_qp_set.ctu_qp);
    end
  end

  // ------------------------------------------------------------------
  // Report and offset queues
  // ------------------------------------------------------------------
  // Reports wait here until a CTU may use them. A CTU takes the reports up to
  // three places back, so at most three are ever queued.
  assign queue_rst_n = i_rst_n && !i_frame_start && !i_abort;
  assign report_in   = (|i_fb.bits[31:BITS_W]) ? BITS_MAX : i_fb.bits[BITS_W-1:0];
  assign report_push = fb_take && seq_on;
  assign report_pop  = (state_r == S_REPORT) && (phase_r == 2'd0);
  assign offset_push = seq_load && single_pass;
  assign offset_pop  = report_pop && single_pass;

  jr_fifo #(
      .DEPTH(REPORT_DEPTH),
      .WIDTH(BITS_W)
  ) u_report_fifo (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_push (report_push),
      .i_data (report_in),
      .o_full (report_full),
      .i_pop  (report_pop),
      .o_data (report_head),
      .o_empty(report_empty),
      .o_count(report_count)
  );

  // Offsets of the single-pass CTUs whose reports are still to come
  jr_fifo #(
      .DEPTH(REPORT_DEPTH),
      .WIDTH(OFFSET_W)
  ) u_offset_fifo (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_push (offset_push),
      .i_data (offset_r),
      .o_full (offset_full),
      .i_pop  (offset_pop),
      .o_data (offset_head),
      .o_empty(offset_empty),
      .o_count(offset_count)
  );

  // ------------------------------------------------------------------
  // Sequencer control
  // ------------------------------------------------------------------
  assign first_pass = i_cfg.first_pass;
  assign single_pass = !first_pass && !second_r;
  assign keep_first = i_frame_start && !i_cfg.first_pass && first_done_r;
  assign in_seen = (FB_COUNT_W'(i_desc.addr) >= FB_COUNT_W'(FB_LAG)) ?
      FB_COUNT_W'(i_desc.addr) - FB_COUNT_W'(FB_LAG - 1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      step_r  <= '0;
      phase_r <= '0;
    end else if (i_frame_start || i_abort) begin
      state_r <= S_IDLE;
      step_r  <= '0;
      phase_r <= '0;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (in_fire && seq_on) begin
            state_r <= S_WAIT;
          end
        end
        S_WAIT: begin
          phase_r <= '0;
          step_r  <= STEP_TARGET;
          if (consumed_r != need_r) begin
            if (!report_empty) begin
              state_r <= S_REPORT;
            end
          end else if (drain_r) begin
            state_r <= S_IDLE;
          end else begin
            state_r <= S_STEP;
          end
        end
        S_REPORT: begin
          phase_r <= phase_r + 1'b1;
          if (phase_r == 2'd3) begin
            state_r <= S_WAIT;
          end
        end
        S_STEP: begin
          if (phase_r == 2'd2) begin
            phase_r <= '0;
            step_r  <= step_r + 1'b1;
            if (step_r == STEP_LAST) begin
              state_r <= room_on ? S_ROOM : S_DONE;
            end
          end else begin
            phase_r <= phase_r + 1'b1;
          end
        end
        S_ROOM: begin
          if (room_done) begin
            state_r <= S_DONE;
          end
        end
        S_DONE: begin
          if (seq_load) begin
            state_r <= (first_pass && desc_r.last_in_frame) ? S_WAIT : S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // CTU intake
  always_ff @(posedge i_clk) begin
    if (in_fire && seq_on) begin
      desc_r    <= i_desc;
      satd_r    <= i_satd_ctu;
      satd_qg_r <= i_satd_qg;
      seen_r    <= in_seen;
    end
  end

  // A CTU waits for the reports of its pass up to three places back. At the end
  // of a first pass we wait for all of them, because the coded pass needs the
  // whole first-pass sum at its first CTU.
  always_ff @(posedge i_clk) begin
    if (in_fire && seq_on) begin
      need_r <= in_seen;
    end else if (seq_load && first_pass && desc_r.last_in_frame) begin
      need_r <= ctus_total_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r      <= 1'b0;
      first_done_r <= 1'b0;
      second_r     <= 1'b0;
    end else if (i_abort) begin
      drain_r      <= 1'b0;
      first_done_r <= 1'b0;
      second_r     <= 1'b0;
    end else if (i_frame_start) begin
      drain_r      <= 1'b0;
      first_done_r <= 1'b0;
      second_r     <= keep_first;
    end else if (seq_load && first_pass && desc_r.last_in_frame) begin
      drain_r <= 1'b1;
    end else if (drain_r && state_r == S_WAIT && consumed_r == need_r) begin
      drain_r      <= 1'b0;
      first_done_r <= 1'b1;
    end
  end

  // Frame-wide sums of the pass. The coded pass keeps the first pass's slice count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slices_r   <= '0;
      satd_sum_r <= '0;
    end else if (i_abort || (i_frame_start && !keep_first)) begin
      slices_r   <= '0;
      satd_sum_r <= '0;
    end else if (i_frame_start) begin
      satd_sum_r <= '0;
    end else if (in_fire && seq_on) begin
      if (i_desc.first_in_slice && !second_r) begin
        slices_r <= slices_r + 1'b1;
      end
      if (i_desc.addr == '0) begin
        satd_sum_r <= i_satd_ctu;
      end else begin
        satd_sum_r <= add_sat(satd_sum_r, i_satd_ctu);
      end
    end
  end

  // ------------------------------------------------------------------
  // Report steps: 0 take and look up the scale, 1 multiply, 2 shift, 3 add
  // ------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == S_REPORT) begin
      case (phase_r)
        2'd0: begin
          rpt_bits_r     <= report_head;
          rpt_offset_r   <= single_pass ? offset_head : '0;
          rpt_is_first_r <= first_pass;
          rpt_first_r    <= first_bits_r[FIRST_PASS_AW'(consumed_r)];
          rpt_scale_r    <= single_pass ? exp_tab(offset_head[6:0]) : exp_tab(7'd0);
        end
        2'd1: begin
          rpt_product_r <= PRODUCT_W'(rpt_bits_r * rpt_scale_r);
        end
        2'd2: begin
          rpt_virtual_r <= virtual_bits(rpt_product_r, rpt_offset_r);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      consumed_r    <= '0;
      spent_r       <= '0;
      virtual_r     <= '0;
      first_total_r <= '0;
      first_seen_r  <= '0;
    end else if (i_frame_start || i_abort) begin
      consumed_r   <= '0;
      spent_r      <= '0;
      virtual_r    <= '0;
      first_seen_r <= '0;
      if (!keep_first || i_abort) begin
        first_total_r <= '0;
      end
    end else if (state_r == S_REPORT && phase_r == 2'd3) begin
      consumed_r <= consumed_r + 1'b1;
      if (rpt_is_first_r) begin
        first_total_r <= add_sat(first_total_r, SUM_W'(rpt_bits_r));
      end else begin
        spent_r <= add_sat(spent_r, SUM_W'(rpt_bits_r));
        if (second_r) begin
          first_seen_r <= add_sat(first_seen_r, SUM_W'(rpt_first_r));
        end else begin
          virtual_r <= add_sat(virtual_r, rpt_virtual_r);
        end
      end
    end
  end

  // First-pass sizes, one per CTU
  always_ff @(posedge i_clk) begin
    if (state_r == S_REPORT && phase_r == 2'd3 && rpt_is_first_r) begin
      first_bits_r[FIRST_PASS_AW'(consumed_r)] <= rpt_bits_r;
    end
  end

  // ------------------------------------------------------------------
  // Log2 look-up
  // ------------------------------------------------------------------
  logic [STEP_W-1:0] lg_index;
  logic [       3:0] qg_num;

  assign lg_index = step_r - STEP_LG_FIRST;

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && phase_r == 2'd0 && step_r >= STEP_LG_FIRST && step_r < STEP_OFFSET) begin
      lg_in_r <= lg_operand(lg_index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && phase_r == 2'd1) begin
      lg_exp_r   <= leading_one(lg_in_r);
      lg_mant_r  <= mantissa(lg_in_r);
      lg_small_r <= (lg_in_r <= SUM_W'(1));
    end
  end

  assign lg_out = lg_small_r ? '0 : {lg_exp_r, log_tab(lg_mant_r)};

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && phase_r == 2'd2 && step_r >= STEP_LG_FIRST && step_r < STEP_OFFSET) begin
      lg_value_r[lg_index[4:0]] <= lg_out;
    end
  end

  // ------------------------------------------------------------------
  // Target, offsets and floor
  // ------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r == STEP_TARGET) begin
      case (phase_r)
        2'd0: begin
          hdr_r <= HDR_FRAME_BITS + SUM_W'(slices_r) * HDR_SLICE_BITS;
          if (i_cfg.cap_bits == '0) begin
            capped_r <= i_cfg.target_bits;
          end else begin
            capped_r <= min_u32(i_cfg.target_bits, i_cfg.cap_bits - (i_cfg.cap_bits >> 4));
          end
        end
        2'd1: begin
          budget_r <= (capped_r > hdr_r) ? capped_r - hdr_r : SUM_W'(1);
        end
        default: begin
          remain_r <= (budget_r > spent_r) ? budget_r - spent_r : SUM_W'(1);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r == STEP_OFFSET) begin
      case (phase_r)
        2'd0: begin
          if (second_r) begin
            offset_raw_r <= lg_diff(lg_value_r[LG_SPENT], lg_value_r[LG_REMAIN]);
          end else if (single_pass && seen_r != '0) begin
            offset_raw_r <= lg_diff(lg_value_r[LG_SPENT], lg_value_r[LG_REMAIN]) +
                lg_diff(lg_value_r[LG_LEFT], lg_value_r[LG_SEEN]);
          end else begin
            offset_raw_r <= '0;
          end
          ctu_adj_raw_r <= lg_diff(
              lg_value_r[LG_SATD], lg_value_r[LG_AVERAGE]
          ) + DIFF_W'(lg_value_r[LG_COUNT]);
          floor_raw_r <= DIFF_W'(lg_value_r[LG_SCALED]) - FLOOR_KNEE;
        end
        2'd1: begin
          offset_r <= OFFSET_W'(clip_s(offset_raw_r, OFFSET_MIN, OFFSET_MAX));
          ctu_adj_r <= (satd_sum_r == '0) ? '0 : clip_s(
              ctu_adj_raw_r >>> 2, -CTU_ADJ_LIMIT, CTU_ADJ_LIMIT
          );
          floor_r <= coder_floor(floor_raw_r);
        end
        default: begin
          offset_q4_r <= Q4_W'((32'(offset_r) * $signed({1'b0, slope_q4(i_cfg.qp)})) >>> 7);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r == STEP_BASE && phase_r == 2'd0) begin
      base_r <= $signed({4'b0000, i_cfg.qp, 4'b0000}) + ctu_adj_r + offset_q4_r;
      window_lo_r <= (i_cfg.qp > QP_W'(WINDOW_BELOW)) ? i_cfg.qp - QP_W'(WINDOW_BELOW) : '0;
      window_hi_r <= (i_cfg.qp < QP_W'(QP_MAX - WINDOW_ABOVE)) ? i_cfg.qp + QP_W'(WINDOW_ABOVE) :
          QP_W'(QP_MAX);
    end
  end

  // ------------------------------------------------------------------
  // QG QPs: 0 QG offset, 1 sum with dither, 2 shift, floor and window
  // ------------------------------------------------------------------
  assign qg_num = 4'(step_r - STEP_QG_FIRST);

  // The first 2^m dither entries sit 16 / 2^m apart from 15 down, so a frame of fewer
  // than eight QGs takes them down to centre them on the fraction
  logic [FB_COUNT_W+3:0] frame_groups;
  logic [           2:0] dither_centre;

  assign frame_groups = (FB_COUNT_W + 4)'(ctus_total_r) << (2 * i_cfg.qg_depth);
  assign dither_centre = (frame_groups >= 8) ? 3'd0 : (frame_groups >= 4) ? 3'd1 :
      (frame_groups >= 2) ? 3'd3 : 3'd7;

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r >= STEP_QG_FIRST) begin
      case (phase_r)
        2'd0: begin
          if (i_cfg.qg_depth == 2'd0 || satd_r == '0) begin
            qg_adj_r <= '0;
          end else begin
            qg_adj_r <= clip_s(
                $signed(
                    DIFF_W'(lg_value_r[LG_QG+int'(qg_num)]) + (DIFF_W'(i_cfg.qg_depth) << 8) -
                    DIFF_W'(lg_value_r[LG_SATD])
                ) >>> 2,
                -QG_ADJ_LIMIT,
                QG_ADJ_LIMIT
            );
          end
        end
        2'd1: begin
          qg_sum_r <= base_r + qg_adj_r +
              Q4_W'(dither(dither_index(i_cfg.qg_depth, desc_r.addr[3:0], qg_num))) -
              Q4_W'(dither_centre);
        end
        default: ;
      endcase
    end
  end

  logic [QP_W-1:0] qg_final;


  assign qg_final = window_qp(qg_sum_r, floor_r, window_lo_r, window_hi_r);

  // Whether the coder floor raised a QG above both its rate-control QP and the window's low end
  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r == STEP_TARGET) begin
      floor_set_r <= 1'b0;
    end else if (state_r == S_STEP && step_r >= STEP_QG_FIRST && phase_r == 2'd2) begin
      if ((qg_sum_r >>> 4) < $signed(Q4_W'(floor_r)) && floor_r > window_lo_r) begin
        floor_set_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r >= STEP_QG_FIRST && phase_r == 2'd2) begin
      for (int b = 0; b < QG_PER_CTU; b++) begin
        case (i_cfg.qg_depth)
          2'd0: if (qg_num == 4'd0) qg_qp_r[b] <= qg_final;
          2'd1: if (qg_num == 4'(b >> 2)) qg_qp_r[b] <= qg_final;
          default: if (qg_num == 4'(b)) qg_qp_r[b] <= qg_final;
        endcase
      end
    end
  end


  // ------------------------------------------------------------------
  // Frame room
  // ------------------------------------------------------------------
  // Reserve of a CTU: its minimal coding charged without states, which is the
  // partition the picture edge forces, SAO coded as off and the terminating bin.
  // cw and ch are the CTU's width and height inside the picture in 8x8 cells.
  function automatic logic [RESERVE_W-1:0] reserve_bits(input logic [3:0] cw, input logic [3:0] ch,
                                                         input logic sao_luma,
                                                         input logic sao_chroma,
                                                         input logic byte_limit);
    logic [6:0] cus;
    logic [RESERVE_W-1:0] bits;
    cus = '0;
    for (int y32 = 0; y32 < 8; y32 += 4) begin
      for (int x32 = 0; x32 < 8; x32 += 4) begin
        if (x32 < int'(cw) && y32 < int'(ch)) begin
          if (x32 + 4 <= int'(cw) && y32 + 4 <= int'(ch)) begin
            cus = cus + 1'b1;
          end else begin
            for (int y16 = y32; y16 < y32 + 4; y16 += 2) begin
              for (int x16 = x32; x16 < x32 + 4; x16 += 2) begin
                if (x16 < int'(cw) && y16 < int'(ch)) begin
                  if (x16 + 2 <= int'(cw) && y16 + 2 <= int'(ch)) begin
                    cus = cus + 1'b1;
                  end else begin
                    for (int y8 = y16; y8 < y16 + 2; y8++) begin
                      for (int x8 = x16; x8 < x16 + 2; x8++) begin
                        if (x8 < int'(cw) && y8 < int'(ch)) cus = cus + 1'b1;
                      end
                    end
                  end
                end
              end
            end
          end
        end
      end
    end
    // Six regular bins and five bypass bins a CU, nine regular bins for 64x64
    if (cw == 4'd8 && ch == 4'd8) begin
      bits = RESERVE_W'(9 * 6 + 5);
    end else begin
      bits = RESERVE_W'(cus) * RESERVE_W'(6 * 6 + 5);
    end
    if (sao_luma || sao_chroma) begin
      bits = bits + RESERVE_W'(6) * (RESERVE_W'(2) + RESERVE_W'(sao_luma) + RESERVE_W'(sao_chroma));
    end
    bits = bits + RESERVE_W'(26) + (byte_limit ? RESERVE_W'(96) : '0);
    return bits;
  endfunction

  function automatic logic [RESERVE_W-1:0] scaled_reserve(input logic [RESERVE_W-1:0] bits);
    return RESERVE_W'((3 * (RESERVE_W + 2)'(bits) + 1) >> 1);
  endfunction

  // Cells of the last CTU column and row
  logic [3:0] last_cw;
  logic [3:0] last_ch;
  logic       byte_limit;

  logic [2:0] cells_w;
  logic [2:0] cells_h;

  // Cells past the last whole CTU, from the picture size rounded up to 8
  assign cells_w = 3'((i_cfg.pic_w + PIC_DIM_W'(7)) >> 3);
  assign cells_h = 3'((i_cfg.pic_h + PIC_DIM_W'(7)) >> 3);
  assign last_cw = (cells_w[2:0] == '0) ? 4'd8 : {1'b0, cells_w[2:0]};
  assign last_ch = (cells_h[2:0] == '0) ? 4'd8 : {1'b0, cells_h[2:0]};
  assign byte_limit = i_cfg.slice_bytes != '0;

  // Scaled reserves of the whole frame, pipelined from the frame settings. The
  // frame's first CTU comes thousands of cycles after these settle.
  logic [RESERVE_W-1:0] sr_full_r;
  logic [RESERVE_W-1:0] sr_right_r;
  logic [RESERVE_W-1:0] sr_bottom_r;
  logic [RESERVE_W-1:0] sr_corner_r;
  logic [6:0] cols_less_r;
  logic [6:0] rows_less_r;
  logic [13:0] inner_ctus_r;
  logic [RESERVE_SUM_W-1:0] edge_sum_r;
  logic [RESERVE_SUM_W-1:0] inner_sum_r;
  logic [RESERVE_SUM_W-1:0] reserve_total_r;

  always_ff @(posedge i_clk) begin
    sr_full_r <= scaled_reserve(reserve_bits(4'd8, 4'd8, i_cfg.sao_luma, i_cfg.sao_chroma,
                                             byte_limit));
    sr_right_r <= scaled_reserve(reserve_bits(last_cw, 4'd8, i_cfg.sao_luma, i_cfg.sao_chroma,
                                              byte_limit));
    sr_bottom_r <= scaled_reserve(reserve_bits(4'd8, last_ch, i_cfg.sao_luma, i_cfg.sao_chroma,
                                               byte_limit));
    sr_corner_r <= scaled_reserve(reserve_bits(last_cw, last_ch, i_cfg.sao_luma,
                                               i_cfg.sao_chroma, byte_limit));
    cols_less_r <= ctu_cols - 1'b1;
    rows_less_r <= ctu_rows - 1'b1;
    inner_ctus_r <= cols_less_r * rows_less_r;
    edge_sum_r <= RESERVE_SUM_W'(rows_less_r) * RESERVE_SUM_W'(sr_right_r) +
        RESERVE_SUM_W'(cols_less_r) * RESERVE_SUM_W'(sr_bottom_r) + RESERVE_SUM_W'(sr_corner_r);
    inner_sum_r <= RESERVE_SUM_W'(inner_ctus_r) * RESERVE_SUM_W'(sr_full_r);
    reserve_total_r <= inner_sum_r + edge_sum_r;
  end

  // Independent slices of the frame, counted by stepping from slice start to
  // slice start after the settings have settled
  logic [CTU_ADDR_W+1:0] walk_step;

  assign walk_step = (i_cfg.slice_ctus == '0) ? (CTU_ADDR_W + 2)'(ctus_total_r) :
      (CTU_ADDR_W + 2)'(i_cfg.slice_ctus);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      walk_busy_r    <= 1'b0;
      walk_delay_r   <= '0;
      walk_addr_r    <= '0;
      slices_total_r <= '0;
    end else if (i_frame_start) begin
      walk_busy_r    <= 1'b1;
      walk_delay_r   <= 2'd3;
      walk_addr_r    <= '0;
      slices_total_r <= '0;
    end else if (walk_busy_r) begin
      if (walk_delay_r != '0) begin
        walk_delay_r <= walk_delay_r - 1'b1;
      end else if (walk_addr_r < (CTU_ADDR_W + 2)'(ctus_total_r)) begin
        walk_addr_r    <= walk_addr_r + walk_step;
        slices_total_r <= slices_total_r + 1'b1;
      end else begin
        walk_busy_r <= 1'b0;
      end
    end
  end

  // Parameter sets and the bounds of the CTUs stage 2 has committed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start || i_abort) begin
      param_seen_r <= 1'b0;
      bounds_r     <= '0;
    end else begin
      if (i_param_valid && !param_seen_r) begin
        param_seen_r <= 1'b1;
      end
      if (i_bound_valid) begin
        bounds_r <= bounds_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_param_valid && !param_seen_r) begin
      param_bits_r <= {i_param_bytes[SUM_W-4:0], 3'b000};
    end
    if (i_bound_valid) begin
      bound_prev_r <= bound_last_r;
      bound_last_r <= i_bound;
    end
  end

  // Room of CTU k, with n = max(0, k - 2):
  //   cap - parameter sets - 96 per slice - reports of CTUs below n
  //   - 96 per CTU below n under a byte limit - bounds of CTUs n to k - 1
  //   - scaled reserves of the CTUs after k
  // Every term but the bound of CTU k - 1 is taken while stage 2 still works on it.
  logic [CTU_ADDR_W-1:0] room_addr;
  logic [3:0] room_cw;
  logic [3:0] room_ch;
  logic room_go;
  logic signed [ROOM_W-1:0] room_twice;
  logic signed [ROOM_W-1:0] reserve_thrice;

  assign room_addr = desc_r.addr;
  assign room_cw = (7'(desc_r.x) == ctu_cols - 1'b1) ? last_cw : 4'd8;
  assign room_ch = (7'(desc_r.y) == ctu_rows - 1'b1) ? last_ch : 4'd8;
  assign room_go = (state_r == S_ROOM) && (room_step_r != 4'd0 || (param_seen_r && !walk_busy_r)) &&
      (room_step_r != 4'd6 || bounds_r == FB_COUNT_W'(room_addr));
  assign room_done = (state_r == S_ROOM) && room_step_r == 4'd8;
  assign room_twice = room_r <<< 1;
  assign reserve_thrice = $signed(ROOM_W'(3 * (RESERVE_W + 2)'(reserve_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start || i_abort) begin
      room_step_r <= '0;
    end else if (room_done) begin
      room_step_r <= '0;
    end else if (room_go) begin
      room_step_r <= room_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (room_go) begin
      case (room_step_r)
        4'd0: begin
          room_acc_r <= $signed(ROOM_W'(i_cfg.cap_bits)) - $signed(ROOM_W'(param_bits_r));
          reserve_r <= reserve_bits(room_cw, room_ch, i_cfg.sao_luma, i_cfg.sao_chroma,
                                    byte_limit);
        end
        4'd1: begin
          room_acc_r <= room_acc_r - $signed(ROOM_W'(slices_total_r) * SEGMENT_HEADER_BITS);
          reserve_scaled_r <= scaled_reserve(reserve_r);
        end
        4'd2: begin
          room_acc_r <= room_acc_r - $signed(ROOM_W'(spent_r));
          reserve_ahead_r <= reserve_total_r - reserve_used_r;
        end
        4'd3: begin
          if (byte_limit) begin
            room_acc_r <= room_acc_r - $signed(ROOM_W'(seen_r) * SEGMENT_HEADER_BITS);
          end
          reserve_ahead_r <= reserve_ahead_r - RESERVE_SUM_W'(reserve_scaled_r);
        end
        4'd4: begin
          if (room_addr >= CTU_ADDR_W'(2)) begin
            room_acc_r <= room_acc_r - $signed(ROOM_W'(
                (bounds_r == FB_COUNT_W'(room_addr)) ? bound_prev_r : bound_last_r));
          end
        end
        4'd5: begin
          room_acc_r <= room_acc_r - $signed(ROOM_W'(reserve_ahead_r));
        end
        4'd6: begin
          room_r <= (room_addr != '0) ? room_acc_r - $signed(ROOM_W'(bound_last_r)) : room_acc_r;
        end
        4'd7: begin
          room_big_r <= room_twice >= $signed(ROOM_W'(3 * ctu_limit));
          room_none_r <= room_r <= 0;
          third_r <= (THIRD_W + 21)'(room_twice[THIRD_W-1:0]) * (THIRD_W + 21)'(THIRD_SCALE);
          minimal_r <= reserve_thrice > room_twice;
        end
        default: begin
          if (room_big_r) begin
            allowance_r <= ctu_limit;
          end else if (room_none_r) begin
            allowance_r <= '0;
          end else begin
            allowance_r <= SUM_W'(third_r >> 20);
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start || i_abort) begin
      reserve_used_r <= '0;
    end else if (room_done) begin
      reserve_used_r <= reserve_used_r + RESERVE_SUM_W'(reserve_scaled_r);
    end
  end

  // ------------------------------------------------------------------
  // Helpers

  function automatic logic [SUM_W-1:0] lg_operand(input logic [STEP_W-1:0] index);
    logic [SUM_W-1:0] operand;
    logic [      3:0] qg;
    qg = index[3:0] - 4'(LG_QG);
    case (index)
      STEP_W'(LG_SATD): operand = satd_r;
      STEP_W'(LG_AVERAGE): operand = satd_sum_r;
      STEP_W'(LG_COUNT): operand = SUM_W'(desc_r.addr) + 1'b1;
      STEP_W'(LG_REMAIN): operand = remain_r;
      STEP_W'(LG_SPENT): operand = second_r ? first_total_r - first_seen_r : virtual_r;
      STEP_W'(LG_LEFT): operand = SUM_W'(ctus_total_r - seen_r);
      STEP_W'(LG_SEEN): operand = SUM_W'(seen_r);
      STEP_W'(LG_SCALED): operand = i_cfg.fmt_p010 ? satd_r >> 2 : satd_r;
      default: begin
        case (i_cfg.qg_depth)
          2'd2: operand = SUM_W'(satd_qg_r[qg]);
          2'd1: begin
            if (qg < 4'd4) begin
              operand = SUM_W'(satd_qg_r[{qg[1:0], 2'd0}]) + SUM_W'(satd_qg_r[{qg[1:0], 2'd1}]) +
                  SUM_W'(satd_qg_r[{qg[1:0], 2'd2}]) + SUM_W'(satd_qg_r[{qg[1:0], 2'd3}]);
            end else begin
              operand = '0;
            end
          end
          default: operand = '0;
        endcase
      end
    endcase
    return operand;
  endfunction

  // A CTU waiting for a report that has not arrived needs no clock, because the
  // feedback opens our gate at the top level
  logic report_wait;

  assign report_wait  = (state_r == S_WAIT) && report_empty && (consumed_r != need_r);

  assign o_desc_valid = out_valid_r;
  assign o_desc       = out_desc_r;
  assign o_qp_set     = out_qp_r;
  assign o_qp_sum     = qp_sum_r;
  assign o_floor_set  = out_floor_r;
  assign o_idle       = !out_valid_r && !walk_busy_r && (state_r == S_IDLE || report_wait);

  // Only the bit count of the feedback is used here
  logic unused_inputs;
  assign unused_inputs = ^{i_fb.tag, i_fb.addr, i_fb.bin_count, i_fb.cycles, i_param_bytes[31:29],
                           report_full,
                           report_count, offset_empty, offset_full, offset_count};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready && !i_abort && !i_frame_start |=> o_desc_valid && $stable(
      o_desc
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready && !i_abort && !i_frame_start |=> $stable(
      o_qp_set
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_ready |-> frame_active_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fb_take |-> fb_count_r != '1);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start || i_abort)
    report_push |-> !report_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start || i_abort)
    offset_push |-> !offset_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start || i_abort)
    offset_pop |-> !offset_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_fire && rc_on && first_pass |-> FB_COUNT_W'(i_desc.addr) < FB_COUNT_W'(FIRST_PASS_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire |-> i_desc.pass1 == first_pass);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_load |-> qg_qp_r[0] <= QP_W'(QP_MAX));
`endif
endmodule
