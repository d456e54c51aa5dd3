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
  logic                                         room_done;
  logic                                         room_busy;
  logic         [     SUM_W-1:0]                allowance_r;
  logic                                         minimal_r;
  logic                                         floor_set_r;
  logic                                         out_floor_r;

  logic                                         rc_on;
  logic                                         lag_met;
  logic         [FB_COUNT_W-1:0]                ctu_in_slice;
  logic         [  FB_COUNT_W:0]                fb_reach;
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
  // The report count is moved up by the lag rather than the address down, so the
  // descriptor meets only a compare on its way to our ready. The first two CTUs of the
  // frame, where the subtract would wrap, are among the first three of their slice.
  assign ctu_in_slice = FB_COUNT_W'(i_desc.addr) - FB_COUNT_W'(i_desc.slice_addr);
  assign fb_reach = {1'b0, fb_count_r} + (FB_COUNT_W + 1)'(FB_LAG - 1);
  assign lag_met = (ctu_in_slice < FB_COUNT_W'(FB_LAG)) ||
                   (fb_reach >= (FB_COUNT_W + 1)'(i_desc.addr));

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
  // The SATD sum adds the registered CTU figure a cycle after the intake, so the sum
  // does not start at the rough decision's output. The sequencer reads it two cycles
  // after the intake at the earliest.
  logic sum_add_r;
  logic sum_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_add_r <= 1'b0;
    end else begin
      sum_add_r <= in_fire && seq_on && !i_abort && !i_frame_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire && seq_on) begin
      sum_first_r <= i_desc.addr == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slices_r   <= '0;
      satd_sum_r <= '0;
    end else if (i_abort || (i_frame_start && !keep_first)) begin
      slices_r   <= '0;
      satd_sum_r <= '0;
    end else if (i_frame_start) begin
      satd_sum_r <= '0;
    end else begin
      if (in_fire && seq_on && i_desc.first_in_slice && !second_r) begin
        slices_r <= slices_r + 1'b1;
      end
      if (sum_add_r) begin
        satd_sum_r <= sum_first_r ? satd_r : add_sat(satd_sum_r, satd_r);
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
  // The frame's target and cap are registered at our port. The target step comes at
  // least two cycles after a CTU's intake, long after the frame settings change.
  logic [31:0] target_bits_r;
  logic [31:0] cap_bits_r;

  always_ff @(posedge i_clk) begin
    target_bits_r <= i_cfg.target_bits;
    cap_bits_r    <= i_cfg.cap_bits;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_STEP && step_r == STEP_TARGET) begin
      case (phase_r)
        2'd0: begin
          hdr_r <= HDR_FRAME_BITS + SUM_W'(slices_r) * HDR_SLICE_BITS;
          if (cap_bits_r == '0) begin
            capped_r <= target_bits_r;
          end else begin
            capped_r <= min_u32(target_bits_r, cap_bits_r - (cap_bits_r >> 4));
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
  jr_rc_room u_room (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_frame_start(i_frame_start),
      .i_abort      (i_abort),
      .i_ctus_total (ctus_total_r),
      .i_ctu_cols   (ctu_cols),
      .i_ctu_rows   (ctu_rows),
      .i_ctu_limit  (ctu_limit),
      .i_param_valid(i_param_valid),
      .i_param_bytes(i_param_bytes),
      .i_bound_valid(i_bound_valid),
      .i_bound      (i_bound),
      .i_active     (state_r == S_ROOM),
      .i_desc       (desc_r),
      .i_spent      (spent_r),
      .i_seen       (seen_r),
      .o_done       (room_done),
      .o_allowance  (allowance_r),
      .o_minimal    (minimal_r),
      .o_busy       (room_busy)
  );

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
  assign o_idle       = !out_valid_r && !room_busy && (state_r == S_IDLE || report_wait);

  // Only the bit count of the feedback is used here
  logic unused_inputs;
  assign unused_inputs = ^{i_fb.tag, i_fb.addr, i_fb.bin_count, i_fb.cycles, report_full,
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
