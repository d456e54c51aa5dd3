// Single-port RAM wrapper, one cycle read latency
module jr_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);
  logic [WIDTH-1:0] mem [DEPTH];

  // Read data holds its value while the RAM is not selected
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end
endmodule
