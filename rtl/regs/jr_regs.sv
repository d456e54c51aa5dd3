// APB4 register block, job queue and frame sequencing
//
// Software fills the staging registers and pushes them into a four-deep job
// queue. When no frame runs, the head job is copied into the shadow set
// (o_cfg) and the frame starts. The frame ends once every unit reports idle,
// at which point a result entry is pushed and the next job may start.
module jr_regs
  import jr_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096,
    parameter int RDO_CAND = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_rst_n,

    // APB4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    output logic                    o_irq,

    // Frame sequencing
    output jr_cfg_t                 o_cfg,
    output logic                    o_frame_start,
    output logic                    o_frame_active,
    output logic                    o_abort,
    input  logic                    i_frame_idle,
    output logic    [NUM_UNITS-1:0] o_unit_en,

    // Frame result
    input logic [31:0] i_frame_bytes,
    input logic [31:0] i_qp_sum,
    input logic        i_err_read,
    input logic        i_err_write,
    input logic        i_oversize_seg,
    input logic [31:0] i_frame_offset,

    // Stream ring
    output logic [AXI_ADDR_W-1:0] o_ring_base,
    output logic [AXI_ADDR_W-1:0] o_ring_size,
    output logic [AXI_ADDR_W-1:0] o_ring_rptr,
    output logic                  o_ring_set,
    input  logic [AXI_ADDR_W-1:0] i_ring_wptr
);

  // Word addresses (byte offset / 4)
  localparam int WORD_W = APB_ADDR_W - 2;
  localparam logic [WORD_W-1:0] W_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] W_BUILD = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] W_CTRL = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] W_STATUS = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] W_JOB_PUSH = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] W_JOB_REFUSE = WORD_W'(12'h01C >> 2);
  localparam logic [WORD_W-1:0] W_RESULT_BYTES = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] W_RESULT_QP_SUM = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] W_RESULT_FLAGS = WORD_W'(12'h028 >> 2);
  localparam logic [WORD_W-1:0] W_RESULT_OFFSET = WORD_W'(12'h02C >> 2);
  localparam logic [WORD_W-1:0] W_RESULT_POP = WORD_W'(12'h030 >> 2);
  localparam logic [WORD_W-1:0] W_RING_BASE = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] W_RING_SIZE = WORD_W'(12'h044 >> 2);
  localparam logic [WORD_W-1:0] W_RING_WPTR = WORD_W'(12'h048 >> 2);
  localparam logic [WORD_W-1:0] W_RING_RPTR = WORD_W'(12'h04C >> 2);
  localparam logic [WORD_W-1:0] W_RING_THRESH = WORD_W'(12'h050 >> 2);
  localparam logic [WORD_W-1:0] W_JOB_FIRST = WORD_W'(12'h100 >> 2);

  // Job staging registers, in address order from 0x100
  localparam int NUM_JOB_REGS = 17;
  localparam int JOB_INDEX_W = 5;
  localparam int J_SRC_LUMA = 0;
  localparam int J_SRC_CHROMA = 1;
  localparam int J_SRC_STRIDE = 2;
  localparam int J_PIC_SIZE = 3;
  localparam int J_FORMAT = 4;
  localparam int J_REC_LUMA = 5;
  localparam int J_REC_CHROMA = 6;
  localparam int J_REC_STRIDE = 7;
  localparam int J_QP = 8;
  localparam int J_TARGET_BITS = 9;
  localparam int J_CAP_BITS = 10;
  localparam int J_SLICE = 11;
  localparam int J_LF = 12;
  localparam int J_CODING = 13;
  localparam int J_WORK_BUDGET = 14;
  localparam int J_UNIT_EN = 15;
  localparam int J_CODER_BUDGET = 16;

  localparam logic [NUM_JOB_REGS-1:0][31:0] JOB_MASK = {
    32'h0000_FFFF,  // CODER_BUDGET
    32'h0000_07FF,  // UNIT_EN
    32'h0000_FFFF,  // WORK_BUDGET
    32'hFF9F_1F07,  // CODING
    32'h0003_0FF1,  // LF
    32'hFFFF_0FFF,  // SLICE
    32'hFFFF_FFFF,  // CAP_BITS
    32'hFFFF_FFFF,  // TARGET_BITS
    32'h7F01_033F,  // QP
    32'h8000_FFFF,  // REC_STRIDE
    32'hFFFF_FFFF,  // REC_CHROMA
    32'hFFFF_FFFF,  // REC_LUMA
    32'h0000_0001,  // FORMAT
    32'h1FFF_1FFF,  // PIC_SIZE
    32'h0000_FFFF,  // SRC_STRIDE
    32'hFFFF_FFFF,  // SRC_CHROMA
    32'hFFFF_FFFF  // SRC_LUMA
  };
  localparam logic [31:0] UNIT_EN_RESET = 32'h0000_07FF;
  // Rounding offset 171/512 out of reset
  localparam logic [31:0] CODING_RESET = 32'h5580_0000;

  localparam logic [31:0] ID_VALUE = 32'h4A52_5643;
  localparam logic [31:0] BUILD_VALUE = {
    12'd0, 4'(RDO_CAND), 8'(MAX_PIC_WIDTH / CTB_SIZE), 4'd0, 4'(BIT_DEPTH)
  };

  // Interrupt bits
  localparam int IRQ_W = 5;
  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_QUEUE_SPACE = 1;
  localparam int IRQ_RING_SPACE = 2;
  localparam int IRQ_ERROR = 3;
  localparam int IRQ_ABORT_DONE = 4;

  // Refuse reasons
  localparam int REFUSE_W = 8;
  localparam int REFUSE_FULL = 0;
  localparam int REFUSE_ALIGN = 1;
  localparam int REFUSE_SIZE = 2;
  localparam int REFUSE_FORMAT = 3;
  localparam int REFUSE_QP = 4;
  localparam int REFUSE_UNIT_EN = 5;
  localparam int REFUSE_RANGE = 6;
  localparam int REFUSE_RING = 7;

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = 2;
  localparam int QUEUE_COUNT_W = 3;
  localparam int RESULT_DEPTH = 4;
  localparam int RESULT_COUNT_W = 3;
  localparam int RESULT_W = $bits(jr_result_t);
  localparam int MIN_FRAME_CYCLES = 4;
  localparam int AGE_W = 3;
  localparam int CTU_COUNT_W = 2 * (PIC_DIM_W - CTB_LOG2);
  localparam logic [PIC_DIM_W-1:0] MIN_DIM = PIC_DIM_W'(8);
  localparam logic [PIC_DIM_W-1:0] MAX_WIDTH = PIC_DIM_W'(MAX_PIC_WIDTH);
  localparam logic [PIC_DIM_W-1:0] MAX_HEIGHT = PIC_DIM_W'(4096);

  // APB phases
  logic setup;
  logic access;
  logic live;
  logic wr_access;
  logic rd_access;

  // Registers
  logic [NUM_JOB_REGS-1:0][31:0] job_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [REFUSE_W-1:0] refuse_r;
  logic [REFUSE_W-1:0] check_r;
  logic [AXI_ADDR_W-1:0] ring_base_r;
  logic [AXI_ADDR_W-1:0] ring_size_r;
  logic [AXI_ADDR_W-1:0] ring_rptr_r;
  logic [AXI_ADDR_W-1:0] ring_thresh_r;

  // Address decoded in the setup phase
  logic [WORD_W-1:0] word_r;
  logic mapped_r;
  logic [WORD_W-1:0] setup_word;
  logic setup_mapped;
  logic [JOB_INDEX_W-1:0] job_index;
  logic [APB_DATA_W-1:0] rd_data;

  // Write strobes
  logic [31:0] wr_mask;
  logic wr_ctrl_abort;
  logic wr_push;
  logic wr_pop;
  logic wr_ring_geometry;
  logic wr_ring_locked;
  logic push_ok;
  logic [REFUSE_W-1:0] push_reasons;

  // Job queue
  jr_cfg_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  jr_cfg_t staged_cfg;

  // Frame control
  jr_cfg_t cfg_r;
  logic frame_start_r;
  logic frame_active_r;
  logic abort_r;
  logic aborting_r;
  logic [AGE_W-1:0] age_r;
  logic [FRAME_TAG_W-1:0] tag_r;
  logic [CTU_ADDR_W:0] frame_ctus_r;
  logic start_now;
  logic frame_end;
  logic pass_end;
  logic rec_en_job_r;
  logic [PIC_DIM_W-CTB_LOG2-1:0] staged_ctus_w;
  logic [PIC_DIM_W-CTB_LOG2-1:0] staged_ctus_h;
  logic [CTU_COUNT_W-1:0] staged_ctus;
  logic abort_done;

  // Result FIFO
  jr_result_t result_in;
  jr_result_t result_head;
  logic result_full;
  logic result_empty;
  logic [RESULT_COUNT_W-1:0] result_count;
  logic [RESULT_W-1:0] result_head_bits;
  logic result_pop;

  // Ring free space
  logic [AXI_ADDR_W-1:0] ring_wptr_in_r;
  logic [AXI_ADDR_W-1:0] ring_rptr_in_r;
  logic [AXI_ADDR_W-1:0] ring_size_in_r;
  logic [AXI_ADDR_W-1:0] ring_thresh_in_r;
  logic [AXI_ADDR_W:0] ring_diff;
  logic [AXI_ADDR_W-1:0] ring_free_r;
  logic [AXI_ADDR_W-1:0] ring_free_thresh_r;
  logic ring_above_r;
  logic ring_above_valid_r;
  logic ring_free_valid_r;
  logic [AXI_ADDR_W-1:0] ring_free_nxt;

  logic [IRQ_W-1:0] irq_set;

  // i_rst_n follows i_apb_rst_n one cycle later. An access gets PSLVERR while i_apb_rst_n
  // is low and waits while only i_rst_n is low, so no access meets registers in reset.
  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign live = i_apb_rst_n && i_rst_n;
  assign wr_access = access && live && i_pwrite && mapped_r;
  assign rd_access = access && live && !i_pwrite;

  // Byte strobes to bit mask
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      wr_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  // Address decode
  always_comb begin
    setup_word   = i_paddr[APB_ADDR_W-1:2];
    setup_mapped = 1'b0;
    if (i_paddr[1:0] == 2'b00) begin
      unique case (setup_word)
        W_ID, W_BUILD, W_CTRL, W_STATUS, W_IRQ_STATUS, W_IRQ_ENABLE, W_JOB_PUSH, W_JOB_REFUSE,
        W_RESULT_BYTES, W_RESULT_QP_SUM, W_RESULT_FLAGS, W_RESULT_OFFSET, W_RESULT_POP,
        W_RING_BASE, W_RING_SIZE, W_RING_WPTR, W_RING_RPTR, W_RING_THRESH:
        setup_mapped = 1'b1;
        default:
        setup_mapped = (setup_word >= W_JOB_FIRST) &&
                                (setup_word < W_JOB_FIRST + WORD_W'(NUM_JOB_REGS));
      endcase
    end
  end

  // Job register of the access. A mapped word past W_JOB_FIRST is always one of
  // them, and the index is compared once more where it is used, so the codes
  // past the last register have a value.
  assign job_index = JOB_INDEX_W'(word_r - W_JOB_FIRST);

  // Read data, taken from the registers as they stand in the access phase
  always_comb begin
    rd_data = '0;
    unique case (word_r)
      W_ID: rd_data = ID_VALUE;
      W_BUILD: rd_data = BUILD_VALUE;
      W_STATUS: begin
        rd_data[0] = frame_active_r;
        rd_data[1] = aborting_r;
        rd_data[6:4] = queue_count_r;
        rd_data[10:8] = result_count;
      end
      W_IRQ_STATUS: rd_data[IRQ_W-1:0] = irq_status_r;
      W_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable_r;
      W_JOB_REFUSE: rd_data[REFUSE_W-1:0] = refuse_r;
      W_RESULT_BYTES: rd_data = result_empty ? '0 : result_head.bytes;
      W_RESULT_QP_SUM: rd_data = result_empty ? '0 : result_head.qp_sum;
      W_RESULT_FLAGS:
      if (!result_empty) begin
        rd_data[0] = 1'b1;
        rd_data[1] = result_head.err_read;
        rd_data[2] = result_head.err_write;
        rd_data[3] = result_head.aborted;
        rd_data[4] = result_head.oversize_seg;
        rd_data[9:8] = result_head.tag;
        rd_data[16+:CTU_ADDR_W+1] = result_head.ctus;
      end
      W_RESULT_OFFSET: rd_data = result_empty ? '0 : result_head.abort_offset;
      W_RING_BASE: rd_data = ring_base_r;
      W_RING_SIZE: rd_data = ring_size_r;
      W_RING_WPTR: rd_data = i_ring_wptr;
      W_RING_RPTR: rd_data = ring_rptr_r;
      W_RING_THRESH: rd_data = ring_thresh_r;
      default:
      if (mapped_r && word_r >= W_JOB_FIRST) begin
        if (job_index <= JOB_INDEX_W'(NUM_JOB_REGS - 1)) begin
          rd_data = job_r[job_index];
        end
      end
    endcase
  end

  // The setup phase is taken in reset too, so an access whose setup phase falls in reset
  // completes correctly after it. Every access phase follows a setup phase.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      word_r   <= setup_word;
      mapped_r <= setup_mapped;
    end
  end

  // Access phase
  assign wr_ctrl_abort = wr_access && (word_r == W_CTRL) && i_pstrb[0] && i_pwdata[0];
  assign wr_push = wr_access && (word_r == W_JOB_PUSH);
  assign wr_pop = wr_access && (word_r == W_RESULT_POP);
  assign wr_ring_geometry = wr_access && ((word_r == W_RING_BASE) || (word_r == W_RING_SIZE));
  assign wr_ring_locked = wr_ring_geometry && (frame_active_r || (queue_count_r != '0));

  // The check of the staged job lags the staging registers by one cycle, which
  // APB always leaves between a write and the next access phase.
  always_comb begin
    push_reasons = check_r;
    push_reasons[REFUSE_FULL] = (queue_count_r == QUEUE_COUNT_W'(QUEUE_DEPTH));
  end
  assign push_ok   = wr_push && (push_reasons == '0);

  assign o_pready  = !i_apb_rst_n || i_rst_n;
  assign o_prdata  = rd_access ? rd_data : '0;
  assign o_pslverr = access && (!i_apb_rst_n ||
                                (live && (!mapped_r || (wr_push && !push_ok) || wr_ring_locked)));

  // Staging and control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NUM_JOB_REGS; j++) begin
        job_r[j] <= (j == J_UNIT_EN) ? UNIT_EN_RESET : (j == J_CODING) ? CODING_RESET : '0;
      end
      irq_enable_r  <= '0;
      ring_base_r   <= '0;
      ring_size_r   <= '0;
      ring_rptr_r   <= '0;
      ring_thresh_r <= '0;
    end else if (wr_access) begin
      if (word_r >= W_JOB_FIRST) begin
        if (job_index <= JOB_INDEX_W'(NUM_JOB_REGS - 1)) begin
          job_r[job_index] <= (job_r[job_index] & ~wr_mask) | (i_pwdata & wr_mask & JOB_MASK[job_index]);
        end
      end
      if (word_r == W_IRQ_ENABLE) begin
        irq_enable_r <= (irq_enable_r & ~wr_mask[IRQ_W-1:0]) | (i_pwdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]);
      end
      if (word_r == W_RING_BASE && !wr_ring_locked) begin
        ring_base_r <= (ring_base_r & ~wr_mask) | (i_pwdata & wr_mask);
      end
      if (word_r == W_RING_SIZE && !wr_ring_locked) begin
        ring_size_r <= (ring_size_r & ~wr_mask) | (i_pwdata & wr_mask);
      end
      if (word_r == W_RING_RPTR) begin
        ring_rptr_r <= (ring_rptr_r & ~wr_mask) | (i_pwdata & wr_mask);
      end
      if (word_r == W_RING_THRESH) begin
        ring_thresh_r <= (ring_thresh_r & ~wr_mask) | (i_pwdata & wr_mask);
      end
    end
  end

  // Staged job as a shadow set. A job of at most TWO_PASS CTUs with rate
  // control on runs a first pass before the coded one.
  assign staged_ctus_w = job_r[J_PIC_SIZE][PIC_DIM_W-1:CTB_LOG2] +
                         (PIC_DIM_W-CTB_LOG2)'(job_r[J_PIC_SIZE][CTB_LOG2-1:0] != '0);
  assign staged_ctus_h = job_r[J_PIC_SIZE][16+CTB_LOG2+:PIC_DIM_W-CTB_LOG2] +
                         (PIC_DIM_W-CTB_LOG2)'(job_r[J_PIC_SIZE][16+:CTB_LOG2] != '0);
  assign staged_ctus = CTU_COUNT_W'(staged_ctus_w) * CTU_COUNT_W'(staged_ctus_h);

  always_comb begin
    staged_cfg                  = '0;
    staged_cfg.src_luma_base    = job_r[J_SRC_LUMA];
    staged_cfg.src_chroma_base  = job_r[J_SRC_CHROMA];
    staged_cfg.src_stride       = job_r[J_SRC_STRIDE][15:0];
    staged_cfg.pic_w            = job_r[J_PIC_SIZE][PIC_DIM_W-1:0];
    staged_cfg.pic_h            = job_r[J_PIC_SIZE][16+:PIC_DIM_W];
    staged_cfg.fmt_p010         = job_r[J_FORMAT][0];
    staged_cfg.rec_luma_base    = job_r[J_REC_LUMA];
    staged_cfg.rec_chroma_base  = job_r[J_REC_CHROMA];
    staged_cfg.rec_stride       = job_r[J_REC_STRIDE][15:0];
    staged_cfg.rec_en           = job_r[J_REC_STRIDE][31];
    staged_cfg.qp               = job_r[J_QP][QP_W-1:0];
    staged_cfg.qg_depth         = job_r[J_QP][9:8];
    staged_cfg.rc_en            = job_r[J_QP][16];
    staged_cfg.two_pass_ctus    = job_r[J_QP][30:24];
    staged_cfg.first_pass       = staged_cfg.rc_en && staged_cfg.two_pass_ctus != '0 &&
                                  staged_ctus <= CTU_COUNT_W'(staged_cfg.two_pass_ctus);
    staged_cfg.target_bits      = job_r[J_TARGET_BITS];
    staged_cfg.cap_bits         = job_r[J_CAP_BITS];
    staged_cfg.slice_ctus       = job_r[J_SLICE][CTU_ADDR_W-1:0];
    staged_cfg.slice_bytes      = job_r[J_SLICE][31:16];
    staged_cfg.deblock_dis      = job_r[J_LF][0];
    staged_cfg.beta_offset_div2 = job_r[J_LF][7:4];
    staged_cfg.tc_offset_div2   = job_r[J_LF][11:8];
    staged_cfg.sao_luma         = job_r[J_LF][16];
    staged_cfg.sao_chroma       = job_r[J_LF][17];
    staged_cfg.sdh_en           = job_r[J_CODING][0];
    staged_cfg.ts_en            = job_r[J_CODING][1];
    staged_cfg.rough_only       = job_r[J_CODING][2];
    staged_cfg.cb_qp_offset     = job_r[J_CODING][12:8];
    staged_cfg.cr_qp_offset     = job_r[J_CODING][20:16];
    staged_cfg.quant_offset     = job_r[J_CODING][31:23];
    staged_cfg.work_budget      = job_r[J_WORK_BUDGET][15:0];
    staged_cfg.coder_budget     = job_r[J_CODER_BUDGET][15:0];
    staged_cfg.unit_en          = job_r[J_UNIT_EN][NUM_UNITS-1:0];
  end

  // Job checks
  logic [REFUSE_W-1:0] check_nxt;
  logic [ PIC_DIM_W:0] row_bytes;

  assign row_bytes = staged_cfg.fmt_p010 ? {staged_cfg.pic_w, 1'b0} : {1'b0, staged_cfg.pic_w};

  always_comb begin
    check_nxt = '0;
    check_nxt[REFUSE_ALIGN] = (staged_cfg.src_luma_base[3:0] != '0) ||
                              (staged_cfg.src_chroma_base[3:0] != '0) ||
                              (staged_cfg.src_stride[3:0] != '0) ||
                              (staged_cfg.rec_luma_base[3:0] != '0) ||
                              (staged_cfg.rec_chroma_base[3:0] != '0) ||
                              (staged_cfg.rec_stride[3:0] != '0);
    check_nxt[REFUSE_SIZE] = (staged_cfg.pic_w < MIN_DIM) || (staged_cfg.pic_w > MAX_WIDTH) ||
                             (staged_cfg.pic_h < MIN_DIM) || (staged_cfg.pic_h > MAX_HEIGHT) ||
                             staged_cfg.pic_w[0] || staged_cfg.pic_h[0] ||
                             ({1'b0, staged_cfg.src_stride} < 17'(row_bytes)) ||
                             (staged_cfg.rec_en && ({1'b0, staged_cfg.rec_stride} < 17'(row_bytes)));
    check_nxt[REFUSE_FORMAT] = staged_cfg.fmt_p010 && (BIT_DEPTH != 10);
    check_nxt[REFUSE_QP] = (staged_cfg.qp > QP_W'(51)) || (staged_cfg.qg_depth > 2'd2);
    check_nxt[REFUSE_UNIT_EN] = !(&staged_cfg.unit_en);
    check_nxt[REFUSE_RING] = (ring_size_r < AXI_ADDR_W'(32)) || (ring_base_r[3:0] != '0);
    check_nxt[REFUSE_RANGE] = (staged_cfg.beta_offset_div2 < -4'sd6) ||
                              (staged_cfg.beta_offset_div2 > 4'sd6) ||
                              (staged_cfg.tc_offset_div2 < -4'sd6) ||
                              (staged_cfg.tc_offset_div2 > 4'sd6) ||
                              (staged_cfg.cb_qp_offset < -5'sd12) ||
                              (staged_cfg.cb_qp_offset > 5'sd12) ||
                              (staged_cfg.cr_qp_offset < -5'sd12) ||
                              (staged_cfg.cr_qp_offset > 5'sd12);
  end

  // The check leaves reset with the verdict on the reset staging set, which is refused for
  // its picture size and its ring size, because a push can reach it in the first cycle after
  // reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r  <= (REFUSE_W'(1) << REFUSE_SIZE) | (REFUSE_W'(1) << REFUSE_RING);
      refuse_r <= '0;
    end else begin
      check_r <= check_nxt;
      if (wr_push) begin
        refuse_r <= push_reasons;
      end
    end
  end

  // Job queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else if (wr_ctrl_abort) begin
      queue_rd_r    <= queue_wr_r;
      queue_count_r <= '0;
    end else begin
      if (push_ok) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (start_now) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      if (push_ok != start_now) begin
        queue_count_r <= push_ok ? queue_count_r + 1'b1 : queue_count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      queue_r[queue_wr_r] <= staged_cfg;
    end
  end

  // Frame start and end
  assign start_now = !frame_active_r && (queue_count_r != '0) && !result_full &&
                     !aborting_r && !wr_ctrl_abort;
  assign abort_done = aborting_r && !abort_r && i_frame_idle;

  // An aborted frame ends with the abort, after the pulse. A first pass is held back in
  // the cycle CTRL.ABORT is written, because its coded pass would start together with the
  // abort pulse. The job then ends with the abort as an aborted frame.
  always_comb begin
    if (aborting_r) begin
      frame_end = frame_active_r && abort_done;
    end else begin
      frame_end = frame_active_r && i_frame_idle && (age_r == AGE_W'(MIN_FRAME_CYCLES)) &&
                  !(cfg_r.first_pass && wr_ctrl_abort);
    end
  end

  // The first pass of a two-pass frame ends without a result, and the same job
  // starts again at once as the coded pass
  assign pass_end = frame_end && cfg_r.first_pass && !aborting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_start_r  <= 1'b0;
      frame_active_r <= 1'b0;
      abort_r        <= 1'b0;
      aborting_r     <= 1'b0;
      age_r          <= '0;
      tag_r          <= '0;
    end else begin
      frame_start_r <= start_now || pass_end;
      abort_r       <= wr_ctrl_abort;
      if (start_now) begin
        frame_active_r <= 1'b1;
        tag_r          <= tag_r + 1'b1;
      end else if (frame_end && !pass_end) begin
        frame_active_r <= 1'b0;
      end
      if (start_now || pass_end) begin
        age_r <= '0;
      end else if (frame_active_r && age_r != AGE_W'(MIN_FRAME_CYCLES)) begin
        age_r <= age_r + 1'b1;
      end
      if (wr_ctrl_abort) begin
        aborting_r <= 1'b1;
      end else if (abort_done) begin
        aborting_r <= 1'b0;
      end
    end
  end

  // Shadow set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r         <= '0;
      cfg_r.unit_en <= '1;
    end else if (start_now) begin
      cfg_r        <= queue_r[queue_rd_r];
      cfg_r.tag    <= tag_r;
      cfg_r.rec_en <= queue_r[queue_rd_r].rec_en && !queue_r[queue_rd_r].first_pass;
    end else if (pass_end) begin
      cfg_r.first_pass <= 1'b0;
      cfg_r.rec_en     <= rec_en_job_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_now) begin
      rec_en_job_r <= queue_r[queue_rd_r].rec_en;
    end
  end

  // Unit enables of the active frame, all set between frames. They feed the clock
  // gates at the top level, so they come straight from a register.
  logic [NUM_UNITS-1:0] unit_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_en_r <= '1;
    end else if (start_now) begin
      unit_en_r <= queue_r[queue_rd_r].unit_en;
    end else if (frame_end && !pass_end) begin
      unit_en_r <= '1;
    end
  end

  // CTU count, one cycle after the shadow set loads
  logic [PIC_DIM_W-CTB_LOG2-1:0] ctus_w;
  logic [PIC_DIM_W-CTB_LOG2-1:0] ctus_h;

  assign ctus_w = cfg_r.pic_w[PIC_DIM_W-1:CTB_LOG2] + (PIC_DIM_W-CTB_LOG2)'(cfg_r.pic_w[CTB_LOG2-1:0] != '0);
  assign ctus_h = cfg_r.pic_h[PIC_DIM_W-1:CTB_LOG2] + (PIC_DIM_W-CTB_LOG2)'(cfg_r.pic_h[CTB_LOG2-1:0] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_ctus_r <= '0;
    end else if (frame_start_r) begin
      frame_ctus_r <= (CTU_ADDR_W + 1)'(CTU_COUNT_W'(ctus_w) * CTU_COUNT_W'(ctus_h));
    end
  end

  assign o_cfg          = cfg_r;
  assign o_frame_start  = frame_start_r;
  assign o_frame_active = frame_active_r;
  assign o_abort        = abort_r;
  assign o_unit_en      = unit_en_r;

  // Result FIFO
  always_comb begin
    result_in              = '0;
    result_in.tag          = cfg_r.tag;
    result_in.bytes        = i_frame_bytes;
    result_in.qp_sum       = i_qp_sum;
    result_in.ctus         = frame_ctus_r;
    result_in.err_read     = i_err_read;
    result_in.err_write    = i_err_write;
    result_in.aborted      = aborting_r;
    result_in.oversize_seg = i_oversize_seg;
    result_in.abort_offset = i_frame_offset;
  end

  assign result_pop  = wr_pop && !result_empty;
  assign result_head = jr_result_t'(result_head_bits);

  jr_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH(RESULT_W)
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (frame_end && !pass_end),
      .i_data (result_in),
      .o_full (result_full),
      .i_pop  (result_pop),
      .o_data (result_head_bits),
      .o_empty(result_empty),
      .o_count(result_count)
  );

  // Ring free space. The write pointer is taken into a register at our port, and
  // RING_RPTR, RING_SIZE and RING_THRESH are copied beside it, so the free space and the
  // threshold are compared as all four registers stood in one cycle.
  assign ring_diff = {1'b0, ring_rptr_in_r} - {1'b0, ring_wptr_in_r};
  assign ring_free_nxt = ring_diff[AXI_ADDR_W] || (ring_diff == '0) ?
                         ring_size_in_r + ring_diff[AXI_ADDR_W-1:0] :
                         ring_diff[AXI_ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wptr_in_r     <= '0;
      ring_rptr_in_r     <= '0;
      ring_size_in_r     <= '0;
      ring_thresh_in_r   <= '0;
      ring_free_r        <= '0;
      ring_free_thresh_r <= '0;
      ring_free_valid_r  <= 1'b0;
      ring_above_r       <= 1'b0;
      ring_above_valid_r <= 1'b0;
    end else begin
      ring_wptr_in_r     <= i_ring_wptr;
      ring_rptr_in_r     <= ring_rptr_r;
      ring_size_in_r     <= ring_size_r;
      ring_thresh_in_r   <= ring_thresh_r;
      ring_free_r        <= ring_free_nxt;
      ring_free_thresh_r <= ring_thresh_in_r;
      ring_free_valid_r  <= 1'b1;
      ring_above_r       <= ring_free_valid_r && (ring_free_r >= ring_free_thresh_r);
      ring_above_valid_r <= ring_free_valid_r;
    end
  end

  // Interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_FRAME_DONE] = frame_end && !pass_end;
    irq_set[IRQ_QUEUE_SPACE] = start_now || (wr_ctrl_abort && queue_count_r != '0);
    irq_set[IRQ_RING_SPACE] = ring_free_valid_r && ring_above_valid_r && !ring_above_r &&
                              (ring_free_r >= ring_free_thresh_r);
    irq_set[IRQ_ERROR] = frame_end && !pass_end && (i_err_read || i_err_write || i_oversize_seg);
    irq_set[IRQ_ABORT_DONE] = abort_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      if (wr_access && word_r == W_IRQ_STATUS) begin
        irq_status_r <= (irq_status_r & ~(i_pwdata[IRQ_W-1:0] & wr_mask[IRQ_W-1:0])) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
    end
  end

  assign o_irq = live && |(irq_status_r & irq_enable_r);

  assign o_ring_base = ring_base_r;
  assign o_ring_size = ring_size_r;
  assign o_ring_rptr = ring_rptr_r;

  // A new ring geometry restarts the stream writer at offset 0, a cycle after the write
  logic ring_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_set_r <= 1'b0;
    end else begin
      ring_set_r <= wr_ring_geometry && !wr_ring_locked;
    end
  end

  assign o_ring_set = ring_set_r;

  logic unused_ok;
  assign unused_ok = ^{i_pprot, staged_cfg.tag};

`ifndef SYNTHESIS
  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_start |=> !o_frame_start);
  a_start_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_start |-> o_frame_active);
  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_frame_active && !o_frame_start |-> $stable(
      o_cfg
  ));
  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |=> !o_abort);
  a_start_apart_from_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_frame_start && o_abort));
  a_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_no_result_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_end |-> !result_full);
  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(i_psel));
`endif
endmodule
