// Deblocking, SAO and recon write-back
//
// Each CTU is copied from the recon buffer into a work buffer window that
// also holds the deferred samples of the left CTU (four columns) and of the
// CTU above (four lines, from the line buffer). We filter every vertical edge
// segment of the window, then every horizontal one, write the finished part
// of the window back to memory, keep the bottom block row in the line buffer
// and move the right block column to the left for the next CTU. The window
// trails the CTU by four samples up and to the left, except at picture edges.
// With a slice SAO flag set, jr_lf_sao walks the filtered window and decides
// before the write-back, which then applies SAO.
module jr_lf
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input  logic         i_desc_valid,
    output logic         o_desc_ready,
    input  jr_ctu_desc_t i_desc,

    // Recon CTU buffer
    output logic                                 o_rec_rd_en,
    output logic                                 o_rec_rd_slot,
    output logic [REC_ADDR_W-1:0]                o_rec_rd_addr,
    input  logic [          15:0][BIT_DEPTH-1:0] i_rec_rd_data,
    input  logic [          63:0][     QP_W-1:0] i_qpy_map,
    input  logic [         255:0][          1:0] i_edge_map,
    output logic                                 o_recon_release,

    // Source store, for SAO statistics
    output logic                                       o_src_rd_en,
    output logic [      SRC_SLOT_W-1:0]                o_src_rd_slot,
    output logic [      SRC_ADDR_W-1:0]                o_src_rd_addr,
    input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] i_src_rd_data,
    output logic                                       o_slot_release,

    // SAO parameters to the coder
    output logic    o_sao_valid,
    input  logic    i_sao_ready,
    output jr_sao_t o_sao,

    // Recon writes
    output logic         o_aw_valid,
    input  logic         i_aw_ready,
    output jr_aw_t       o_aw,
    output logic         o_w_valid,
    input  logic         i_w_ready,
    output jr_w_t        o_w,
    input  logic         i_b_valid,
    output logic         o_b_ready,
    input  logic   [1:0] i_b_resp,

    output logic o_err_write,
    output logic o_idle,

    // Observation point: the CTU just finished
    output logic         o_ctu_done,
    output jr_ctu_desc_t o_ctu_desc
);

  localparam int BLK_W = 16 * BIT_DEPTH;
  localparam int LINE_AW = $clog2(MAX_PIC_WIDTH / 2);
  localparam logic [LINE_AW-1:0] LINE_BASE_CB = LINE_AW'(MAX_PIC_WIDTH / 4);
  localparam logic [LINE_AW-1:0] LINE_BASE_CR = LINE_AW'(MAX_PIC_WIDTH / 4 + MAX_PIC_WIDTH / 8);
  localparam int QLINE_IDX_W = $clog2(MAX_PIC_WIDTH / CTB_SIZE);
  localparam int LOAD_RECON = REC_WORDS;
  localparam int LOAD_STEPS = REC_WORDS + WIN_LUMA + 2 * WIN_CHROMA;
  localparam int STORE_STEPS = WIN_LUMA + 2 * WIN_CHROMA;
  localparam int COPY_STEPS = 32;
  localparam int DRAIN_CYCLES = 12;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_FILTER,
    ST_DRAIN,
    ST_STATS,
    ST_WRITE,
    ST_STORE,
    ST_COPY,
    ST_FINISH,
    ST_ABORT
  } state_e;

  typedef logic [15:0][BIT_DEPTH-1:0] blk_t;

  // Frame settings
  logic frame_active_r;
  logic frame_done_r;
  logic abort_r;
  logic p010_r;
  logic rec_en_r;
  logic deblock_dis_r;
  logic signed [3:0] beta_offset_r;
  logic signed [3:0] tc_offset_r;
  logic signed [4:0] cb_qp_offset_r;
  logic signed [4:0] cr_qp_offset_r;
  logic [PIC_DIM_W-1:0] pic_w_r;
  logic [PIC_DIM_W-1:0] pic_h_r;
  logic [PIC_DIM_W-1:0] pic_w8_r;
  logic [PIC_DIM_W-1:0] pic_h8_r;
  logic [AXI_ADDR_W-1:0] luma_base_r;
  logic [AXI_ADDR_W-1:0] chroma_base_r;
  logic [15:0] stride_r;

  // CTU
  state_e state_r;
  state_e state_nxt;
  jr_ctu_desc_t desc_r;
  logic accept;
  logic [PIC_DIM_W-1:0] x0_r;
  logic [PIC_DIM_W-1:0] y0_r;
  logic first_col_r;
  logic first_row_r;
  logic last_col_r;
  logic last_row_r;
  logic [PIC_DIM_W-1:0] rem_w_r;
  logic [PIC_DIM_W-1:0] rem_h_r;
  logic [8:0] step_r;
  logic step_clear;
  logic sao_on;
  logic sao_busy;
  logic sao_walk_done;
  logic [1:0] sao_rd_en;
  logic [1:0][WORK_AW-1:0] sao_rd_addr;
  jr_sao_t [3:0] sao_apply;
  logic [7:0][BIT_DEPTH-1:0] sao_line_rdata;
  logic [7:0][BIT_DEPTH-1:0] sao_line_wdata;


  // Work buffer banks
  logic [1:0] work_rd_en;
  logic [1:0][WORK_AW-1:0] work_rd_addr;
  logic [1:0][BLK_W-1:0] work_rd_data;
  logic [1:0] work_wr_en;
  logic [1:0][WORK_AW-1:0] work_wr_addr;
  logic [1:0][BLK_W-1:0] work_wr_data;

  // Line buffer
  logic line_read;
  logic line_store;
  logic [BLK_W-1:0] line_rdata;

  // Single-block read pipeline (load, write-back, store, copy)
  logic rd_valid_r;
  logic rd_from_line_r;
  logic rd_bank_r;
  logic [1:0] rd_comp_r;
  logic [BLK_IDX_W-1:0] rd_bx_r;
  logic [BLK_IDX_W-1:0] rd_by_r;
  logic [LINE_AW-1:0] rd_line_addr_r;
  logic load_wr_valid_r;
  logic load_wr_bank_r;
  logic [WORK_AW-1:0] load_wr_addr_r;
  blk_t load_wr_data_r;

  logic work_single_rd;
  logic [1:0] single_comp;
  logic [BLK_IDX_W-1:0] single_bx;
  logic [BLK_IDX_W-1:0] single_by;
  logic [WORK_AW:0] single_loc;
  logic [LINE_AW-1:0] single_line_addr;
  logic rd_load_r;
  logic [WORK_AW:0] copy_dest;

  // Filter
  logic seg_last;
  logic seg_enable;
  logic p_bank;
  logic [WORK_AW-1:0] p_addr;
  logic [WORK_AW-1:0] q_addr;
  logic filter_busy;
  logic edge_out_valid;
  logic out_p_bank;
  logic [WORK_AW-1:0] out_p_addr;
  logic [WORK_AW-1:0] out_q_addr;
  blk_t edge_p_blk;
  blk_t edge_q_blk;

  // Write-back sequencing
  logic wb_run;
  logic wb_done;
  logic wb_rows_ready;
  logic wb_rd_en;
  logic [1:0] wb_rd_comp;
  logic [BLK_IDX_W-1:0] wb_rd_bx;
  logic [BLK_IDX_W-1:0] wb_rd_by;
  logic wb_idle;


  // Frame settings, latched at frame start
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      p010_r <= (BIT_DEPTH > 8) && i_cfg.fmt_p010;
      rec_en_r <= i_cfg.rec_en;
      deblock_dis_r <= i_cfg.deblock_dis;
      beta_offset_r <= i_cfg.beta_offset_div2;
      tc_offset_r <= i_cfg.tc_offset_div2;
      cb_qp_offset_r <= i_cfg.cb_qp_offset;
      cr_qp_offset_r <= i_cfg.cr_qp_offset;
      pic_w_r <= i_cfg.pic_w;
      pic_h_r <= i_cfg.pic_h;
      pic_w8_r <= (i_cfg.pic_w + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
      pic_h8_r <= (i_cfg.pic_h + PIC_DIM_W'(7)) & ~PIC_DIM_W'(7);
      luma_base_r <= i_cfg.rec_luma_base;
      chroma_base_r <= i_cfg.rec_chroma_base;
      stride_r <= i_cfg.rec_stride;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r <= 1'b0;
      frame_done_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      if (i_frame_start) begin
        frame_active_r <= 1'b1;
        frame_done_r   <= 1'b0;
      end else if ((frame_done_r || abort_r) && state_r == ST_IDLE && wb_idle && !o_sao_valid) begin
        frame_active_r <= 1'b0;
        frame_done_r   <= 1'b0;
      end else if (state_r == ST_FINISH && desc_r.last_in_frame) begin
        frame_done_r <= 1'b1;
      end
      if (i_abort) begin
        abort_r <= 1'b1;
      end else if (state_r == ST_IDLE && wb_idle) begin
        abort_r <= 1'b0;
      end
    end
  end

  // CTU handshake
  assign o_desc_ready = frame_active_r && !frame_done_r && !abort_r &&
      state_r == ST_IDLE && !o_sao_valid && !sao_busy;
  assign accept = i_desc_valid && o_desc_ready;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r <= i_desc;
      x0_r <= PIC_DIM_W'(i_desc.x) << CTB_LOG2;
      y0_r <= PIC_DIM_W'(i_desc.y) << CTB_LOG2;
      first_col_r <= i_desc.x == '0;
      first_row_r <= i_desc.y == '0;
      last_col_r <= (PIC_DIM_W'(i_desc.x) << CTB_LOG2) + PIC_DIM_W'(CTB_SIZE) >= pic_w8_r;
      last_row_r <= (PIC_DIM_W'(i_desc.y) << CTB_LOG2) + PIC_DIM_W'(CTB_SIZE) >= pic_h8_r;
      rem_w_r <= pic_w8_r - (PIC_DIM_W'(i_desc.x) << CTB_LOG2);
      rem_h_r <= pic_h8_r - (PIC_DIM_W'(i_desc.y) << CTB_LOG2);
    end
  end

  // Main sequence
  always_comb begin
    state_nxt  = state_r;
    step_clear = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (accept) begin
          state_nxt  = ST_LOAD;
          step_clear = 1'b1;
        end
      end
      ST_LOAD: begin
        if (step_r == 9'(LOAD_STEPS - 1)) begin
          state_nxt  = !deblock_dis_r ? ST_FILTER : (sao_on ? ST_STATS : ST_DRAIN);
          step_clear = 1'b1;
        end
      end
      ST_FILTER: begin
        if (seg_last) begin
          state_nxt  = sao_on ? ST_STATS : ST_DRAIN;
          step_clear = 1'b1;
        end
      end
      ST_DRAIN: begin
        if (step_r == 9'(DRAIN_CYCLES - 1)) begin
          state_nxt  = rec_en_r ? ST_WRITE : (last_row_r ? ST_COPY : ST_STORE);
          step_clear = 1'b1;
        end
      end
      // The statistics walk outlasts the edge pipeline's drain
      ST_STATS: begin
        if (step_r != '0 && !sao_busy) begin
          state_nxt  = rec_en_r ? ST_WRITE : (last_row_r ? ST_COPY : ST_STORE);
          step_clear = 1'b1;
        end
      end
      ST_WRITE: begin
        if (wb_done) begin
          state_nxt  = last_row_r ? ST_COPY : ST_STORE;
          step_clear = 1'b1;
        end
      end
      ST_STORE: begin
        if (step_r == 9'(STORE_STEPS)) begin
          state_nxt  = ST_COPY;
          step_clear = 1'b1;
        end
      end
      ST_COPY: begin
        if (last_col_r || step_r == 9'(COPY_STEPS)) begin
          state_nxt  = ST_FINISH;
          step_clear = 1'b1;
        end
      end
      ST_FINISH: begin
        state_nxt = ST_IDLE;
      end
      ST_ABORT: begin
        if (wb_rows_ready && step_r == 9'(DRAIN_CYCLES)) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
    // An abort also waits out the edge pipeline and the load writes still in
    // flight, so that the next frame's load cannot meet them. The pulse itself
    // already counts, because a step taken in that cycle would release a recon
    // slot that stage 2 has just freed.
    if ((i_abort || abort_r) && state_r != ST_IDLE && state_r != ST_ABORT) begin
      state_nxt  = ST_ABORT;
      step_clear = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (step_clear) begin
      step_r <= '0;
    end else if (state_r == ST_LOAD || state_r == ST_DRAIN || state_r == ST_STATS ||
                 state_r == ST_STORE ||
                 state_r == ST_COPY ||
                 (state_r == ST_ABORT && step_r != 9'(DRAIN_CYCLES))) begin
      step_r <= step_r + 9'd1;
    end
  end

  assign o_recon_release = (state_r == ST_DRAIN || state_r == ST_STATS) && (step_r == '0);
  assign o_slot_release = (state_r == ST_DRAIN && step_r == '0) ||
      (state_r == ST_STATS && sao_walk_done);
  assign o_rec_rd_slot = desc_r.recon_slot;

  // Load: recon words, then the line buffer blocks above the CTU
  assign o_rec_rd_en = (state_r == ST_LOAD) && (step_r < 9'(LOAD_RECON));
  assign o_rec_rd_addr = REC_ADDR_W'(step_r);

  assign line_store = state_r == ST_STORE && rd_valid_r;

  jr_lf_line #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_line (
      .i_clk       (i_clk),
      .i_sao_on    (sao_on),
      .i_load      (state_r == ST_LOAD && step_r >= 9'(LOAD_RECON)),
      .i_load_index(step_r - 9'(LOAD_RECON)),
      .i_x0        (x0_r),
      .i_first_col (first_col_r),
      .i_first_row (first_row_r),
      .o_read      (line_read),
      .o_blk       (line_rdata),
      .o_sao       (sao_line_rdata),
      .i_store     (line_store),
      .i_store_addr(rd_line_addr_r),
      .i_store_blk (work_rd_data[rd_bank_r]),
      .i_store_sao (sao_line_wdata)
  );

  // Single-block reads: which block, and where it goes one cycle later
  always_ff @(posedge i_clk) begin
    logic [8:0] index;
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_load_r  <= 1'b0;
    end else begin
      rd_valid_r <= 1'b0;
      rd_load_r  <= 1'b0;
      index = step_r - 9'(LOAD_RECON);
      if (state_r == ST_LOAD && step_r < 9'(LOAD_RECON)) begin
        rd_valid_r <= 1'b1;
        rd_load_r <= 1'b1;
        rd_from_line_r <= 1'b0;
        if (step_r < 9'd256) begin
          rd_comp_r <= COMP_Y;
          rd_bx_r   <= BLK_IDX_W'(step_r[3:0]) + 1'b1;
          rd_by_r   <= BLK_IDX_W'(step_r[7:4]) + 1'b1;
        end else begin
          rd_comp_r <= (step_r < 9'(REC_BASE_CR)) ? COMP_CB : COMP_CR;
          rd_bx_r   <= BLK_IDX_W'(step_r[2:0]) + 1'b1;
          rd_by_r   <= BLK_IDX_W'(step_r[5:3]) + 1'b1;
        end
      end else if (state_r == ST_LOAD && line_read) begin
        rd_valid_r <= 1'b1;
        rd_load_r <= 1'b1;
        rd_from_line_r <= 1'b1;
        rd_by_r <= '0;
        if (index < 9'(WIN_LUMA)) begin
          rd_comp_r <= COMP_Y;
          rd_bx_r   <= BLK_IDX_W'(index);
        end else if (index < 9'(WIN_LUMA + WIN_CHROMA)) begin
          rd_comp_r <= COMP_CB;
          rd_bx_r   <= BLK_IDX_W'(index - 9'(WIN_LUMA));
        end else begin
          rd_comp_r <= COMP_CR;
          rd_bx_r   <= BLK_IDX_W'(index - 9'(WIN_LUMA + WIN_CHROMA));
        end
      end else if (work_single_rd) begin
        rd_valid_r <= 1'b1;
        rd_bank_r <= single_loc[WORK_AW];
        rd_comp_r <= single_comp;
        rd_bx_r <= single_bx;
        rd_by_r <= single_by;
        rd_line_addr_r <= single_line_addr;
      end
    end
  end

  // Load data into the work buffer, one cycle after it arrives
  always_ff @(posedge i_clk) begin
    logic [WORK_AW:0] loc;
    if (!i_rst_n) begin
      load_wr_valid_r <= 1'b0;
    end else begin
      load_wr_valid_r <= rd_load_r;
      if (rd_load_r) begin
        loc = work_loc(rd_comp_r, rd_bx_r, rd_by_r);
        load_wr_bank_r <= loc[WORK_AW];
        load_wr_addr_r <= loc[WORK_AW-1:0];
        load_wr_data_r <= rd_from_line_r ? blk_t'(line_rdata) : i_rec_rd_data;
      end
    end
  end

  // Single-block reads of the later phases

  always_comb begin
    logic [8:0] index;
    work_single_rd = 1'b0;
    single_comp = COMP_Y;
    single_bx = '0;
    single_by = '0;
    single_line_addr = '0;
    index = step_r;
    case (state_r)
      ST_WRITE: begin
        work_single_rd = wb_rd_en;
        single_comp = wb_rd_comp;
        single_bx = wb_rd_bx;
        single_by = wb_rd_by;
      end
      ST_STORE: begin
        if (index < 9'(WIN_LUMA)) begin
          single_bx = BLK_IDX_W'(index);
          single_by = BLK_IDX_W'(WIN_LUMA - 1);
          work_single_rd = !(first_col_r && index == '0) && (last_col_r || index != 9'd16);
          single_line_addr = LINE_AW'(x0_r >> 2) + LINE_AW'(index) - LINE_AW'(1);
        end else if (index < 9'(STORE_STEPS)) begin
          single_comp = (index < 9'(WIN_LUMA + WIN_CHROMA)) ? COMP_CB : COMP_CR;
          single_bx = (index < 9'(WIN_LUMA + WIN_CHROMA)) ? BLK_IDX_W'(index - 9'(WIN_LUMA)) :
              BLK_IDX_W'(index - 9'(WIN_LUMA + WIN_CHROMA));
          single_by = BLK_IDX_W'(WIN_CHROMA - 1);
          work_single_rd = !(first_col_r && single_bx == '0) &&
              (last_col_r || single_bx != BLK_IDX_W'(8));
          single_line_addr = ((single_comp == COMP_CB) ? LINE_BASE_CB : LINE_BASE_CR) +
              LINE_AW'(x0_r >> 3) + LINE_AW'(single_bx) - LINE_AW'(1);
        end
      end
      ST_COPY: begin
        if (!last_col_r && index < 9'(COPY_STEPS)) begin
          work_single_rd = 1'b1;
          if (index < 9'd16) begin
            single_bx = BLK_IDX_W'(WIN_LUMA - 1);
            single_by = BLK_IDX_W'(index) + 1'b1;
          end else begin
            single_comp = (index < 9'd24) ? COMP_CB : COMP_CR;
            single_bx   = BLK_IDX_W'(WIN_CHROMA - 1);
            single_by   = BLK_IDX_W'(index[2:0]) + 1'b1;
          end
        end
      end
      default: ;
    endcase
    single_loc = work_loc(single_comp, single_bx, single_by);
  end

  // Deblocking
  jr_lf_filter #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ten_bit     (p010_r),
      .i_beta_offset (beta_offset_r),
      .i_tc_offset   (tc_offset_r),
      .i_cb_qp_offset(cb_qp_offset_r),
      .i_cr_qp_offset(cr_qp_offset_r),
      .i_accept      (accept),
      .i_accept_x    (QLINE_IDX_W'(i_desc.x)),
      .i_ctu_x       (QLINE_IDX_W'(desc_r.x)),
      .i_restart     (state_r == ST_LOAD),
      .i_run         (state_r == ST_FILTER),
      .i_capture     (o_recon_release),
      .i_first_col   (first_col_r),
      .i_first_row   (first_row_r),
      .i_last_col    (last_col_r),
      .i_rem_w       (rem_w_r),
      .i_rem_h       (rem_h_r),
      .i_qpy_map     (i_qpy_map),
      .i_edge_map    (i_edge_map),
      .o_last        (seg_last),
      .o_busy        (filter_busy),
      .o_rd_en       (seg_enable),
      .o_rd_p_bank   (p_bank),
      .o_rd_p_addr   (p_addr),
      .o_rd_q_addr   (q_addr),
      .i_rd_data     (work_rd_data),
      .o_wr_en       (edge_out_valid),
      .o_wr_p_bank   (out_p_bank),
      .o_wr_p_addr   (out_p_addr),
      .o_wr_q_addr   (out_q_addr),
      .o_wr_p_blk    (edge_p_blk),
      .o_wr_q_blk    (edge_q_blk)
  );

  // Work buffer ports
  always_comb begin
    work_rd_en   = '0;
    work_rd_addr = '0;
    work_wr_en   = '0;
    work_wr_addr = '0;
    work_wr_data = '0;
    if (seg_enable) begin
      work_rd_en = 2'b11;
      work_rd_addr[p_bank] = p_addr;
      work_rd_addr[!p_bank] = q_addr;
    end else if (state_r == ST_STATS) begin
      work_rd_en   = sao_rd_en;
      work_rd_addr = sao_rd_addr;
    end else if (work_single_rd) begin
      work_rd_en[single_loc[WORK_AW]]   = 1'b1;
      work_rd_addr[single_loc[WORK_AW]] = single_loc[WORK_AW-1:0];
    end
    if (edge_out_valid) begin
      work_wr_en = 2'b11;
      work_wr_addr[out_p_bank] = out_p_addr;
      work_wr_addr[!out_p_bank] = out_q_addr;
      work_wr_data[out_p_bank] = edge_p_blk;
      work_wr_data[!out_p_bank] = edge_q_blk;
    end else if (load_wr_valid_r) begin
      work_wr_en[load_wr_bank_r]   = 1'b1;
      work_wr_addr[load_wr_bank_r] = load_wr_addr_r;
      work_wr_data[load_wr_bank_r] = load_wr_data_r;
    end else if (state_r == ST_COPY && rd_valid_r) begin
      work_wr_en[rd_bank_r]   = 1'b1;
      work_wr_addr[rd_bank_r] = copy_dest[WORK_AW-1:0];
      work_wr_data[rd_bank_r] = work_rd_data[rd_bank_r];
    end
  end

  assign copy_dest = work_loc(rd_comp_r, '0, rd_by_r);

  for (genvar bank = 0; bank < 2; bank++) begin : g_work
    jr_ram_1r1w #(
        .DEPTH(WORK_DEPTH),
        .WIDTH(BLK_W)
    ) u_work (
        .i_clk    (i_clk),
        .i_wr_en  (work_wr_en[bank]),
        .i_wr_addr(work_wr_addr[bank]),
        .i_wr_data(work_wr_data[bank]),
        .i_rd_en  (work_rd_en[bank]),
        .i_rd_addr(work_rd_addr[bank]),
        .o_rd_data(work_rd_data[bank])
    );
  end

  // SAO
  jr_lf_sao #(
      .BIT_DEPTH    (BIT_DEPTH),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH)
  ) u_sao (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_frame_start(i_frame_start),
      .i_cfg        (i_cfg),
      .i_accept     (accept),
      .i_desc       (i_desc),
      .i_first_col  (first_col_r),
      .i_first_row  (first_row_r),
      .i_rem_w      (rem_w_r),
      .i_rem_h      (rem_h_r),
      .i_start      (state_r == ST_STATS && step_r == '0),
      .i_qp         (i_qpy_map[0]),
      .o_on         (sao_on),
      .o_walk_done  (sao_walk_done),
      .o_busy       (sao_busy),
      .o_rd_en      (sao_rd_en),
      .o_rd_addr    (sao_rd_addr),
      .i_rd_data    (work_rd_data),
      .o_src_rd_en  (o_src_rd_en),
      .o_src_rd_addr(o_src_rd_addr),
      .i_src_rd_data(i_src_rd_data),
      .o_apply      (sao_apply),
      .o_sao_valid  (o_sao_valid),
      .i_sao_ready  (i_sao_ready),
      .o_sao        (o_sao)
  );


  assign o_src_rd_slot = desc_r.src_slot;

  // Write-back
  assign wb_run = state_r == ST_WRITE;

  jr_lf_out #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_start(i_frame_start),
      .i_p010       (p010_r),
      .i_pic_w      (pic_w_r),
      .i_pic_h      (pic_h_r),
      .i_pic_w8     (pic_w8_r),
      .i_pic_h8     (pic_h8_r),
      .i_luma_base  (luma_base_r),
      .i_chroma_base(chroma_base_r),
      .i_stride     (stride_r),
      .i_x0         (x0_r),
      .i_y0         (y0_r),
      .i_first_col  (first_col_r),
      .i_first_row  (first_row_r),
      .i_last_col   (last_col_r),
      .i_last_row   (last_row_r),
      .i_sao_on     (sao_on),
      .i_ten_bit    (p010_r),
      .i_params     (sao_apply),
      .i_line_valid (rd_load_r && rd_from_line_r && sao_on),
      .i_line_comp  (rd_comp_r),
      .i_line_bx    (rd_bx_r),
      .i_line_data  (sao_line_rdata),
      .i_store_comp (rd_comp_r),
      .i_store_bx   (rd_bx_r),
      .o_store_data (sao_line_wdata),
      .i_setup      (state_r == ST_LOAD && step_r == '0),
      .i_run        (wb_run),
      .i_aborting   (state_r == ST_ABORT),
      .o_done       (wb_done),
      .o_rows_ready (wb_rows_ready),
      .o_rd_en      (wb_rd_en),
      .o_rd_comp    (wb_rd_comp),
      .o_rd_bx      (wb_rd_bx),
      .o_rd_by      (wb_rd_by),
      .i_blk_valid  (rd_valid_r && wb_run),
      .i_blk        (blk_t'(work_rd_data[rd_bank_r])),
      .o_aw_valid   (o_aw_valid),
      .i_aw_ready   (i_aw_ready),
      .o_aw         (o_aw),
      .o_w_valid    (o_w_valid),
      .i_w_ready    (i_w_ready),
      .o_w          (o_w),
      .i_b_valid    (i_b_valid),
      .o_b_ready    (o_b_ready),
      .i_b_resp     (i_b_resp),
      .o_err_write  (o_err_write),
      .o_idle       (wb_idle)
  );

  assign o_idle = state_r == ST_IDLE && wb_idle && !o_sao_valid && !sao_busy && !frame_done_r &&
      !abort_r && !rd_valid_r && !load_wr_valid_r;
  assign o_ctu_done = state_r == ST_FINISH;
  assign o_ctu_desc = desc_r;

`ifndef SYNTHESIS
  a_stats_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sao_rd_en != '0 |-> state_r == ST_STATS && !seg_enable);
  a_desc_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> frame_active_r);
  a_work_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   edge_out_valid |-> !load_wr_valid_r && state_r != ST_COPY);
  a_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_IDLE |-> !edge_out_valid && !load_wr_valid_r && !filter_busy);
  a_work_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(seg_enable && work_single_rd));
  a_line_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_store |-> !o_rec_rd_en);
  a_copy_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_COPY && rd_valid_r |-> copy_dest[WORK_AW] == rd_bank_r);
  a_slot_follows_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_rd_en |-> o_rec_rd_slot == desc_r.recon_slot);
`endif
endmodule
