// Small flop FIFO
module jr_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 32,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      if (push != pop) begin
        count_r <= push ? count_r + 1'b1 : count_r - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // The pointer wraps at the last entry. Below a power of two the codes past
  // it are given a value, so the read is defined for every pointer value.
  if (DEPTH == 2 ** PTR_W) begin : g_read
    assign o_data = mem_r[rd_ptr_r];
  end else begin : g_read
    assign o_data = (rd_ptr_r <= LAST_PTR) ? mem_r[rd_ptr_r] : '0;
  end

  assign o_full  = (count_r == FULL_COUNT);
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("jr_fifo: push while full");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("jr_fifo: pop while empty");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);
  if (DEPTH != 2 ** PTR_W) begin : g_range
    a_pointers_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     rd_ptr_r <= LAST_PTR && wr_ptr_r <= LAST_PTR);
  end
`endif
endmodule
