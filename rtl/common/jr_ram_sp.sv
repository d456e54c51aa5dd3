// Single-port RAM wrapper, one cycle read latency
//
// Simulation uses the behavioural array. With JR_MACROS defined, the array is
// tiled onto the ASAP7 fakeram7 macros: we pick the macro shape that wastes the
// fewest bits, select only the macro row that holds the address, and pick the
// read data of the row that was read last.
module jr_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);
`ifndef JR_MACROS
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
    end
  end

  // Read data holds its value while the RAM is not selected. Below a power of
  // two, an address past the last word reads zero here, where the macros give
  // some other word, so such an access also fails an assertion.
  if (DEPTH == 2 ** ADDR_W) begin : g_read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end
    end
  end else begin : g_read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        o_rdata <= (i_addr <= ADDR_W'(DEPTH - 1)) ? mem[i_addr] : '0;
      end
    end
  end
`else
  // Macro shapes, depth x width
  localparam int NUM_SHAPES = 9;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{256, 64, 256, 128, 256, 2048, 64, 64, 64};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{256, 256, 32, 64, 34, 39, 28, 25, 21};

  function automatic int pick_shape();
    longint best_bits;
    int best;
    best = 0;
    best_bits = -1;
    for (int s = 0; s < NUM_SHAPES; s++) begin
      int macros;
      longint bits;
      macros = ((DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s]) *
               ((WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s]);
      bits = longint'(macros) * longint'(SHAPE_DEPTH[s] * SHAPE_WIDTH[s]);
      if (best_bits < 0 || bits < best_bits) begin
        best_bits = bits;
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

  logic [PAD_ADDR_W-1:0] addr;
  logic [M_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] row_r;
  logic [COLS*M_WIDTH-1:0] wdata;
  logic [COLS*M_WIDTH-1:0] rdata[ROWS];

  assign addr = PAD_ADDR_W'(i_addr);
  assign macro_addr = addr[M_ADDR_W-1:0];
  assign row = (ROWS > 1) ? ROW_W'(addr >> M_ADDR_W) : '0;
  assign wdata = (COLS * M_WIDTH)'(i_wdata);

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_en;
    assign row_en = i_en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (SHAPE == 0) begin : g_m
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_m
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 2) begin : g_m
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 3) begin : g_m
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 4) begin : g_m
        fakeram7_256x34 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 5) begin : g_m
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 6) begin : g_m
        fakeram7_64x28 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else if (SHAPE == 7) begin : g_m
        fakeram7_64x25 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end else begin : g_m
        fakeram7_64x21 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata[c*M_WIDTH+:M_WIDTH]),
            .rd_out (rdata[r][c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

  // The macros hold their output between reads, so only the row index is kept
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      row_r <= row;
    end
  end

  // Only rows that exist are selected, since the row index can reach past them
  always_comb begin
    o_rdata = rdata[0][WIDTH-1:0];
    for (int r = 1; r < ROWS; r++) begin
      if (row_r == ROW_W'(r)) begin
        o_rdata = rdata[r][WIDTH-1:0];
      end
    end
  end
`endif

`ifndef SYNTHESIS
  if (DEPTH != 2 ** ADDR_W) begin : g_range
    a_addr_in_range :
    assert property (@(posedge i_clk) i_en |-> i_addr <= ADDR_W'(DEPTH - 1))
    else $error("jr_ram_sp: address %0d past depth %0d", i_addr, DEPTH);
  end
`endif
endmodule
