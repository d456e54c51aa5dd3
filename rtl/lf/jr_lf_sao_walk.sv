// SAO statistics walk over the deblocked window
//
// For each component we read the window one block row at a time, its column
// 0 block and then two blocks a cycle, into three rotating row buffers. A
// block row is classified while the row below it is read, one 4x8 group a
// cycle, once the blocks right of the group have arrived. The group goes to
// jr_lf_sao_stat with its ring of neighbours, its source tile and which of
// its samples and neighbours count.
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
  blk_t row_buf_r[3][WIN_LUMA];

  // Classification
  tag_t issue;
  tag_t delay_r[CLASSIFY_DELAY];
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
  // The row after the last only lets the last block row be classified.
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
          if (step_r == last_step) begin
            step_r <= '0;
            row_r  <= row_r + 1'b1;
            rot_r  <= (rot_r == 2'd2) ? 2'd0 : rot_r + 1'b1;
            if (row_r == last_row) begin
              state_r <= WALK_TAIL;
            end
          end
        end
        default: begin
          if (!delay_r[0].valid && !delay_r[1].valid && !delay_r[2].valid && !rd_valid_r) begin
            if (next_exists) begin
              state_r <= WALK_ROWS;
              comp_r  <= next_comp;
              row_r   <= '0;
              step_r  <= '0;
              rot_r   <= '0;
            end else begin
              state_r <= WALK_IDLE;
            end
          end
        end
      endcase
    end
  end

  assign o_done = state_r == WALK_TAIL && !delay_r[0].valid && !delay_r[1].valid &&
      !delay_r[2].valid && !rd_valid_r && !next_exists;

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
    if (state_r == WALK_ROWS && row_r != last_row) begin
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
      rd_valid_r <= state_r == WALK_ROWS && row_r != last_row && !i_abort;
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

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      row_buf_r[rd_rot_r][rd_bx_r] <= blk_t'(i_rd_data[rd_bank_r]);
      if (!rd_single_r) begin
        row_buf_r[rd_rot_r][rd_bx_r+1'b1] <= blk_t'(i_rd_data[!rd_bank_r]);
      end
    end
  end

  // Pair t of a row is classified once pair t + 1 of the row below is in
  always_comb begin
    issue = '0;
    issue.valid = state_r == WALK_ROWS && step_r != '0 && row_r >= 5'd2;
    issue.comp = comp_r;
    issue.row = row_r - 5'd1;
    issue.pair = 3'(step_r - 1'b1);
    issue.rot = rot_r;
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

  // Source tile of the group, read a cycle ahead
  always_comb begin
    tag_t ahead;
    logic [3:0] tile_y;
    ahead = delay_r[CLASSIFY_DELAY-2];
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
        o_dbk[0][c] <= (rot_above <= 2'd2) ? row_buf_r[rot_above][bx][12+int'(col)] : '0;
        for (int r = 0; r < 4; r++) begin
          o_dbk[r+1][c] <= (rot_center <= 2'd2) ? row_buf_r[rot_center][bx][r*4+int'(col)] : '0;
        end
        o_dbk[5][c] <= (rot_below <= 2'd2) ? row_buf_r[rot_below][bx][col] : '0;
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
  a_source_with_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire.valid |-> $past(o_src_rd_en));
`endif
endmodule
