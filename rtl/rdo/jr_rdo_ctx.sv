// Lag-3 context snapshot. The coder's context states after each CTU queue here, and
// CTU k takes the states after CTU k-3 of its slice, waiting for them if needed. The
// first three CTUs of a slice take the states initialised for the slice QP.
module jr_rdo_ctx
  import jr_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_frame_start,
    input logic [QP_W-1:0] i_slice_qp,

    // Coder feedback
    input logic        i_fb_valid,
    input jr_fb_t      i_fb,
    input jr_ctx_set_t i_fb_ctx,

    // Snapshot request for one CTU
    input  logic                         i_req,
    input  logic        [CTU_ADDR_W-1:0] i_addr,
    input  logic        [CTU_ADDR_W-1:0] i_slice_addr,
    output logic                         o_ready,
    output jr_ctx_set_t                  o_ctx,

    // Initial states of the slice QP, valid once a first snapshot was given
    output jr_ctx_set_t o_init_ctx,

    output logic o_busy
);

  localparam int FB_DEPTH = 4;
  localparam int LAG = 3;

  typedef struct packed {
    logic [CTU_ADDR_W-1:0] addr;
    jr_ctx_set_t           ctx;
  } fb_entry_t;

  typedef enum logic {
    X_IDLE,
    X_WAIT
  } ctx_state_e;

  // Initial states for the slice QP, complete the cycle after busy falls and held
  logic                   init_start_r;
  logic                   init_busy;
  logic                   init_busy_r;
  logic                   init_valid_r;
  jr_ctx_set_t            init_ctx;
  logic        [QP_W-1:0] slice_qp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_start_r <= 1'b0;
      init_busy_r  <= 1'b0;
      init_valid_r <= 1'b0;
    end else begin
      init_start_r <= i_frame_start;
      init_busy_r  <= init_busy;
      if (i_frame_start) begin
        init_valid_r <= 1'b0;
      end else if (init_busy_r && !init_busy) begin
        init_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      slice_qp_r <= i_slice_qp;
    end
  end

  jr_ctx_init u_ctx_init (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(init_start_r),
      .i_qp   (slice_qp_r),
      .o_busy (init_busy),
      .o_ctx  (init_ctx)
  );

  // Feedback queue
  fb_entry_t fb_in;
  fb_entry_t fb_head;
  logic      fb_empty;
  logic      fb_full;
  logic      fb_pop;

  assign fb_in.addr = i_fb.addr;
  assign fb_in.ctx  = i_fb_ctx;

  jr_fifo #(
      .DEPTH(FB_DEPTH),
      .WIDTH($bits(fb_entry_t))
  ) u_fb_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_fb_valid),
      .i_data (fb_in),
      .o_full (fb_full),
      .i_pop  (fb_pop),
      .o_data (fb_head),
      .o_empty(fb_empty),
      .o_count()
  );

  // Feedback of the previous frame is dropped at frame start
  logic flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else if (i_frame_start) begin
      flush_r <= 1'b1;
    end else if (fb_empty) begin
      flush_r <= 1'b0;
    end
  end

  // Snapshot selection
  ctx_state_e                  state_r;
  logic       [CTU_ADDR_W-1:0] addr_r;
  logic                        need_fb_r;
  logic       [CTU_ADDR_W-1:0] want_addr;
  logic                        take_fb;
  logic                        take_init;

  logic       [CTU_ADDR_W-1:0] slice_addr_r;
  logic                        stale;

  // An entry is stale once it is older than the lag or from an earlier slice
  always_comb begin
    want_addr = addr_r - CTU_ADDR_W'(LAG);
    stale = ({1'b0, fb_head.addr} + (CTU_ADDR_W + 1)'(LAG) < {1'b0, addr_r}) ||
        (fb_head.addr < slice_addr_r);
    take_fb = (state_r == X_WAIT) && !flush_r && need_fb_r && !fb_empty && !stale &&
        (fb_head.addr == want_addr);
    take_init = (state_r == X_WAIT) && !flush_r && !need_fb_r && init_valid_r;
    fb_pop = !fb_empty && (flush_r || stale || take_fb);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= X_IDLE;
      o_ready <= 1'b0;
    end else if (i_frame_start) begin
      state_r <= X_IDLE;
      o_ready <= 1'b0;
    end else begin
      case (state_r)
        X_IDLE: begin
          if (i_req) begin
            state_r <= X_WAIT;
            o_ready <= 1'b0;
          end
        end
        X_WAIT: begin
          if (take_fb || take_init) begin
            state_r <= X_IDLE;
            o_ready <= 1'b1;
          end
        end
        default: state_r <= X_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r       <= '0;
      slice_addr_r <= '0;
      need_fb_r    <= 1'b0;
    end else if (i_req) begin
      addr_r       <= i_addr;
      slice_addr_r <= i_slice_addr;
      need_fb_r    <= (i_addr >= i_slice_addr + CTU_ADDR_W'(LAG));
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_fb) begin
      o_ctx <= fb_head.ctx;
    end else if (take_init) begin
      o_ctx <= init_ctx;
    end
  end

  assign o_init_ctx = init_ctx;

  // Initialisation, the frame-start flush and stale entries run without a request
  assign o_busy = init_start_r || init_busy || init_busy_r || flush_r || fb_pop;

`ifndef SYNTHESIS
  a_fb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_valid |-> !fb_full)
  else $error("jr_rdo_ctx: feedback queue overflow");
  a_req_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req |-> (state_r == X_IDLE))
  else $error("jr_rdo_ctx: snapshot requested while busy");
`endif
endmodule
