// SAO statistics walk over the deblocked window
//
// For each component we read the window one block row at a time, its column
// 0 block and then two blocks a cycle, into three rotating row buffers of four
// RAM banks each. A block row is classified while the row below it is read,
// one 4x8 group a cycle, and a component's last block row while the next
// component starts. Each group goes to jr_lf_sao_stat with its ring of
// neighbours, its source tile and which of its samples and neighbours count.
module jr_lf_sao_walk
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter  int BIT_DEPTH = 10,
    localparam int BLK_W     = 16 * BIT_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input  logic                 i_start,
    input  logic                 i_luma_on,
    input  logic                 i_chroma_on,
    input  logic                 i_first_col,
    input  logic                 i_first_row,
    input  logic [PIC_DIM_W-1:0] i_rem_w,
    input  logic [PIC_DIM_W-1:0] i_rem_h,
    output logic                 o_done,

    // Work buffer, data one cycle after the read
    output logic [1:0]              o_rd_en,
    output logic [1:0][WORK_AW-1:0] o_rd_addr,
    input  logic [1:0][  BLK_W-1:0] i_rd_data,

    // Source store, data one cycle after the read
    output logic                                       o_src_rd_en,
    output logic [      SRC_ADDR_W-1:0]                o_src_rd_addr,
    input  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] i_src_rd_data,

    // Groups to the statistics
    output logic                           o_valid,
    output logic [1:0]                     o_comp,
    output logic [5:0][9:0][BIT_DEPTH-1:0] o_dbk,
    output logic [3:0][7:0][BIT_DEPTH-1:0] o_src,
    output logic [3:0]                     o_row_in,
    output logic [7:0]                     o_col_in,
    output logic [3:0]                     o_up_ok,
    output logic [3:0]                     o_down_ok,
    output logic [7:0]                     o_left_ok,
    output logic [7:0]                     o_right_ok
);

  localparam int CLASSIFY_DELAY = 3;
  localparam int ROW_BANKS = 4;
  localparam int BANK_DEPTH = (WIN_LUMA + ROW_BANKS - 1) / ROW_BANKS;
  localparam int BANK_AW = $clog2(BANK_DEPTH);

  typedef logic [15:0][BIT_DEPTH-1:0] blk_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] comp;
    logic [4:0] row;
    logic [2:0] pair;
    logic [1:0] rot;
  } tag_t;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_ROWS,
    WALK_TAIL
  } walk_state_e;

  walk_state_e state_r;
  logic [1:0] comp_r;
  logic [4:0] row_r;
  logic [3:0] step_r;
  logic [1:0] rot_r;
  logic [1:0] rot_nxt;
  logic row_end;
  logic comp_end;
  logic [4:0] last_row;
  logic [3:0] last_step;
  logic [1:0] next_comp;
  logic next_exists;
  logic [PIC_DIM_W-1:0] rem_w;
  logic [PIC_DIM_W-1:0] rem_h;

  // Reads in flight
  logic rd_valid_r;
  logic rd_single_r;
  logic rd_bank_r;
  logic [4:0] rd_bx_r;
  logic [1:0] rd_rot_r;

  // Row buffers
  logic [2:0][ROW_BANKS-1:0] bank_wr_en;
  logic [ROW_BANKS-1:0][BANK_AW-1:0] bank_wr_addr;
  logic [ROW_BANKS-1:0][BLK_W-1:0] bank_wr_data;
  logic bank_rd_en;
  logic [ROW_BANKS-1:0][BANK_AW-1:0] bank_rd_addr;
  logic [2:0][ROW_BANKS-1:0][BLK_W-1:0] bank_rd_data;
  logic [2:0][ROW_BANKS-1:0] bypass_r;
  logic [ROW_BANKS-1:0][BLK_W-1:0] bypass_data_r;
  blk_t row_blk[3][ROW_BANKS];

  // Last block row of a component
  logic tail_active_r;
  logic [1:0] tail_comp_r;
  logic [4:0] tail_row_r;
  logic [2:0] tail_pair_r;
  logic [2:0] tail_last_pair_r;
  logic [1:0] tail_rot_r;

  // Classification
  tag_t issue;
  tag_t delay_r[CLASSIFY_DELAY];
  tag_t ahead;
  tag_t fire;

  assign last_row  = (comp_r == COMP_Y) ? 5'(WIN_LUMA) : 5'(WIN_CHROMA);
  assign last_step = (comp_r == COMP_Y) ? 4'd8 : 4'd4;

  // Components in order, skipping those the slice leaves off
  always_comb begin
    next_comp   = 2'd0;
    next_exists = 1'b0;
    if (state_r == WALK_IDLE) begin
      next_comp   = i_luma_on ? COMP_Y : COMP_CB;
      next_exists = i_luma_on || i_chroma_on;
    end else if (comp_r == COMP_Y) begin
      next_comp   = COMP_CB;
      next_exists = i_chroma_on;
    end else if (comp_r == COMP_CB) begin
      next_comp   = COMP_CR;
      next_exists = 1'b1;
    end
  end

  // Row times: step 0 reads column 0, steps 1 and on read pairs of blocks.
  // After a component's last block row the next component starts at once,
  // one rotation on, so its first row lands in the buffer below the last
  // classified row, whose samples are all masked.
  assign row_end  = state_r == WALK_ROWS && step_r == last_step;
  assign comp_end = row_end && row_r == last_row - 5'd1;
  assign rot_nxt  = (rot_r == 2'd2) ? 2'd0 : rot_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_IDLE;
      comp_r  <= '0;
      row_r   <= '0;
      step_r  <= '0;
      rot_r   <= '0;
    end else if (i_abort) begin
      state_r <= WALK_IDLE;
    end else begin
      case (state_r)
        WALK_IDLE: begin
          if (i_start && next_exists) begin
            state_r <= WALK_ROWS;
            comp_r  <= next_comp;
            row_r   <= '0;
            step_r  <= '0;
            rot_r   <= '0;
          end
        end
        WALK_ROWS: begin
          step_r <= step_r + 1'b1;
          if (row_end) begin
            step_r <= '0;
            row_r  <= row_r + 1'b1;
            rot_r  <= rot_nxt;
          end
          if (comp_end) begin
            row_r <= '0;
            if (next_exists) begin
              comp_r <= next_comp;
            end else begin
              state_r <= WALK_TAIL;
            end
          end
        end
        default: begin
          if (!tail_active_r && !delay_r[0].valid && !delay_r[1].valid && !delay_r[2].valid &&
              !rd_valid_r) begin
            state_r <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  assign o_done = state_r == WALK_TAIL && !tail_active_r && !delay_r[0].valid &&
      !delay_r[1].valid && !delay_r[2].valid && !rd_valid_r;

  // The last block row's groups need no new reads, so they go out one a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tail_active_r <= 1'b0;
    end else if (comp_end) begin
      tail_active_r <= 1'b1;
    end else if (tail_pair_r == tail_last_pair_r) begin
      tail_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (comp_end) begin
      tail_comp_r <= comp_r;
      tail_row_r <= row_r;
      tail_pair_r <= '0;
      tail_last_pair_r <= 3'(last_step - 1'b1);
      tail_rot_r <= rot_nxt;
    end else if (tail_active_r) begin
      tail_pair_r <= tail_pair_r + 1'b1;
    end
  end

  // Block reads
  always_comb begin
    logic [WORK_AW:0] first_loc;
    logic [WORK_AW:0] second_loc;
    logic [4:0] first_bx;
    first_bx = (step_r == '0) ? 5'd0 : 5'({step_r - 1'b1, 1'b1});
    first_loc = work_loc(comp_r, first_bx, row_r);
    second_loc = work_loc(comp_r, first_bx + 1'b1, row_r);
    o_rd_en = '0;
    o_rd_addr = '0;
    if (state_r == WALK_ROWS) begin
      o_rd_en[first_loc[WORK_AW]]   = 1'b1;
      o_rd_addr[first_loc[WORK_AW]] = first_loc[WORK_AW-1:0];
      if (step_r != '0) begin
        o_rd_en[second_loc[WORK_AW]]   = 1'b1;
        o_rd_addr[second_loc[WORK_AW]] = second_loc[WORK_AW-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= state_r == WALK_ROWS && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [WORK_AW:0] first_loc;
    first_loc = work_loc(comp_r, (step_r == '0) ? 5'd0 : 5'({step_r - 1'b1, 1'b1}), row_r);
    if (state_r == WALK_ROWS) begin
      rd_single_r <= step_r == '0;
      rd_bank_r <= first_loc[WORK_AW];
      rd_bx_r <= (step_r == '0) ? 5'd0 : 5'({step_r - 1'b1, 1'b1});
      rd_rot_r <= rot_r;
    end
  end

  // Row buffer writes, block bx to bank bx % 4 at word bx / 4
  always_comb begin
    logic [4:0] second_bx;
    second_bx = rd_bx_r + 1'b1;
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    for (int b = 0; b < ROW_BANKS; b++) begin
      if (rd_bx_r[1:0] == 2'(b)) begin
        bank_wr_en[rd_rot_r][b] = rd_valid_r;
        bank_wr_addr[b] = BANK_AW'(rd_bx_r >> 2);
        bank_wr_data[b] = i_rd_data[rd_bank_r];
      end else if (second_bx[1:0] == 2'(b)) begin
        bank_wr_en[rd_rot_r][b] = rd_valid_r && !rd_single_r;
        bank_wr_addr[b] = BANK_AW'(second_bx >> 2);
        bank_wr_data[b] = i_rd_data[!rd_bank_r];
      end
    end
  end

  for (genvar r = 0; r < 3; r++) begin : g_rot
    for (genvar b = 0; b < ROW_BANKS; b++) begin : g_bank
      jr_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(BLK_W)
      ) u_row (
          .i_clk    (i_clk),
          .i_wr_en  (bank_wr_en[r][b]),
          .i_wr_addr(bank_wr_addr[b]),
          .i_wr_data(bank_wr_data[b]),
          .i_rd_en  (bank_rd_en),
          .i_rd_addr(bank_rd_addr[b]),
          .o_rd_data(bank_rd_data[r][b])
      );
    end
  end

  // Pair t of a row is classified once pair t + 1 of the row below is in
  always_comb begin
    issue = '0;
    if (tail_active_r) begin
      issue.valid = 1'b1;
      issue.comp = tail_comp_r;
      issue.row = tail_row_r;
      issue.pair = tail_pair_r;
      issue.rot = tail_rot_r;
    end else begin
      issue.valid = state_r == WALK_ROWS && step_r != '0 && row_r >= 5'd2;
      issue.comp = comp_r;
      issue.row = row_r - 5'd1;
      issue.pair = 3'(step_r - 1'b1);
      issue.rot = rot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int i = 0; i < CLASSIFY_DELAY; i++) delay_r[i] <= '0;
    end else begin
      delay_r[0] <= issue;
      for (int i = 1; i < CLASSIFY_DELAY; i++) delay_r[i] <= delay_r[i-1];
    end
  end

  assign fire = delay_r[CLASSIFY_DELAY-1];

  // Row buffer reads, a cycle ahead. Group pair t spans blocks 2t to 2t + 3,
  // one in each bank.
  assign ahead = delay_r[CLASSIFY_DELAY-2];

  always_comb begin
    logic [4:0] first_bx;
    first_bx = {1'b0, ahead.pair, 1'b0};
    bank_rd_en = ahead.valid;
    for (int b = 0; b < ROW_BANKS; b++) begin
      logic [1:0] offset;
      logic [4:0] bx;
      offset = 2'(b) - first_bx[1:0];
      bx = first_bx + 5'(offset);
      bank_rd_addr[b] = BANK_AW'(bx >> 2);
    end
  end

  // A block written in the cycle of the read is not in the RAM's read data
  // yet, but the group needs it (the row below's right block). We keep that
  // cycle's writes aside and use them in place of the stale words.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < ROW_BANKS; b++) begin
        bypass_r[r][b] <= bank_wr_en[r][b] && bank_rd_en && bank_wr_addr[b] == bank_rd_addr[b];
      end
    end
    bypass_data_r <= bank_wr_data;
  end

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      for (int b = 0; b < ROW_BANKS; b++) begin
        row_blk[r][b] = blk_t'(bypass_r[r][b] ? bypass_data_r[b] : bank_rd_data[r][b]);
      end
    end
  end

  // Source tile of the group, read a cycle ahead
  always_comb begin
    logic [3:0] tile_y;
    tile_y = 4'(ahead.row - 5'd1);
    o_src_rd_en = ahead.valid;
    case (ahead.comp)
      COMP_CB: o_src_rd_addr = SRC_BASE_CB + SRC_ADDR_W'({tile_y[2:0], ahead.pair[1:0]});
      COMP_CR: o_src_rd_addr = SRC_BASE_CR + SRC_ADDR_W'({tile_y[2:0], ahead.pair[1:0]});
      default: o_src_rd_addr = SRC_ADDR_W'({tile_y, ahead.pair});
    endcase
  end

  // Group with its neighbours. The row below lives in the buffer being
  // filled, the row above in the one after it in rotation.
  always_comb begin
    rem_w = (fire.comp == COMP_Y) ? i_rem_w : i_rem_w >> 1;
    rem_h = (fire.comp == COMP_Y) ? i_rem_h : i_rem_h >> 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= fire.valid && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] rot_below;
    logic [1:0] rot_center;
    logic [1:0] rot_above;
    logic [PIC_DIM_W-1:0] size;
    logic [PIC_DIM_W-1:0] width;
    logic [PIC_DIM_W-1:0] height;
    logic [PIC_DIM_W-1:0] group_y;
    logic [PIC_DIM_W-1:0] group_x;
    if (fire.valid) begin
      rot_below  = fire.rot;
      rot_center = (fire.rot == 2'd0) ? 2'd2 : fire.rot - 2'd1;
      rot_above  = (rot_center == 2'd0) ? 2'd2 : rot_center - 2'd1;
      o_comp <= fire.comp;
      o_src  <= i_src_rd_data;
      for (int c = 0; c < 10; c++) begin
        logic [4:0] bx;
        logic [1:0] col;
        bx  = 5'((8 * int'(fire.pair) + c + 3) / 4);
        col = 2'((c + 3) % 4);
        // Past the window's last block, which only masked samples read
        if (bx > 5'(WIN_LUMA - 1)) bx = 5'(WIN_LUMA - 1);
        o_dbk[0][c] <= (rot_above <= 2'd2) ? row_blk[rot_above][bx[1:0]][12+int'(col)] : '0;
        for (int r = 0; r < 4; r++) begin
          o_dbk[r+1][c] <= (rot_center <= 2'd2) ? row_blk[rot_center][bx[1:0]][r*4+int'(col)] : '0;
        end
        o_dbk[5][c] <= (rot_below <= 2'd2) ? row_blk[rot_below][bx[1:0]][col] : '0;
      end

      size = (fire.comp == COMP_Y) ? PIC_DIM_W'(CTB_SIZE) : PIC_DIM_W'(CTB_SIZE / 2);
      width = (rem_w < size) ? rem_w : size;
      height = (rem_h < size) ? rem_h : size;
      group_y = PIC_DIM_W'({fire.row - 5'd1, 2'b00});
      group_x = PIC_DIM_W'({fire.pair, 3'b000});
      for (int r = 0; r < 4; r++) begin
        o_row_in[r]  <= group_y + PIC_DIM_W'(r) < height;
        o_up_ok[r]   <= group_y + PIC_DIM_W'(r) != '0 || !i_first_row;
        o_down_ok[r] <= group_y + PIC_DIM_W'(r + 1) < height;
      end
      for (int c = 0; c < 8; c++) begin
        o_col_in[c]   <= group_x + PIC_DIM_W'(c) < width;
        o_left_ok[c]  <= group_x + PIC_DIM_W'(c) != '0 || !i_first_col;
        o_right_ok[c] <= group_x + PIC_DIM_W'(c + 1) < width;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WALK_IDLE);
  a_reads_in_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en != '0 |-> state_r == WALK_ROWS);
  a_tail_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tail_active_r |-> !(state_r == WALK_ROWS && step_r != '0 && row_r >= 5'd2));
  a_source_with_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire.valid |-> $past(o_src_rd_en));
`endif
endmodule
