// Order and occupancy of jr_fifo against a reference count and one tracked entry
module jr_fifo_props #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int INDEX_W = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,

    // Free choice of the tracked entry, held for the whole trace
    input logic [INDEX_W-1:0] i_track_index,
    input logic [  WIDTH-1:0] i_track_value
);

  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] data;
  logic [COUNT_W-1:0] count;

  jr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_count(count)
  );

  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Reference occupancy and entry numbers
  logic [COUNT_W-1:0] ref_count_r;
  logic [INDEX_W-1:0] in_index_r;
  logic [INDEX_W-1:0] out_index_r;
  logic               push_ok;
  logic               pop_ok;

  assign push_ok = i_push && (ref_count_r != COUNT_W'(DEPTH));
  assign pop_ok  = i_pop && (ref_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
      in_index_r  <= '0;
      out_index_r <= '0;
    end else begin
      if (push_ok) begin
        in_index_r <= in_index_r + 1'b1;
      end
      if (pop_ok) begin
        out_index_r <= out_index_r + 1'b1;
      end
      if (push_ok != pop_ok) begin
        ref_count_r <= push_ok ? ref_count_r + 1'b1 : ref_count_r - 1'b1;
      end
    end
  end

  // Tracked entry
  // Every entry whose number matches the tracked one modulo 2^INDEX_W carries the
  // tracked value. That is enough because no more than DEPTH entries are ever held.
  logic [INDEX_W-1:0] track_index;
  logic [  WIDTH-1:0] track_value;
  logic [INDEX_W-1:0] track_index_r;
  logic [  WIDTH-1:0] track_value_r;

  always_ff @(posedge i_clk) begin
    track_index_r <= i_track_index;
    track_value_r <= i_track_value;
  end

  always_comb begin
    if (!first_r) begin
      assume (i_track_index == track_index_r);
      assume (i_track_value == track_value_r);
    end
  end

  assign track_index = i_track_index;
  assign track_value = i_track_value;

  always_comb begin
    if (i_rst_n && push_ok && in_index_r == track_index) begin
      assume (i_data == track_value);
    end
  end

  // Occupancy and flags
  a_count :
  assert property (@(posedge i_clk) !i_rst_n || count == ref_count_r);
  a_full :
  assert property (@(posedge i_clk) !i_rst_n || full == (ref_count_r == COUNT_W'(DEPTH)));
  a_empty :
  assert property (@(posedge i_clk) !i_rst_n || empty == (ref_count_r == '0));
  a_index_gap :
  assert property (@(posedge i_clk) !i_rst_n || INDEX_W'(in_index_r - out_index_r) == INDEX_W'(ref_count_r));

  // Entries leave in order with their own data
  a_order :
  assert property (@(posedge i_clk) !(i_rst_n && pop_ok && out_index_r == track_index) || data == track_value);
endmodule
