// Neighbour buffers of the reconstruction: the edges of the current CTU's
// blocks, the committed left column, corner and top line. The top line sits in
// a single-port RAM of one word per CTU column (64 luma, 32 Cb and 32 Cr
// samples); the words above the current CTU and above its right neighbour are
// copied into flops at CTU start, so a TU's references are one edge-store read.
module jr_recon_nb
  import jr_pkg::*;
  import jr_pred_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    parameter int MAX_PIC_WIDTH = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_ctu_start,
    input logic [CTU_COORD_W-1:0] i_ctu_x,
    input logic                   i_commit,

    // Reconstructed blocks of the reconstruction pass
    input logic                       i_wr_en,
    input logic [ 1:0]                i_wr_comp,
    input logic [ 3:0]                i_wr_bx,
    input logic [ 3:0]                i_wr_by,
    input logic [15:0][BIT_DEPTH-1:0] i_wr_blk,

    // Chosen edges of the decision pass, per level
    input logic                       i_sd_wr_en,
    input logic [ 1:0]                i_sd_wr_level,
    input logic [ 3:0]                i_sd_wr_bx,
    input logic [ 3:0]                i_sd_wr_by,
    input logic [15:0][BIT_DEPTH-1:0] i_sd_wr_blk,

    // Reference read, NB_LAT cycles; a same-depth read takes the level's store inside the CTU
    input  logic                               i_rd_en,
    input  logic                               i_rd_sd,
    input  logic [         1:0]                i_rd_level,
    input  logic [         1:0]                i_rd_comp,
    input  logic [         3:0]                i_rd_x4,
    input  logic [         3:0]                i_rd_y4,
    output logic [  REF_SIDE:0][BIT_DEPTH-1:0] o_top,
    output logic [REF_SIDE-1:0][BIT_DEPTH-1:0] o_left,

    output logic o_busy
);

  localparam int LINE_WORDS = MAX_PIC_WIDTH / CTB_SIZE;
  localparam int LINE_ADDR_W = $clog2(LINE_WORDS);
  localparam int LINE_W = EDGE_SAMPLES * BIT_DEPTH;

  localparam int EDGE_INDEX_W = $clog2(EDGE_SAMPLES);
  localparam int LUMA_EDGE = CTB_SIZE;
  localparam int CHROMA_EDGE = CTB_SIZE / 2;
  localparam int CB_BASE = LUMA_EDGE;
  localparam int CR_BASE = LUMA_EDGE + CHROMA_EDGE;

  typedef logic [EDGE_SAMPLES-1:0][BIT_DEPTH-1:0] edge_t;
  typedef logic [LUMA_EDGE-1:0][BIT_DEPTH-1:0] side_t;

  logic [REF_SIDE:0][BIT_DEPTH-1:0] store_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] store_left;
  logic [REF_SIDE:0][BIT_DEPTH-1:0] recon_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0] recon_left;
  logic [SD_LEVELS/2-1:0][REF_SIDE:0][BIT_DEPTH-1:0] pair_top;
  logic [SD_LEVELS/2-1:0][REF_SIDE-1:0][BIT_DEPTH-1:0] pair_left;
  logic rd_sd_r;
  logic rd_pair_r;

  edge_t pending_bottom_r;
  edge_t pending_right_r;
  edge_t left_col_r;
  logic [2:0][BIT_DEPTH-1:0] corner_r;
  edge_t line_cur_r;
  edge_t line_next_r;

  logic [CTU_COORD_W-1:0] ctu_x_r;
  logic load_next_r;
  logic write_pending_r;
  logic [LINE_ADDR_W-1:0] write_addr_r;
  logic line_write;
  logic line_bypass;
  logic bypass_r;
  edge_t line_word;
  logic line_en;
  logic line_we;
  logic [LINE_ADDR_W-1:0] line_addr;
  logic [LINE_W-1:0] line_q;
  logic got_cur_r;
  logic got_next_r;

  logic rd_valid_r;
  logic [1:0] rd_comp_r;
  logic [3:0] rd_x4_r;
  logic [3:0] rd_y4_r;

  // Position of sample k of block b in a packed edge: luma 0 to 63, Cb 64 to 95, Cr 96 to 127
  function automatic logic [EDGE_INDEX_W-1:0] edge_index(
      input logic [1:0] comp, input logic [3:0] block, input logic [1:0] k);
    if (comp == COMP_Y) return {1'b0, block, k};
    return {1'b1, comp == COMP_CR, block[2:0], k};
  endfunction

  // One component of a packed edge, from the origin, with zeros past its end
  function automatic side_t comp_edge(input edge_t packed_edge, input logic [1:0] comp);
    side_t result;
    result = '0;
    for (int i = 0; i < CHROMA_EDGE; i++) begin
      result[i] = (comp == COMP_CR) ? packed_edge[CR_BASE+i] : packed_edge[CB_BASE+i];
    end
    if (comp == COMP_Y) result[LUMA_EDGE-1:0] = packed_edge[LUMA_EDGE-1:0];
    return result;
  endfunction

  // Edges of the blocks inside the CTU
  jr_pred_edge_store #(
      .BIT_DEPTH(BIT_DEPTH),
      .FORWARD  (1'b1)
  ) u_edges (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (i_wr_en),
      .i_wr_level(1'b0),
      .i_wr_comp (i_wr_comp),
      .i_wr_bx   (i_wr_bx),
      .i_wr_by   (i_wr_by),
      .i_wr_blk  (i_wr_blk),
      .i_rd_en   (i_rd_en),
      .i_rd_level(1'b0),
      .i_rd_comp (i_rd_comp),
      .i_rd_bx   (i_rd_x4),
      .i_rd_by   (i_rd_y4),
      .o_top     (recon_top),
      .o_left    (recon_left)
  );

  // Same-depth edges of the decision pass, luma only. Levels 0 and 1 share one
  // store and levels 2 and 3 the other, with the level in the word address. We
  // pair them by lane because each lane writes only its own two levels.
  for (genvar pair = 0; pair < SD_LEVELS / 2; pair++) begin : g_pair
    jr_pred_edge_store #(
        .BIT_DEPTH(BIT_DEPTH),
        .LEVELS   (2)
    ) u_levels (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_en   (i_sd_wr_en && (i_sd_wr_level[1] == 1'(pair))),
        .i_wr_level(i_sd_wr_level[0]),
        .i_wr_comp (COMP_Y),
        .i_wr_bx   (i_sd_wr_bx),
        .i_wr_by   (i_sd_wr_by),
        .i_wr_blk  (i_sd_wr_blk),
        .i_rd_en   (i_rd_en && i_rd_sd && (i_rd_level[1] == 1'(pair))),
        .i_rd_level(i_rd_level[0]),
        .i_rd_comp (COMP_Y),
        .i_rd_bx   (i_rd_x4),
        .i_rd_by   (i_rd_y4),
        .o_top     (pair_top[pair]),
        .o_left    (pair_left[pair])
    );
  end

  always_comb begin
    store_top  = rd_sd_r ? pair_top[rd_pair_r] : recon_top;
    store_left = rd_sd_r ? pair_left[rd_pair_r] : recon_left;
  end

  // Bottom row and right column of the CTU, committed later
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      logic [3:0] last;
      last = (i_wr_comp == COMP_Y) ? 4'd15 : 4'd7;
      if (i_wr_by == last) begin
        for (int c = 0; c < 4; c++) begin
          pending_bottom_r[edge_index(i_wr_comp, i_wr_bx, 2'(c))] <= i_wr_blk[12+c];
        end
      end
      if (i_wr_bx == last) begin
        for (int r = 0; r < 4; r++) begin
          pending_right_r[edge_index(i_wr_comp, i_wr_by, 2'(r))] <= i_wr_blk[r*4+3];
        end
      end
    end
  end

  // Commit: left column and corner for the next CTU
  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      left_col_r  <= pending_right_r;
      corner_r[0] <= line_cur_r[63];
      corner_r[1] <= line_cur_r[95];
      corner_r[2] <= line_cur_r[127];
    end
  end

  // Top-line RAM. The word above a new CTU is read in the cycle of its CTU
  // start and the word above its right neighbour in the next one; the commit
  // write waits behind these reads. A read of the word still waiting to be
  // written takes the pending row instead, which covers pictures one or two
  // CTUs wide.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctu_x_r <= '0;
      load_next_r <= 1'b0;
      write_pending_r <= 1'b0;
      write_addr_r <= '0;
      got_cur_r <= 1'b0;
      got_next_r <= 1'b0;
      bypass_r <= 1'b0;
    end else begin
      if (i_ctu_start) begin
        ctu_x_r <= i_ctu_x;
      end
      load_next_r <= i_ctu_start && (int'(i_ctu_x) + 1 < LINE_WORDS);
      if (i_commit) begin
        write_pending_r <= 1'b1;
        write_addr_r <= LINE_ADDR_W'(ctu_x_r);
      end else if (line_write) begin
        write_pending_r <= 1'b0;
      end
      got_cur_r  <= i_ctu_start;
      got_next_r <= load_next_r;
      bypass_r   <= line_bypass;
    end
  end

  always_comb begin
    line_write = write_pending_r && !i_ctu_start && !load_next_r;
    line_en = i_ctu_start || load_next_r || line_write;
    line_we = line_write;
    if (i_ctu_start) begin
      line_addr = LINE_ADDR_W'(i_ctu_x);
    end else if (load_next_r) begin
      line_addr = LINE_ADDR_W'(ctu_x_r + 1'b1);
    end else begin
      line_addr = write_addr_r;
    end
    line_bypass = (i_ctu_start || load_next_r) &&
        ((i_commit && line_addr == LINE_ADDR_W'(ctu_x_r)) ||
         (write_pending_r && line_addr == write_addr_r));
  end

  jr_ram_sp #(
      .DEPTH(LINE_WORDS),
      .WIDTH(LINE_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_en   (line_en),
      .i_we   (line_we),
      .i_addr (line_addr),
      .i_wdata(pending_bottom_r),
      .o_rdata(line_q)
  );

  assign line_word = bypass_r ? pending_bottom_r : edge_t'(line_q);

  always_ff @(posedge i_clk) begin
    if (got_cur_r) begin
      line_cur_r <= line_word;
    end
    if (got_next_r) begin
      line_next_r <= line_word;
    end
  end

  // A reference read registers its result one cycle after the request, so it counts as busy
  assign o_busy = load_next_r || got_cur_r || got_next_r || write_pending_r || rd_valid_r;

  // Reference read: edge store inside the CTU, committed data outside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_sd_r <= 1'b0;
      rd_pair_r <= 1'b0;
      rd_comp_r <= '0;
      rd_x4_r <= '0;
      rd_y4_r <= '0;
    end else begin
      rd_valid_r <= i_rd_en;
      if (i_rd_en) begin
        rd_sd_r   <= i_rd_sd;
        rd_pair_r <= i_rd_level[1];
        rd_comp_r <= i_rd_comp;
        rd_x4_r   <= i_rd_x4;
        rd_y4_r   <= i_rd_y4;
      end
    end
  end

  // The top line of the CTU and of its right neighbour, and the left column, each
  // laid out from the component's origin. Every read below indexes a full 128-entry
  // array with a 7-bit position, so none can pass the end.
  edge_t top_line;
  edge_t left_line;
  logic [BIT_DEPTH-1:0] corner;

  always_comb begin
    side_t cur;
    side_t next;
    cur = comp_edge(line_cur_r, rd_comp_r);
    next = comp_edge(line_next_r, rd_comp_r);
    top_line = '0;
    if (rd_comp_r == COMP_Y) begin
      top_line[LUMA_EDGE-1:0] = cur[LUMA_EDGE-1:0];
      top_line[2*LUMA_EDGE-1:LUMA_EDGE] = next[LUMA_EDGE-1:0];
    end else begin
      top_line[CHROMA_EDGE-1:0] = cur[CHROMA_EDGE-1:0];
      top_line[2*CHROMA_EDGE-1:CHROMA_EDGE] = next[CHROMA_EDGE-1:0];
    end
    left_line = '0;
    left_line[LUMA_EDGE-1:0] = comp_edge(left_col_r, rd_comp_r);
    case (rd_comp_r)
      COMP_CB: corner = corner_r[1];
      COMP_CR: corner = corner_r[2];
      default: corner = corner_r[0];
    endcase
  end

  always_ff @(posedge i_clk) begin
    logic [EDGE_INDEX_W-1:0] x0;
    logic [EDGE_INDEX_W-1:0] y0;
    x0 = {1'b0, rd_x4_r, 2'b00};
    y0 = {1'b0, rd_y4_r, 2'b00};
    if (rd_valid_r) begin
      if (rd_y4_r != '0) begin
        o_top <= store_top;
        if (rd_x4_r == '0) begin
          o_top[0] <= left_line[y0-EDGE_INDEX_W'(1)];
        end
      end else begin
        o_top[0] <= (rd_x4_r == '0) ? corner : top_line[x0-EDGE_INDEX_W'(1)];
        for (int i = 0; i < REF_SIDE; i++) begin
          o_top[i+1] <= top_line[x0+EDGE_INDEX_W'(i)];
        end
      end
      if (rd_x4_r != '0) begin
        o_left <= store_left;
      end else begin
        for (int j = 0; j < REF_SIDE; j++) begin
          o_left[j] <= left_line[y0+EDGE_INDEX_W'(j)];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_commit_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !i_wr_en);

  a_read_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && (rd_y4_r == '0) |-> !load_next_r && !got_cur_r && !got_next_r);
`endif

endmodule
