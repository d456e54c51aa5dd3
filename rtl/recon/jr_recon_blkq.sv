// In-order queue of prediction and source blocks waiting for their residual.
// The blocks sit in a RAM, and the two oldest are prefetched into flops so the
// consumer can take one every cycle.
module jr_recon_blkq #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty
);

  localparam logic [ADDR_W:0] FULL = (ADDR_W + 1)'(DEPTH);

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [ADDR_W:0] stored_r;
  logic [ADDR_W:0] total_r;
  logic fetch;
  logic fetched_r;
  logic [WIDTH-1:0] ram_q;
  logic [1:0][WIDTH-1:0] head_r;
  logic [1:0] head_count_r;
  logic pop;

  assign pop   = i_pop && (head_count_r != 2'd0);
  assign fetch = (stored_r != '0) && ((3'(head_count_r) + 3'(fetched_r) - 3'(pop)) < 3'd2);

  jr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (fetch),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      total_r <= '0;
      fetched_r <= 1'b0;
      head_count_r <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      stored_r <= stored_r + (ADDR_W + 1)'(i_push) - (ADDR_W + 1)'(fetch);
      total_r <= total_r + (ADDR_W + 1)'(i_push) - (ADDR_W + 1)'(pop);
      fetched_r <= fetch;
      head_count_r <= head_count_r + 2'(fetched_r) - 2'(pop);
    end
  end

  // Head flops: the oldest block in entry 0
  always_ff @(posedge i_clk) begin
    if (pop) begin
      if (fetched_r && head_count_r == 2'd1) begin
        head_r[0] <= ram_q;
      end else begin
        head_r[0] <= head_r[1];
      end
      if (fetched_r && head_count_r == 2'd2) begin
        head_r[1] <= ram_q;
      end
    end else if (fetched_r) begin
      if (head_count_r == 2'd0) begin
        head_r[0] <= ram_q;
      end else begin
        head_r[1] <= ram_q;
      end
    end
  end

  assign o_valid = (head_count_r != 2'd0);
  assign o_data  = head_r[0];
  assign o_empty = (total_r == '0);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> total_r < FULL);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_count_r <= 2'd2);
`endif

endmodule
