// Simulation models of the ASAP7 fakeram7 and fakeregfile macros

// Single-port macro. A read loads rd_out at the clock edge, and rd_out holds between reads,
// as the RAM wrapper expects. An unknown enable or address spoils every word that the access
// may have written and makes a read unknown.
module jr_gate_sp_macro #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int i = 0; i < DEPTH; i++) mem[i] <= 'x;
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          mem[addr_in] <= wd_in;
        end else begin
          mem[addr_in] <= 'x;
        end
      end
      if (we_in !== 1'b1) begin
        if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) rd_out <= mem[addr_in];
        else rd_out <= 'x;
      end
    end
  end
endmodule

// Register file with one read and one write port. A read of the word being written returns
// the old contents, and the write mask selects the bits written.
module jr_gate_rf_macro #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int i = 0; i < DEPTH; i++) mem[i] <= 'x;
      end else begin
        for (int b = 0; b < WIDTH; b++) begin
          if (wen_in === 1'b1 && wmask_in[b] === 1'b1) mem[waddr_in][b] <= wdata_in[b];
          else if (wmask_in[b] !== 1'b0) mem[waddr_in][b] <= 1'bx;
        end
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in === 1'b1 && !$isunknown(raddr_in)) rdata_out <= mem[raddr_in];
      else rdata_out <= 'x;
    end
  end
endmodule

// The shapes that the RAM wrappers instantiate

module fakeram7_256x256 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_array (.*);
endmodule

module fakeram7_64x256 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_array (.*);
endmodule

module fakeram7_256x32 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_array (.*);
endmodule

module fakeram7_128x64 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_array (.*);
endmodule

module fakeram7_256x34 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_array (.*);
endmodule

module fakeram7_2048x39 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_array (.*);
endmodule

module fakeram7_64x28 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_array (.*);
endmodule

module fakeram7_64x25 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_array (.*);
endmodule

module fakeram7_64x21 (
    input  logic clk,
    input  logic ce_in,
    input  logic we_in,
    input  logic [5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);
  jr_gate_sp_macro #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_array (.*);
endmodule

module fakeregfile_128x64 (
    input  logic rclk,
    input  logic wclk,
    input  logic wen_in,
    input  logic ren_in,
    input  logic [6:0] waddr_in,
    input  logic [6:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  jr_gate_rf_macro #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_array (.*);
endmodule

module fakeregfile_64x64 (
    input  logic rclk,
    input  logic wclk,
    input  logic wen_in,
    input  logic ren_in,
    input  logic [5:0] waddr_in,
    input  logic [5:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  jr_gate_rf_macro #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_array (.*);
endmodule

module fakeregfile_32x46 (
    input  logic rclk,
    input  logic wclk,
    input  logic wen_in,
    input  logic ren_in,
    input  logic [4:0] waddr_in,
    input  logic [4:0] raddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);
  jr_gate_rf_macro #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_array (.*);
endmodule
