// Bypass string of one CG: its sign bins, then its coeff_abs_level_remaining codes
//
// We binarize one escape code a cycle from the cycle after the CG is taken, into a
// 128-bin ring, and hand the string out four bins a cycle across code boundaries.
// Which levels escape and from which base follows from the CG's own levels, so the
// codes run ahead of the greater-1 and greater-2 bins. A CG codes more regular bins
// than escape codes, so the whole string is in the ring by its first chunk unless the
// ring is full, and then it holds more than a code's length, enough to outlast the
// short codes that can follow. The first chunk rides with the CG's last regular bin.
module jr_cabac_cg_bypass
  import jr_pkg::*;
  import jr_cabac_pkg::*;
  import jr_cabac_bin_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CG taken, with its levels as they are registered
    input logic                    i_load,
    input logic [15:0][COEF_W-1:0] i_load_abs,
    input logic [15:0]             i_load_sig,
    input logic [15:0][COEF_W-1:0] i_abs,

    // Sign bins of the registered CG, left aligned
    input logic [BS_W-1:0] i_sign_bits,
    input logic [     4:0] i_sign_len,

    // Chunk of the string, and whether it goes out this cycle
    input  logic                    i_take,
    output logic [BYPASS_CNT_W-1:0] o_count,
    output logic [  BYPASS_MAX-1:0] o_bits,
    output logic                    o_last
);

  localparam int RING_BINS = 128;
  localparam int RING_IDX_W = 7;
  localparam int PTR_W = 8;
  localparam int RICE_MAX = 4;

  logic [RING_BINS-1:0] ring_r;
  logic [PTR_W-1:0] wr_r;
  logic [PTR_W-1:0] rd_r;
  logic fresh_r;
  logic [15:0] todo_r;
  logic [15:0][1:0] base_r;
  logic [2:0] rice_r;

  // Escape positions and base levels of the CG being taken: greater-1 flags go to the
  // first eight coefficients and a greater-2 flag to the first of them above 1
  logic [15:0] load_todo;
  logic [15:0][1:0] load_base;

  always_comb begin
    logic [4:0] rank;
    logic found;
    rank = '0;
    found = 1'b0;
    load_todo = '0;
    load_base = '0;
    for (int n = 15; n >= 0; n--) begin
      if (i_load_sig[n]) begin
        if (rank < 5'd8) begin
          if (!found && i_load_abs[n] > COEF_W'(1)) begin
            load_base[n] = 2'd3;
            found = 1'b1;
          end else begin
            load_base[n] = 2'd2;
          end
        end else begin
          load_base[n] = 2'd1;
        end
        load_todo[n] = i_load_abs[n] >= COEF_W'(load_base[n]);
        rank = rank + 1'b1;
      end
    end
  end

  // coeff_abs_level_remaining of the highest pending position, left aligned
  logic [3:0] code_pos;
  logic [15:0] code_value;
  logic [15:0] rice_mask;
  logic [3:0] code_unary;
  logic [16:0] code_shifted;
  logic [4:0] code_order;
  logic [16:0] order_mask;
  logic [BS_W-1:0] code_bits;
  logic [BS_LEN_W-1:0] code_len;
  logic [15:0] todo_left;

  always_comb begin
    code_pos = top16(todo_r);
    code_value = i_abs[code_pos] - 16'(base_r[code_pos]);
    rice_mask = (16'd1 << rice_r) - 16'd1;
    code_unary = 4'(code_value >> rice_r);
    code_shifted = 17'(code_value) - (17'd3 << rice_r) + (17'd1 << rice_r);
    code_order = '0;
    for (int b = 0; b < 17; b++) begin
      if (code_shifted[b]) code_order = 5'(b);
    end
    order_mask = (17'd1 << code_order) - 17'd1;
    if (code_value < (16'd3 << rice_r)) begin
      code_bits = ((BS_W'(1) << (code_unary + 1'b1)) - BS_W'(2)) << rice_r;
      code_bits = code_bits | BS_W'(code_value & rice_mask);
      code_len  = BS_LEN_W'(code_unary) + 1'b1 + BS_LEN_W'(rice_r);
    end else begin
      code_bits = (BS_W'(1) << (5'd4 + code_order - 5'(rice_r))) - BS_W'(2);
      code_bits = (code_bits << code_order) | BS_W'(code_shifted & order_mask);
      code_len  = BS_LEN_W'(5'd4 + code_order - 5'(rice_r)) + BS_LEN_W'(code_order);
    end
    code_bits = code_bits << (BS_W - int'(code_len));
    todo_left = todo_r;
    todo_left[code_pos] = 1'b0;
  end

  // A code is written whole into a 40-bin window, so it waits while that window
  // could reach bins not yet handed out
  logic [PTR_W-1:0] fill;
  logic [PTR_W-1:0] write_at;
  logic write_code;
  logic done;

  assign fill = wr_r - rd_r;
  assign write_at = fresh_r ? PTR_W'(i_sign_len) : wr_r;
  assign write_code = todo_r != '0 && (fresh_r || fill <= PTR_W'(RING_BINS - BS_W));
  assign done = todo_r == '0 && !fresh_r;

  // Windows in string order, bin 0 first, turned to their place in the ring
  logic [RING_BINS-1:0] code_window;
  logic [RING_BINS-1:0] code_placed;
  logic [RING_BINS-1:0] window_placed;
  logic [RING_BINS-1:0] ring_nxt;

  always_comb begin
    logic [RING_BINS-1:0] window;
    code_window = '0;
    window = '0;
    for (int j = 0; j < BS_W; j++) begin
      code_window[j] = code_bits[BS_W-1-j];
      window[j] = 1'b1;
    end
    code_placed = (code_window << write_at[RING_IDX_W-1:0]) |
        (code_window >> (RING_BINS - int'(write_at[RING_IDX_W-1:0])));
    window_placed = (window << write_at[RING_IDX_W-1:0]) |
        (window >> (RING_BINS - int'(write_at[RING_IDX_W-1:0])));

    ring_nxt = ring_r;
    if (fresh_r) begin
      for (int j = 0; j < 16; j++) ring_nxt[j] = i_sign_bits[BS_W-1-j];
    end
    if (write_code) ring_nxt = (ring_nxt & ~window_placed) | (code_placed & window_placed);
  end

  // Chunks start at multiples of four. The first cycle of a CG can only carry a
  // string of signs alone, which is then still outside the ring.
  logic [BYPASS_MAX-1:0] group;

  always_comb begin
    for (int j = 0; j < BYPASS_MAX; j++) begin
      group[BYPASS_MAX-1-j] = ring_r[{rd_r[RING_IDX_W-1:2], 2'(j)}];
    end
    if (fresh_r) begin
      o_count = chunk_count(BS_LEN_W'(i_sign_len));
      o_bits  = chunk_bits(i_sign_bits[BS_W-1-:BYPASS_MAX], o_count);
      o_last  = 1'b1;
    end else begin
      o_count = (done && fill < PTR_W'(BYPASS_MAX)) ? BYPASS_CNT_W'(fill) :
          BYPASS_CNT_W'(BYPASS_MAX);
      o_bits = chunk_bits(group, o_count);
      o_last = done && fill <= PTR_W'(BYPASS_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r    <= '0;
      rd_r    <= '0;
      fresh_r <= 1'b0;
      todo_r  <= '0;
      rice_r  <= '0;
    end else if (i_load) begin
      wr_r    <= '0;
      rd_r    <= '0;
      fresh_r <= 1'b1;
      todo_r  <= load_todo;
      rice_r  <= '0;
    end else begin
      fresh_r <= 1'b0;
      if (fresh_r || write_code) begin
        wr_r <= write_at + (write_code ? PTR_W'(code_len) : '0);
      end
      if (write_code) begin
        todo_r <= todo_left;
        if (i_abs[code_pos] > (16'd3 << rice_r) && rice_r != 3'(RICE_MAX)) rice_r <= rice_r + 1'b1;
      end
      if (i_take && !fresh_r) rd_r <= rd_r + PTR_W'(o_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) base_r <= load_base;
  end

  always_ff @(posedge i_clk) begin
    if (fresh_r || write_code) ring_r <= ring_nxt;
  end

`ifndef SYNTHESIS
  // Until the last code is written the ring holds a full chunk
  a_no_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_take && !fresh_r && !done) |-> fill >= PTR_W'(BYPASS_MAX));

  a_fresh_signs_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_take && fresh_r) |-> (todo_r == '0 && i_sign_len <= 5'(BYPASS_MAX)));

  a_code_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_code |-> code_len <= BS_LEN_W'(BS_W));

  a_chunk_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> rd_r[1:0] == 2'd0);
`endif

endmodule
