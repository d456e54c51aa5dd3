// Source fetch and the four-slot source store
//
// After frame start we walk the CTUs in raster order. Each CTU takes the next
// free slot, and we issue one read burst per row segment (luma rows, then the
// interleaved chroma rows), split at 4 KB, with up to eight bursts in flight.
// The read data is turned into tiles by jr_fetch_rx, and once a slot is full
// its CTU descriptor is offered to the rough decision, strictly in CTU order.
module jr_fetch
  import jr_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    // AXI4 read address and data
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [ AXI_LEN_W-1:0] o_ar_len,
    input  logic                  i_r_valid,
    output logic                  o_r_ready,
    input  logic [AXI_DATA_W-1:0] i_r_data,
    input  logic [           1:0] i_r_resp,
    input  logic                  i_r_last,

    // CTU descriptors to the rough decision
    output logic         o_desc_valid,
    input  logic         i_desc_ready,
    output jr_ctu_desc_t o_desc,
    input  logic         i_slot_release,

    // Store read ports, one cycle latency
    input  logic                                       i_rmd_rd_en,
    input  logic [      SRC_SLOT_W-1:0]                i_rmd_rd_slot,
    input  logic [      SRC_ADDR_W-1:0]                i_rmd_rd_addr,
    output logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] o_rmd_rd_data,
    input  logic                                       i_s2_rd_en,
    input  logic [      SRC_SLOT_W-1:0]                i_s2_rd_slot,
    input  logic [      SRC_ADDR_W-1:0]                i_s2_rd_addr,
    output logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] o_s2_rd_data,
    input  logic                                       i_lf_rd_en,
    input  logic [      SRC_SLOT_W-1:0]                i_lf_rd_slot,
    input  logic [      SRC_ADDR_W-1:0]                i_lf_rd_addr,
    output logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] o_lf_rd_data,

    output logic o_err_read,
    output logic o_idle
);

  localparam int TILE_W = SRC_TILE_SAMPLES * BIT_DEPTH;
  localparam int MAX_BURSTS = 8;
  localparam int BURST_CNT_W = 4;
  localparam int SLOT_CNT_W = 3;
  localparam int CTUS_W = CTU_COORD_W + 1;
  localparam int DIM_W = 7;
  localparam logic [PIC_DIM_W-1:0] CTB_DIM = PIC_DIM_W'(CTB_SIZE);

  typedef struct packed {
    logic [CTU_COORD_W-1:0] x;
    logic [CTU_COORD_W-1:0] y;
    logic [CTU_ADDR_W-1:0]  addr;
    logic [CTU_ADDR_W-1:0]  slice_addr;
    logic                   first_in_slice;
    logic                   last_in_slice;
    logic                   last_in_frame;
    logic [DIM_W-1:0]       valid_cols;
    logic [DIM_W-1:0]       valid_rows;
    logic [3:0]             beats;
  } slot_info_t;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_GEOM,
    REQ_ADDR,
    REQ_ROWS
  } req_state_e;

  // Frame state
  logic busy_r;
  logic aborting_r;
  logic err_read_r;
  logic [CTUS_W-1:0] ctus_w_r;
  logic [CTUS_W-1:0] ctus_h_r;
  logic abort_finish;
  logic clear;

  // CTU walk
  req_state_e req_state_r;
  logic req_more_r;
  logic [CTU_COORD_W-1:0] req_x_r;
  logic [CTU_COORD_W-1:0] req_y_r;
  logic [CTU_ADDR_W-1:0] req_addr_r;
  logic [AXI_ADDR_W-1:0] luma_row_base_r;
  logic [AXI_ADDR_W-1:0] chroma_row_base_r;
  logic [CTU_ADDR_W-1:0] slice_count_r;
  logic [CTU_ADDR_W-1:0] slice_addr_r;
  logic [DIM_W-1:0] geom_cols_r;
  logic [DIM_W-1:0] geom_rows_r;
  logic [PIC_DIM_W-1:0] cols_left;
  logic [PIC_DIM_W-1:0] rows_left;
  logic last_col_ctu;
  logic last_row_ctu;
  slot_info_t new_info;

  // Slots
  slot_info_t slot_info_r[SRC_SLOTS];
  logic [SRC_SLOT_W-1:0] alloc_slot_r;
  logic [SRC_SLOT_W-1:0] rx_slot_r;
  logic [SRC_SLOT_W-1:0] desc_slot_r;
  logic [SLOT_CNT_W-1:0] used_r;
  logic [SLOT_CNT_W-1:0] rx_count_r;
  logic [SLOT_CNT_W-1:0] full_count_r;
  logic alloc;
  logic rows_done;
  logic ctu_written;
  logic desc_fire;

  // Row requests
  logic [AXI_ADDR_W-1:0] ctu_offset;
  logic [AXI_ADDR_W-1:0] row_addr_r;
  logic [AXI_ADDR_W-1:0] chroma_start_r;
  logic [DIM_W-1:0] row_r;
  logic row_chroma_r;
  logic second_half_r;
  logic [DIM_W-1:0] rows_in_plane;
  logic [8:0] room;
  logic split;
  logic ar_load;
  logic row_issued;
  slot_info_t req_info;
  logic [SRC_SLOT_W-1:0] req_slot_r;

  // AXI read
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_LEN_W-1:0] ar_len_r;
  logic [BURST_CNT_W-1:0] bursts_r;
  logic r_fire;
  logic r_last_fire;
  logic rx_r_ready;

  // Store
  logic wr_en;
  logic [SRC_SLOT_W-1:0] wr_slot;
  logic [SRC_ADDR_W-1:0] wr_addr;
  logic [TILE_W-1:0] wr_data;
  logic [TILE_W-1:0] rmd_rd_data;
  logic [TILE_W-1:0] s2_rd_data;
  logic [TILE_W-1:0] lf_rd_data;

  // Frame and abort
  assign abort_finish = aborting_r && (bursts_r == '0);
  assign clear = i_frame_start || abort_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      aborting_r <= 1'b0;
      err_read_r <= 1'b0;
    end else begin
      if (i_frame_start) begin
        busy_r <= 1'b1;
      end else if (abort_finish ||
                   (busy_r && !req_more_r && req_state_r == REQ_IDLE && used_r == '0 &&
                    bursts_r == '0)) begin
        busy_r <= 1'b0;
      end
      if (i_frame_start) begin
        aborting_r <= 1'b0;
      end else if (i_abort && busy_r) begin
        aborting_r <= 1'b1;
      end else if (abort_finish) begin
        aborting_r <= 1'b0;
      end
      if (i_frame_start) begin
        err_read_r <= 1'b0;
      end else if (r_fire && i_r_resp != AXI_RESP_OKAY) begin
        err_read_r <= 1'b1;
      end
    end
  end

  // CTU counts of the picture
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      ctus_w_r <= CTUS_W'(({1'b0, i_cfg.pic_w} + {1'b0, CTB_DIM} - 1'b1) >> CTB_LOG2);
      ctus_h_r <= CTUS_W'(({1'b0, i_cfg.pic_h} + {1'b0, CTB_DIM} - 1'b1) >> CTB_LOG2);
    end
  end

  // CTU walk and slot allocation
  assign cols_left = i_cfg.pic_w - {req_x_r, 6'd0};
  assign rows_left = i_cfg.pic_h - {req_y_r, 6'd0};
  assign last_col_ctu = ({1'b0, req_x_r} == ctus_w_r - 1'b1);
  assign last_row_ctu = ({1'b0, req_y_r} == ctus_h_r - 1'b1);
  assign alloc = (req_state_r == REQ_ADDR);

  always_comb begin
    new_info = '0;
    new_info.x = req_x_r;
    new_info.y = req_y_r;
    new_info.addr = req_addr_r;
    new_info.first_in_slice = (slice_count_r == '0);
    new_info.slice_addr = (slice_count_r == '0) ? req_addr_r : slice_addr_r;
    new_info.last_in_frame = last_col_ctu && last_row_ctu;
    new_info.last_in_slice  = new_info.last_in_frame ||
                              ((i_cfg.slice_ctus != '0) && (slice_count_r == i_cfg.slice_ctus - 1'b1));
    new_info.valid_cols = geom_cols_r;
    new_info.valid_rows = geom_rows_r;
    new_info.beats          = i_cfg.fmt_p010 ? 4'((geom_cols_r + 7'd7) >> 3) : 4'((geom_cols_r + 7'd15) >> 4);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      req_state_r   <= REQ_IDLE;
      req_more_r    <= i_rst_n && i_frame_start;
      req_x_r       <= '0;
      req_y_r       <= '0;
      req_addr_r    <= '0;
      slice_count_r <= '0;
      slice_addr_r  <= '0;
      alloc_slot_r  <= '0;
    end else begin
      unique case (req_state_r)
        REQ_IDLE: begin
          if (req_more_r && !aborting_r && used_r != SLOT_CNT_W'(SRC_SLOTS)) begin
            req_state_r <= REQ_GEOM;
          end
        end
        REQ_GEOM: req_state_r <= REQ_ADDR;
        REQ_ADDR: begin
          req_state_r   <= REQ_ROWS;
          alloc_slot_r  <= alloc_slot_r + 1'b1;
          req_addr_r    <= req_addr_r + 1'b1;
          slice_addr_r  <= new_info.slice_addr;
          slice_count_r <= new_info.last_in_slice ? '0 : slice_count_r + 1'b1;
          if (last_col_ctu) begin
            req_x_r <= '0;
            req_y_r <= req_y_r + 1'b1;
            if (last_row_ctu) begin
              req_more_r <= 1'b0;
            end
          end else begin
            req_x_r <= req_x_r + 1'b1;
          end
        end
        REQ_ROWS: begin
          if (row_issued && row_chroma_r && (row_r == rows_in_plane - 1'b1)) begin
            req_state_r <= REQ_IDLE;
          end
        end
        default:  req_state_r <= REQ_IDLE;
      endcase
      if (aborting_r && req_state_r != REQ_IDLE && !ar_valid_r) begin
        req_state_r <= REQ_IDLE;
      end
    end
  end

  // Geometry of the next CTU, one cycle before it is allocated
  always_ff @(posedge i_clk) begin
    if (req_state_r == REQ_IDLE) begin
      geom_cols_r <= (cols_left >= CTB_DIM) ? DIM_W'(CTB_SIZE) : DIM_W'(cols_left);
      geom_rows_r <= (rows_left >= CTB_DIM) ? DIM_W'(CTB_SIZE) : DIM_W'(rows_left);
    end
  end

  // Start of each CTU row in both planes
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      luma_row_base_r   <= i_cfg.src_luma_base;
      chroma_row_base_r <= i_cfg.src_chroma_base;
    end else if (alloc && last_col_ctu) begin
      luma_row_base_r   <= luma_row_base_r + {10'd0, i_cfg.src_stride, 6'd0};
      chroma_row_base_r <= chroma_row_base_r + {11'd0, i_cfg.src_stride, 5'd0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      slot_info_r[alloc_slot_r] <= new_info;
    end
  end

  // Row requests
  assign ctu_offset = i_cfg.fmt_p010 ? {19'd0, req_x_r, 7'd0} : {20'd0, req_x_r, 6'd0};
  assign req_info = slot_info_r[req_slot_r];
  assign rows_in_plane = row_chroma_r ? {1'b0, req_info.valid_rows[DIM_W-1:1]} : req_info.valid_rows;
  assign room = 9'd256 - {1'b0, row_addr_r[11:4]};
  assign split = {5'd0, req_info.beats} > room;
  assign ar_load = (req_state_r == REQ_ROWS) && !aborting_r && (!ar_valid_r || i_ar_ready) &&
                   (bursts_r < BURST_CNT_W'(MAX_BURSTS));
  assign row_issued = ar_load && (!split || second_half_r);

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      req_slot_r     <= alloc_slot_r;
      row_addr_r     <= luma_row_base_r + ctu_offset;
      chroma_start_r <= chroma_row_base_r + ctu_offset;
      row_r          <= '0;
      row_chroma_r   <= 1'b0;
      second_half_r  <= 1'b0;
    end else if (ar_load) begin
      if (split && !second_half_r) begin
        second_half_r <= 1'b1;
      end else begin
        second_half_r <= 1'b0;
        if (row_r == rows_in_plane - 1'b1) begin
          row_r        <= '0;
          row_chroma_r <= 1'b1;
          row_addr_r   <= chroma_start_r;
        end else begin
          row_r      <= row_r + 1'b1;
          row_addr_r <= row_addr_r + {16'd0, i_cfg.src_stride};
        end
      end
    end
  end

  // Address channel, one burst per row or two where the row crosses 4 KB
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      if (!split) begin
        ar_addr_r <= row_addr_r;
        ar_len_r  <= AXI_LEN_W'(req_info.beats - 4'd1);
      end else if (!second_half_r) begin
        ar_addr_r <= row_addr_r;
        ar_len_r  <= AXI_LEN_W'(room - 9'd1);
      end else begin
        ar_addr_r <= {row_addr_r[AXI_ADDR_W-1:12] + 1'b1, 12'd0};
        ar_len_r  <= AXI_LEN_W'({5'd0, req_info.beats} - room - 9'd1);
      end
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar_addr = ar_addr_r;
  assign o_ar_len = ar_len_r;

  // Bursts in flight, counted from the address register to the last beat
  assign r_fire = i_r_valid && o_r_ready;
  assign r_last_fire = r_fire && i_r_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bursts_r <= '0;
    end else if (ar_load != r_last_fire) begin
      bursts_r <= ar_load ? bursts_r + 1'b1 : bursts_r - 1'b1;
    end
  end

  // During an abort the read data is taken and dropped
  assign o_r_ready = aborting_r ? 1'b1 : rx_r_ready;

  jr_fetch_rx #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_rx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_ctu_valid  ((rx_count_r != '0) && !aborting_r),
      .i_ctu_slot   (rx_slot_r),
      .i_p010       (i_cfg.fmt_p010),
      .i_valid_cols (slot_info_r[rx_slot_r].valid_cols),
      .i_valid_rows (slot_info_r[rx_slot_r].valid_rows),
      .i_beats      (slot_info_r[rx_slot_r].beats),
      .o_rows_done  (rows_done),
      .i_r_valid    (i_r_valid),
      .o_r_ready    (rx_r_ready),
      .i_r_data     (i_r_data),
      .o_wr_en      (wr_en),
      .o_wr_slot    (wr_slot),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_ctu_written(ctu_written)
  );

  // Slot bookkeeping, all in CTU order
  assign desc_fire = o_desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      rx_slot_r    <= '0;
      desc_slot_r  <= '0;
      used_r       <= '0;
      rx_count_r   <= '0;
      full_count_r <= '0;
    end else begin
      if (rows_done) begin
        rx_slot_r <= rx_slot_r + 1'b1;
      end
      if (desc_fire) begin
        desc_slot_r <= desc_slot_r + 1'b1;
      end
      if (alloc != i_slot_release) begin
        used_r <= alloc ? used_r + 1'b1 : used_r - 1'b1;
      end
      if (alloc != rows_done) begin
        rx_count_r <= alloc ? rx_count_r + 1'b1 : rx_count_r - 1'b1;
      end
      if (ctu_written != desc_fire) begin
        full_count_r <= ctu_written ? full_count_r + 1'b1 : full_count_r - 1'b1;
      end
    end
  end

  // Descriptor of the oldest full slot
  always_comb begin
    o_desc                = '0;
    o_desc.tag            = i_cfg.tag;
    o_desc.addr           = slot_info_r[desc_slot_r].addr;
    o_desc.x              = slot_info_r[desc_slot_r].x;
    o_desc.y              = slot_info_r[desc_slot_r].y;
    o_desc.slice_addr     = slot_info_r[desc_slot_r].slice_addr;
    o_desc.first_in_slice = slot_info_r[desc_slot_r].first_in_slice;
    o_desc.last_in_slice  = slot_info_r[desc_slot_r].last_in_slice;
    o_desc.last_in_frame  = slot_info_r[desc_slot_r].last_in_frame;
    o_desc.pass1          = i_cfg.first_pass;
    o_desc.src_slot       = desc_slot_r;
    o_desc.cand_slot      = slot_info_r[desc_slot_r].addr[0];
    o_desc.recon_slot     = slot_info_r[desc_slot_r].addr[0];
  end

  assign o_desc_valid = (full_count_r != '0) && !aborting_r;

  jr_fetch_store #(
      .BIT_DEPTH(BIT_DEPTH)
  ) u_store (
      .i_clk        (i_clk),
      .i_wr_en      (wr_en && i_rst_n),
      .i_wr_slot    (wr_slot),
      .i_wr_addr    (wr_addr),
      .i_wr_data    (wr_data),
      .i_rmd_rd_en  (i_rmd_rd_en && i_rst_n),
      .i_rmd_rd_slot(i_rmd_rd_slot),
      .i_rmd_rd_addr(i_rmd_rd_addr),
      .o_rmd_rd_data(rmd_rd_data),
      .i_s2_rd_en   (i_s2_rd_en && i_rst_n),
      .i_s2_rd_slot (i_s2_rd_slot),
      .i_s2_rd_addr (i_s2_rd_addr),
      .o_s2_rd_data (s2_rd_data),
      .i_lf_rd_en   (i_lf_rd_en && i_rst_n),
      .i_lf_rd_slot (i_lf_rd_slot),
      .i_lf_rd_addr (i_lf_rd_addr),
      .o_lf_rd_data (lf_rd_data)
  );

  assign o_rmd_rd_data = rmd_rd_data;
  assign o_s2_rd_data  = s2_rd_data;
  assign o_lf_rd_data  = lf_rd_data;

  assign o_err_read    = err_read_r;
  assign o_idle        = !busy_r;

  logic unused_ok;
  assign unused_ok = ^{i_cfg, req_info};

`ifndef SYNTHESIS
  a_pic_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frame_start |-> i_cfg.pic_w <= PIC_DIM_W'(MAX_PIC_WIDTH));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_addr
  ) && $stable(
      o_ar_len
  ));
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid |-> ({1'b0, o_ar_addr[11:0]} + {1'b0, o_ar_len, 4'd0}) < 13'h1000);
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> o_ar_len < 8'd16);
  a_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bursts_r <= BURST_CNT_W'(MAX_BURSTS));
  a_no_unexpected_r :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> bursts_r != '0);
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= SLOT_CNT_W'(SRC_SLOTS));
  a_release_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_release && !aborting_r |-> used_r > rx_count_r + full_count_r);
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready && !i_abort |=> o_desc_valid && $stable(
      o_desc
  ));
`endif
endmodule
