// Transposition store of a column pass. We keep the queued 4x4 blocks in
// BANKS one-read one-write RAM banks, one block per word, and read up to
// BANKS blocks of one block column per cycle. Entry i sits in bank
// (i + i / BANKS) mod BANKS at address i / BANKS, so the blocks of a column
// of any TU size the lane takes, wherever the TU starts in the ring, land in
// different banks.
module jr_xfm_tstore #(
    parameter  int DEPTH = 128,
    parameter  int WIDTH = 64,
    parameter  int BANKS = 8,
    localparam int AW    = $clog2(DEPTH),
    localparam int LANES = BANKS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_wr_en,
    input logic [   AW-1:0] i_wr_index,
    input logic [WIDTH-1:0] i_wr_data,

    input  logic                        i_rd_en,
    input  logic [LANES-1:0]            i_rd_lanes,
    input  logic [LANES-1:0][   AW-1:0] i_rd_index,
    output logic [LANES-1:0][WIDTH-1:0] o_rd_data
);
  localparam int BANK_W = $clog2(LANES);
  localparam int BANK_DEPTH = DEPTH / LANES;
  localparam int BANK_AW = AW - BANK_W;

  logic [BANK_W-1:0] wr_bank;
  logic [LANES-1:0][BANK_W-1:0] lane_bank;
  logic [LANES-1:0] bank_rd_en;
  logic [LANES-1:0][BANK_AW-1:0] bank_rd_addr;
  logic [LANES-1:0][WIDTH-1:0] bank_rd_data;
  logic [LANES-1:0] lane_bypass;

  logic [LANES-1:0][LANES-1:0] lane_pick_r;
  logic [LANES-1:0] lane_bypass_r;
  logic [WIDTH-1:0] bypass_data_r;

  function automatic logic [BANK_W-1:0] bank_of(input logic [AW-1:0] index);
    return BANK_W'(index[BANK_W-1:0] + index[AW-1:BANK_W]);
  endfunction

  // Bank selection
  always_comb begin
    wr_bank      = bank_of(i_wr_index);
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_bank[lane]   = bank_of(i_rd_index[lane]);
      lane_bypass[lane] = i_wr_en && i_rd_lanes[lane] && i_rd_index[lane] == i_wr_index;
    end
    for (int bank = 0; bank < LANES; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_rd_en && i_rd_lanes[lane] && !lane_bypass[lane] &&
            lane_bank[lane] == BANK_W'(bank)) begin
          bank_rd_en[bank]   = 1'b1;
          bank_rd_addr[bank] = i_rd_index[lane][AW-1:BANK_W];
        end
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    jr_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en && wr_bank == BANK_W'(bank)),
        .i_wr_addr(i_wr_index[AW-1:BANK_W]),
        .i_wr_data(i_wr_data),
        .i_rd_en  (bank_rd_en[bank]),
        .i_rd_addr(bank_rd_addr[bank]),
        .o_rd_data(bank_rd_data[bank])
    );
  end

  // A block read in the cycle it is written comes from the write port,
  // because the RAM returns the old word then
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_bypass_r <= '0;
    end else if (i_rd_en) begin
      lane_bypass_r <= lane_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bank = 0; bank < LANES; bank++) begin
          lane_pick_r[lane][bank] <= !lane_bypass[lane] && lane_bank[lane] == BANK_W'(bank);
        end
      end
    end
    if (i_rd_en && lane_bypass != '0) begin
      bypass_data_r <= i_wr_data;
    end
  end

  // Lane order, as an AND-OR of one-hot picks because this read feeds the
  // forward butterfly in the same cycle
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_rd_data[lane] = lane_bypass_r[lane] ? bypass_data_r : '0;
      for (int bank = 0; bank < LANES; bank++) begin
        o_rd_data[lane] = o_rd_data[lane] | (lane_pick_r[lane][bank] ? bank_rd_data[bank] : '0);
      end
    end
  end

`ifndef SYNTHESIS
  logic [LANES-1:0] claimed;
  logic conflict;

  always_comb begin
    claimed  = '0;
    conflict = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rd_lanes[lane]) begin
        if (claimed[lane_bank[lane]]) begin
          conflict = 1'b1;
        end
        claimed[lane_bank[lane]] = 1'b1;
      end
    end
  end

  a_no_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !conflict);
`endif

endmodule
