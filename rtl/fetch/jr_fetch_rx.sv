// Fetch read-data side: row buffer, edge replication and tile writer
//
// Read beats arrive in request order, one CTU after the other: 64 luma rows,
// then 32 interleaved chroma rows, with rows below the picture left out. We
// collect four rows in a flop buffer and write them to the slot as 8x4 tiles,
// one per cycle, starting as soon as the fourth row begins to arrive. Rows
// below the picture are copied from the last row read, and columns right of
// the picture take the last column's sample when the tile is built.
module jr_fetch_rx
  import jr_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    localparam int TILE_W = SRC_TILE_SAMPLES * BIT_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Current CTU
    input  logic                  i_ctu_valid,
    input  logic [SRC_SLOT_W-1:0] i_ctu_slot,
    input  logic                  i_p010,
    input  logic [           6:0] i_valid_cols,
    input  logic [           6:0] i_valid_rows,
    input  logic [           3:0] i_beats,
    output logic                  o_rows_done,

    // Read data
    input  logic                  i_r_valid,
    output logic                  o_r_ready,
    input  logic [AXI_DATA_W-1:0] i_r_data,

    // Store write port
    output logic                  o_wr_en,
    output logic [SRC_SLOT_W-1:0] o_wr_slot,
    output logic [SRC_ADDR_W-1:0] o_wr_addr,
    output logic [    TILE_W-1:0] o_wr_data,
    output logic                  o_ctu_written
);

  localparam int LANES = 64;
  localparam int ROWS = 4;
  localparam int TILES = 8;
  localparam int ROW_W = 7;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(95);

  typedef logic [BIT_DEPTH-1:0] sample_t;

  // Row sequence
  logic [ROW_W-1:0] row_r;
  logic [3:0] beat_r;
  logic chroma;
  logic [5:0] plane_row;
  logic [6:0] plane_rows;
  logic row_fetched;
  logic [1:0] group_row;
  logic [1:0] last_group_row;
  logic last_beat;
  logic beat_fire;
  logic copy_fire;
  logic row_end;
  logic block;

  // Tile masks of this beat
  logic [TILES-1:0] touched;
  logic [TILES-1:0] completed;

  // Row buffer
  sample_t buffer[ROWS][LANES];
  logic row_load;

  // Tile writer
  logic tw_active_r;
  logic [2:0] tw_seq_r;
  logic [TILES-1:0] tw_written_r;
  logic [TILES-1:0] row3_done_r;
  logic tw_chroma_r;
  logic [3:0] tw_ty_r;
  logic [SRC_SLOT_W-1:0] tw_slot_r;
  logic [5:0] tw_last_col_r;
  logic tw_partial_r;
  logic tw_start;
  logic [2:0] tw_tile;
  logic tw_fire;
  logic tw_last_group;

  // Write stage
  logic wr_en_r;
  logic [SRC_SLOT_W-1:0] wr_slot_r;
  logic [SRC_ADDR_W-1:0] wr_addr_r;
  logic [TILE_W-1:0] wr_data_r;
  logic wr_last_r;
  logic [TILE_W-1:0] tile_data;
  logic [SRC_ADDR_W-1:0] tile_addr;

  // Position in the CTU
  assign chroma = row_r[6];
  assign plane_row = chroma ? {1'b0, row_r[4:0]} : row_r[5:0];
  assign plane_rows = chroma ? {1'b0, i_valid_rows[6:1]} : i_valid_rows;
  assign row_fetched = {1'b0, plane_row} < plane_rows;
  assign group_row = row_r[1:0];
  assign last_group_row = 2'(plane_rows - 7'd1);
  assign last_beat = (beat_r == i_beats - 4'd1);

  // Tiles a beat writes into, and tiles it completes
  always_comb begin
    touched   = '0;
    completed = '0;
    if (!chroma && !i_p010) begin
      touched[{beat_r[1:0], 1'b0}] = 1'b1;
      touched[{beat_r[1:0], 1'b1}] = 1'b1;
      completed = touched;
    end else if (!chroma) begin
      touched[beat_r[2:0]] = 1'b1;
      completed = touched;
    end else if (!i_p010) begin
      touched[{1'b0, beat_r[1:0]}] = 1'b1;
      touched[{1'b1, beat_r[1:0]}] = 1'b1;
      completed = touched;
    end else begin
      touched[{1'b0, beat_r[2:1]}] = 1'b1;
      touched[{1'b1, beat_r[2:1]}] = 1'b1;
      completed = beat_r[0] ? touched : '0;
    end
    // The last beat of a row also stands for the tiles right of the picture,
    // which are built from its last sample
    if (last_beat) begin
      touched   = '1;
      completed = '1;
    end
  end

  // A new group waits for the tile writer to finish the tiles it would overwrite.
  // Tiles right of the picture read the last column from another tile, so a
  // partial group holds the whole buffer until its last tile is written.
  always_comb begin
    if (!row_fetched) begin
      block = tw_active_r;
    end else if (group_row != 2'd3) begin
      block = tw_active_r && (tw_partial_r || ((touched & ~tw_written_r) != '0));
    end else begin
      block = tw_active_r && (beat_r == '0);
    end
  end

  assign o_r_ready = i_ctu_valid && row_fetched && !block;
  assign beat_fire = i_r_valid && o_r_ready;
  assign copy_fire = i_ctu_valid && !row_fetched && !block;
  assign row_end = (beat_fire && last_beat) || copy_fire;
  assign o_rows_done = row_end && (row_r == LAST_ROW);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      row_r  <= '0;
      beat_r <= '0;
    end else begin
      if (beat_fire) begin
        beat_r <= last_beat ? '0 : beat_r + 4'd1;
      end
      if (row_end) begin
        row_r <= (row_r == LAST_ROW) ? '0 : row_r + ROW_W'(1);
      end
    end
  end

  // Beat to lanes. Chroma lanes 0 to 31 hold Cb, 32 to 63 hold Cr.
  sample_t beat_sample[LANES];
  logic [LANES-1:0] beat_lane;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_sample[lane] = '0;
      beat_lane[lane]   = 1'b0;
      if (!chroma && !i_p010) begin
        beat_lane[lane]   = (lane / 16 == int'(beat_r));
        beat_sample[lane] = sample_t'(i_r_data[8*(lane%16)+:8]);
      end else if (!chroma) begin
        beat_lane[lane]   = (lane / 8 == int'(beat_r));
        beat_sample[lane] = sample_t'(i_r_data[16*(lane%8)+6+:10]);
      end else if (!i_p010) begin
        beat_lane[lane]   = ((lane % 32) / 8 == int'(beat_r));
        beat_sample[lane] = sample_t'(i_r_data[8*(2*(lane%8)+lane/32)+:8]);
      end else begin
        beat_lane[lane]   = ((lane % 32) / 4 == int'(beat_r));
        beat_sample[lane] = sample_t'(i_r_data[16*(2*(lane%4)+lane/32)+6+:10]);
      end
    end
  end

  // A buffer row loads only while its own row arrives, so each row has its own clock gate
  assign row_load = beat_fire || copy_fire;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic    load;
    logic    row_clk;
    sample_t samples_r[LANES];

    assign load = row_load && group_row == 2'(r);

    jr_clk_gate u_cg (
        .i_clk    (i_clk),
        .i_en     (load),
        .i_test_en(1'b0),
        .o_clk    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (load && beat_fire && beat_lane[lane]) begin
          samples_r[lane] <= beat_sample[lane];
        end else if (load && copy_fire) begin
          samples_r[lane] <= buffer[last_group_row][lane];
        end
      end
    end

    assign buffer[r] = samples_r;
  end

  // Tile writer. Chroma walks Cb and Cr alternately, in the order row 3 completes them.
  assign tw_start = (beat_fire && group_row == 2'd3 && beat_r == '0) ||
                    (copy_fire && group_row == 2'd3);
  assign tw_tile = tw_chroma_r ? {tw_seq_r[0], tw_seq_r[2:1]} : tw_seq_r;
  assign tw_fire = tw_active_r && row3_done_r[tw_tile];
  assign tw_last_group = tw_chroma_r && (tw_ty_r == 4'd7);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tw_active_r  <= 1'b0;
      tw_seq_r     <= '0;
      tw_written_r <= '0;
      row3_done_r  <= '0;
    end else begin
      if (tw_start) begin
        tw_active_r  <= 1'b1;
        tw_seq_r     <= '0;
        tw_written_r <= '0;
        row3_done_r  <= copy_fire ? '1 : completed;
      end else begin
        if (beat_fire && group_row == 2'd3) begin
          row3_done_r <= row3_done_r | completed;
        end
        if (tw_fire) begin
          tw_written_r[tw_tile] <= 1'b1;
          tw_seq_r <= tw_seq_r + 3'd1;
          if (tw_seq_r == 3'd7) begin
            tw_active_r <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tw_start) begin
      tw_chroma_r   <= chroma;
      tw_ty_r       <= plane_row[5:2];
      tw_slot_r     <= i_ctu_slot;
      tw_last_col_r <= chroma ? 6'(i_valid_cols[6:1] - 7'd1) : 6'(i_valid_cols - 7'd1);
      tw_partial_r  <= (i_valid_cols != 7'd64);
    end
  end

  // Tile build with right-edge replication
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int i = 0; i < SRC_TILE_W; i++) begin
        logic [5:0] lane;
        logic [5:0] col;
        logic [5:0] edge_lane;
        lane = {tw_tile, 3'(i)};
        col = tw_chroma_r ? {1'b0, lane[4:0]} : lane;
        edge_lane = tw_chroma_r ? {lane[5], tw_last_col_r[4:0]} : tw_last_col_r;
        tile_data[(r*SRC_TILE_W+i)*BIT_DEPTH+:BIT_DEPTH] =
          (col > tw_last_col_r) ? buffer[r][edge_lane] : buffer[r][lane];
      end
    end
    if (!tw_chroma_r) begin
      tile_addr = {1'b0, tw_ty_r, tw_tile};
    end else if (!tw_tile[2]) begin
      tile_addr = SRC_BASE_CB + {3'b0, tw_ty_r[2:0], tw_tile[1:0]};
    end else begin
      tile_addr = SRC_BASE_CR + {3'b0, tw_ty_r[2:0], tw_tile[1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_en_r   <= 1'b0;
      wr_last_r <= 1'b0;
    end else begin
      wr_en_r   <= tw_fire;
      wr_last_r <= tw_fire && tw_last_group && (tw_seq_r == 3'd7);
    end
  end

  logic write_clk;

  jr_clk_gate u_write_cg (
      .i_clk    (i_clk),
      .i_en     (tw_fire),
      .i_test_en(1'b0),
      .o_clk    (write_clk)
  );

  always_ff @(posedge write_clk) begin
    if (tw_fire) begin
      wr_slot_r <= tw_slot_r;
      wr_addr_r <= tile_addr;
      wr_data_r <= tile_data;
    end
  end

  assign o_wr_en       = wr_en_r;
  assign o_wr_slot     = wr_slot_r;
  assign o_wr_addr     = wr_addr_r;
  assign o_wr_data     = wr_data_r;
  assign o_ctu_written = wr_last_r;

`ifndef SYNTHESIS
  a_tw_done_before_row3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) tw_start |-> !tw_active_r);
  a_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_ctu_valid |-> i_beats != '0 && i_beats <= 4'd8);
  a_rows_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_ctu_valid |-> i_valid_rows >= 7'd2 && i_valid_rows <= 7'd64 && i_valid_cols >= 7'd2);
`endif
endmodule
