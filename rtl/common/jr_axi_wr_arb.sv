// Write arbiter: recon and stream writers onto one AXI4 write channel
//
// Write addresses are granted round robin, one burst at a time, into a register
// slice that drives the AXI address channel. The grant also queues the writer in
// an order FIFO, and the head of that FIFO owns the write data channel until its
// last beat, so a burst's data can go out before the slave takes its address.
// Responses go back to the writer named by BID.
module jr_axi_wr_arb
  import jr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Writer 0: recon
    input  logic         i_aw0_valid,
    output logic         o_aw0_ready,
    input  jr_aw_t       i_aw0,
    input  logic         i_w0_valid,
    output logic         o_w0_ready,
    input  jr_w_t        i_w0,
    output logic         o_b0_valid,
    input  logic         i_b0_ready,
    output logic   [1:0] o_b0_resp,

    // Writer 1: stream
    input  logic         i_aw1_valid,
    output logic         o_aw1_ready,
    input  jr_aw_t       i_aw1,
    input  logic         i_w1_valid,
    output logic         o_w1_ready,
    input  jr_w_t        i_w1,
    output logic         o_b1_valid,
    input  logic         i_b1_ready,
    output logic   [1:0] o_b1_resp,

    // AXI4 write channels
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    input  logic                  i_bvalid,
    output logic                  o_bready,

    output logic o_idle
);

  localparam int ORDER_DEPTH = 4;
  localparam int ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int OUTSTANDING_W = 5;
  localparam logic [OUTSTANDING_W-1:0] MAX_OUTSTANDING = '1;

  // Address grant
  logic rr_last_r;
  logic grant_valid;
  logic grant_writer;
  logic room;
  logic slice_load;
  logic aw_fire;

  // Address slice
  logic aw_valid_r;
  logic aw_writer_r;
  jr_aw_t aw_r;

  // Write data order
  logic order_full;
  logic order_empty;
  logic order_head;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic w_valid_sel;
  logic w_fire;
  logic w_last_fire;
  jr_w_t w_sel;

  // Responses
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic b_fire;
  logic b_to_stream;

  // Round robin: with both writers waiting, the one not granted last wins
  assign grant_valid = i_aw0_valid || i_aw1_valid;
  assign grant_writer = (i_aw0_valid && i_aw1_valid) ? !rr_last_r : i_aw1_valid;

  // A granted burst takes a place in the order FIFO and a response count at once
  assign room = !order_full && (outstanding_r < MAX_OUTSTANDING);
  assign slice_load = grant_valid && room && (!aw_valid_r || i_awready);
  assign aw_fire = aw_valid_r && i_awready;

  assign o_aw0_ready = slice_load && !grant_writer;
  assign o_aw1_ready = slice_load && grant_writer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r  <= 1'b0;
      aw_writer_r <= 1'b0;
      rr_last_r   <= 1'b1;
    end else begin
      if (slice_load) begin
        aw_valid_r  <= 1'b1;
        aw_writer_r <= grant_writer;
        rr_last_r   <= grant_writer;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slice_load) begin
      aw_r <= grant_writer ? i_aw1 : i_aw0;
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awid    = aw_writer_r ? AXI_ID_STREAM : AXI_ID_RECON;
  assign o_awaddr  = aw_r.addr;
  assign o_awlen   = aw_r.len;

  // Write data follows the granted addresses in order. The slave may wait for
  // WVALID before it takes an address, so the order FIFO is pushed on the grant
  // and not on the AW handshake.
  jr_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(1)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (slice_load),
      .i_data (grant_writer),
      .o_full (order_full),
      .i_pop  (w_last_fire),
      .o_data (order_head),
      .o_empty(order_empty),
      .o_count(order_count)
  );

  assign w_valid_sel = order_head ? i_w1_valid : i_w0_valid;
  assign w_sel = order_head ? i_w1 : i_w0;
  assign o_wvalid = !order_empty && w_valid_sel;
  assign o_wdata = w_sel.data;
  assign o_wstrb = w_sel.strb;
  // WLAST is a control output, so it is held low with WVALID rather than passing on the
  // idle writer's unknown last bit
  assign o_wlast = o_wvalid && w_sel.last;
  assign w_fire = o_wvalid && i_wready;
  assign w_last_fire = w_fire && o_wlast;

  assign o_w0_ready = !order_empty && !order_head && i_wready;
  assign o_w1_ready = !order_empty && order_head && i_wready;

  // Responses by ID. BID counts only with BVALID, since a slave may leave it unknown
  // between responses, and BREADY must not follow it then.
  assign b_to_stream = i_bvalid && (i_bid == AXI_ID_STREAM);
  assign o_b0_valid = i_bvalid && !b_to_stream;
  assign o_b1_valid = i_bvalid && b_to_stream;
  assign o_b0_resp = i_bresp;
  assign o_b1_resp = i_bresp;
  assign o_bready = b_to_stream ? i_b1_ready : i_b0_ready;
  assign b_fire = i_bvalid && o_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else if (slice_load != b_fire) begin
      outstanding_r <= slice_load ? outstanding_r + 1'b1 : outstanding_r - 1'b1;
    end
  end

  assign o_idle = !aw_valid_r && order_empty && (outstanding_r == '0);

`ifndef SYNTHESIS
  // Checker state: bursts granted, addresses taken by the slave, bursts whose
  // data has gone out, and the length of every granted burst in grant order
  localparam int CHECK_DEPTH = 32;
  localparam int CHECK_PTR_W = $clog2(CHECK_DEPTH);

  logic [AXI_LEN_W-1:0] check_len_r[CHECK_DEPTH];
  logic check_writer_r[CHECK_DEPTH];
  logic [CHECK_PTR_W-1:0] check_granted_r;
  logic [CHECK_PTR_W-1:0] check_written_r;
  logic [31:0] check_aw_count_r;
  logic [31:0] check_w_count_r;
  logic [31:0] check_b_count_r;
  logic [AXI_LEN_W-1:0] check_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_granted_r  <= '0;
      check_written_r  <= '0;
      check_aw_count_r <= '0;
      check_w_count_r  <= '0;
      check_b_count_r  <= '0;
      check_beat_r     <= '0;
    end else begin
      if (slice_load) begin
        check_len_r[check_granted_r] <= grant_writer ? i_aw1.len : i_aw0.len;
        check_writer_r[check_granted_r] <= grant_writer;
        check_granted_r <= check_granted_r + 1'b1;
      end
      if (aw_fire) check_aw_count_r <= check_aw_count_r + 1;
      if (b_fire) check_b_count_r <= check_b_count_r + 1;
      if (w_last_fire) begin
        check_written_r <= check_written_r + 1'b1;
        check_w_count_r <= check_w_count_r + 1;
        check_beat_r    <= '0;
      end else if (w_fire) begin
        check_beat_r <= check_beat_r + 1'b1;
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ) && $stable(
      o_awid
  ));
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slice_load |-> !order_full);

  // Data only for a burst whose address has entered the arbiter
  a_w_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid |-> check_granted_r != check_written_r);

  // Addresses and data bursts leave in grant order
  a_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> aw_writer_r == check_writer_r[CHECK_PTR_W'(check_aw_count_r)]);
  a_w_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !order_empty |-> order_head == check_writer_r[check_written_r]);

  // Every burst carries AWLEN + 1 beats, with WLAST on the last one only
  a_w_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid |-> o_wlast == (check_beat_r == check_len_r[check_written_r]));

  // A response only for a burst whose address and data have both gone out
  a_b_after_aw_and_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_fire |-> check_b_count_r < check_aw_count_r && check_b_count_r < check_w_count_r);

  // The order FIFO holds the granted bursts whose data has not gone out
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(order_count) == 32'(CHECK_PTR_W'(check_granted_r - check_written_r)));
  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> i_bid == AXI_ID_RECON || i_bid == AXI_ID_STREAM);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> outstanding_r != '0);
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_aw0_ready && o_aw1_ready));
`endif
endmodule
