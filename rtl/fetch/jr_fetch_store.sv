// Four-slot source store with one write port and three read ports
module jr_fetch_store
  import jr_pkg::*;
#(
    parameter int BIT_DEPTH = 10,
    localparam int TILE_W = SRC_TILE_SAMPLES * BIT_DEPTH
) (
    input logic i_clk,

    // Tile writer
    input logic                  i_wr_en,
    input logic [SRC_SLOT_W-1:0] i_wr_slot,
    input logic [SRC_ADDR_W-1:0] i_wr_addr,
    input logic [    TILE_W-1:0] i_wr_data,

    // Readers: rough decision, stage 2, loop filter
    input  logic                  i_rmd_rd_en,
    input  logic [SRC_SLOT_W-1:0] i_rmd_rd_slot,
    input  logic [SRC_ADDR_W-1:0] i_rmd_rd_addr,
    output logic [    TILE_W-1:0] o_rmd_rd_data,
    input  logic                  i_s2_rd_en,
    input  logic [SRC_SLOT_W-1:0] i_s2_rd_slot,
    input  logic [SRC_ADDR_W-1:0] i_s2_rd_addr,
    output logic [    TILE_W-1:0] o_s2_rd_data,
    input  logic                  i_lf_rd_en,
    input  logic [SRC_SLOT_W-1:0] i_lf_rd_slot,
    input  logic [SRC_ADDR_W-1:0] i_lf_rd_addr,
    output logic [    TILE_W-1:0] o_lf_rd_data
);

  logic [SRC_SLOTS-1:0] ram_en;
  logic [SRC_SLOTS-1:0] ram_we;
  logic [SRC_ADDR_W-1:0] ram_addr[SRC_SLOTS];
  logic [TILE_W-1:0] ram_rdata[SRC_SLOTS];
  logic [SRC_SLOT_W-1:0] rmd_slot_r;
  logic [SRC_SLOT_W-1:0] s2_slot_r;
  logic [SRC_SLOT_W-1:0] lf_slot_r;

  // Crossbar: every port owns a different slot, so a plain priority mux is enough
  always_comb begin
    for (int s = 0; s < SRC_SLOTS; s++) begin
      ram_en[s]   = 1'b0;
      ram_we[s]   = 1'b0;
      ram_addr[s] = '0;
      if (i_wr_en && i_wr_slot == SRC_SLOT_W'(s)) begin
        ram_en[s]   = 1'b1;
        ram_we[s]   = 1'b1;
        ram_addr[s] = i_wr_addr;
      end else if (i_rmd_rd_en && i_rmd_rd_slot == SRC_SLOT_W'(s)) begin
        ram_en[s]   = 1'b1;
        ram_addr[s] = i_rmd_rd_addr;
      end else if (i_s2_rd_en && i_s2_rd_slot == SRC_SLOT_W'(s)) begin
        ram_en[s]   = 1'b1;
        ram_addr[s] = i_s2_rd_addr;
      end else if (i_lf_rd_en && i_lf_rd_slot == SRC_SLOT_W'(s)) begin
        ram_en[s]   = 1'b1;
        ram_addr[s] = i_lf_rd_addr;
      end
    end
  end

  for (genvar s = 0; s < SRC_SLOTS; s++) begin : g_slot
    jr_ram_sp #(
        .DEPTH(SRC_WORDS),
        .WIDTH(TILE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[s]),
        .i_we   (ram_we[s]),
        .i_addr (ram_addr[s]),
        .i_wdata(i_wr_data),
        .o_rdata(ram_rdata[s])
    );
  end

  // Read data follows the slot each port last read
  always_ff @(posedge i_clk) begin
    if (i_rmd_rd_en) begin
      rmd_slot_r <= i_rmd_rd_slot;
    end
    if (i_s2_rd_en) begin
      s2_slot_r <= i_s2_rd_slot;
    end
    if (i_lf_rd_en) begin
      lf_slot_r <= i_lf_rd_slot;
    end
  end

  assign o_rmd_rd_data = ram_rdata[rmd_slot_r];
  assign o_s2_rd_data  = ram_rdata[s2_slot_r];
  assign o_lf_rd_data  = ram_rdata[lf_slot_r];

`ifndef SYNTHESIS
  logic [2:0] port_on_slot[SRC_SLOTS];
  always_comb begin
    for (int s = 0; s < SRC_SLOTS; s++) begin
      port_on_slot[s] = 3'(i_wr_en && i_wr_slot == SRC_SLOT_W'(s)) +
                        3'(i_rmd_rd_en && i_rmd_rd_slot == SRC_SLOT_W'(s)) +
                        3'(i_s2_rd_en && i_s2_rd_slot == SRC_SLOT_W'(s)) +
                        3'(i_lf_rd_en && i_lf_rd_slot == SRC_SLOT_W'(s));
    end
  end

  for (genvar s = 0; s < SRC_SLOTS; s++) begin : g_excl
    a_one_port_per_slot :
    assert property (@(posedge i_clk) port_on_slot[s] <= 3'd1)
    else $error("jr_fetch_store: two ports on slot %0d", s);
  end
  a_wr_addr :
  assert property (@(posedge i_clk) i_wr_en |-> i_wr_addr < SRC_ADDR_W'(SRC_WORDS));
`endif
endmodule
