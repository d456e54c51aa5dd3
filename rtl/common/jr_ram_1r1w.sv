// One-read one-write RAM wrapper, one cycle read latency
//
// Simulation uses the behavioural array. With JR_MACROS defined, the array is
// tiled onto the ASAP7 fakeregfile macros (write mask tied to all ones), with
// only the macro row that holds each address enabled. We take the shape with
// the fewest macros among those within a tenth of the least macro area.
module jr_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);
`ifndef JR_MACROS
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  // A read of the address being written returns the old contents. Below a
  // power of two, an address past the last word reads zero here, where the
  // macros give some other word, so such an access also fails an assertion.
  if (DEPTH == 2 ** ADDR_W) begin : g_read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem[i_rd_addr];
      end
    end
  end else begin : g_read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= (i_rd_addr <= ADDR_W'(DEPTH - 1)) ? mem[i_rd_addr] : '0;
      end
    end
  end
`else
  // Macro shapes, depth x width, and library area in units of 0.001 um2. We
  // leave out the 128x64 register file, whose lowest pin lies on the macro's
  // bottom edge, and keep to the two shapes whose pins all sit inside it.
  localparam int NUM_SHAPES = 2;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{64, 32};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{64, 46};
  localparam int SHAPE_AREA[NUM_SHAPES] = '{229324, 82413};

  function automatic int shape_macros(int s);
    return ((DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s]) *
           ((WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s]);
  endfunction

  // Each macro has its own pins to route and its own halo, so a shape that
  // takes far fewer macros wins over a slightly smaller area
  function automatic int pick_shape();
    longint least_area;
    int best;
    least_area = -1;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      longint area;
      area = longint'(shape_macros(s)) * longint'(SHAPE_AREA[s]);
      if (least_area < 0 || area < least_area) begin
        least_area = area;
      end
    end
    best = -1;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      longint area;
      area = longint'(shape_macros(s)) * longint'(SHAPE_AREA[s]);
      if (area * 10 <= least_area * 11 && (best < 0 || shape_macros(s) < shape_macros(best))) begin
        best = s;
      end
    end
    return best;
  endfunction

  localparam int SHAPE = pick_shape();
  localparam int M_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int M_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int M_ADDR_W = $clog2(M_DEPTH);
  localparam int ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_ADDR_W = (ADDR_W > M_ADDR_W) ? ADDR_W : M_ADDR_W;

  logic [PAD_ADDR_W-1:0] wr_addr;
  logic [PAD_ADDR_W-1:0] rd_addr;
  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] rd_row_r;
  logic [COLS*M_WIDTH-1:0] wdata;
  logic [COLS*M_WIDTH-1:0] rdata[ROWS];

  assign wr_addr = PAD_ADDR_W'(i_wr_addr);
  assign rd_addr = PAD_ADDR_W'(i_rd_addr);
  assign wr_row  = (ROWS > 1) ? ROW_W'(wr_addr >> M_ADDR_W) : '0;
  assign rd_row  = (ROWS > 1) ? ROW_W'(rd_addr >> M_ADDR_W) : '0;
  assign wdata   = (COLS * M_WIDTH)'(i_wr_data);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_wen;
    logic row_ren;
    assign row_wen = i_wr_en && (wr_row == ROW_W'(r));
    assign row_ren = i_rd_en && (rd_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (SHAPE == 0) begin : g_m
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .wen_in   (row_wen),
            .ren_in   (row_ren),
            .waddr_in (wr_addr[M_ADDR_W-1:0]),
            .raddr_in (rd_addr[M_ADDR_W-1:0]),
            .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
            .wmask_in ({M_WIDTH{1'b1}}),
            .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else begin : g_m
        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .wen_in   (row_wen),
            .ren_in   (row_ren),
            .waddr_in (wr_addr[M_ADDR_W-1:0]),
            .raddr_in (rd_addr[M_ADDR_W-1:0]),
            .wdata_in (wdata[c*M_WIDTH+:M_WIDTH]),
            .wmask_in ({M_WIDTH{1'b1}}),
            .rdata_out(rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_row_r <= rd_row;
    end
  end

  // Only rows that exist are selected, since the row index can reach past them
  always_comb begin
    o_rd_data = rdata[0][WIDTH-1:0];
    for (int r = 1; r < ROWS; r++) begin
      if (rd_row_r == ROW_W'(r)) begin
        o_rd_data = rdata[r][WIDTH-1:0];
      end
    end
  end
`endif

`ifndef SYNTHESIS
  if (DEPTH != 2 ** ADDR_W) begin : g_range
    a_wr_addr_in_range :
    assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr <= ADDR_W'(DEPTH - 1))
    else $error("jr_ram_1r1w: write address %0d past depth %0d", i_wr_addr, DEPTH);
    a_rd_addr_in_range :
    assert property (@(posedge i_clk) i_rd_en |-> i_rd_addr <= ADDR_W'(DEPTH - 1))
    else $error("jr_ram_1r1w: read address %0d past depth %0d", i_rd_addr, DEPTH);
  end
`endif
endmodule
