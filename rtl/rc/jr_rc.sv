// Rate control: CTU and QG QPs, bit allowance
//
// Each CTU descriptor from the rough decision gets its QP set and goes on to
// stage 2 through a one-entry output register. A CTU waits here until the
// coder has reported the bits of the CTU three places earlier in its slice,
// so every QP the block picks depends on the same history as in the model.
// The QPs are the job QP for now and the bit allowance is unlimited.
module jr_rc
  import jr_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    input  logic                                i_desc_valid,
    output logic                                o_desc_ready,
    input  jr_ctu_desc_t                        i_desc,
    input  logic         [          31:0]       i_satd_ctu,
    input  logic         [QG_PER_CTU-1:0][23:0] i_satd_qg,

    output logic         o_desc_valid,
    input  logic         i_desc_ready,
    output jr_ctu_desc_t o_desc,
    output jr_qp_set_t   o_qp_set,

    input logic   i_fb_valid,
    input jr_fb_t i_fb,

    output logic [31:0] o_qp_sum,
    output logic        o_idle
);

  localparam int FB_LAG = 3;
  localparam int FB_COUNT_W = CTU_ADDR_W + 1;
  localparam logic [31:0] ALLOWANCE_NONE = 32'hFFFF_FFFF;

  // Frame state
  logic                          frame_active_r;
  logic                          frame_active_nxt;
  logic         [FB_COUNT_W-1:0] fb_count_r;
  logic         [FB_COUNT_W-1:0] pass1_ctus_r;
  logic         [          31:0] bits_sum_r;
  logic         [          31:0] bits_last_r;
  logic         [          31:0] qp_sum_r;

  // Output register
  logic                          out_valid_r;
  jr_ctu_desc_t                  out_desc_r;
  jr_qp_set_t                    out_qp_r;

  logic                          lag_met;
  logic         [FB_COUNT_W-1:0] pass_base;
  logic         [FB_COUNT_W-1:0] ctu_in_slice;
  logic         [FB_COUNT_W-1:0] fb_needed;
  logic                          in_fire;
  logic                          out_fire;
  logic                          fb_take;
  jr_qp_set_t                    qp_nxt;

  // Lag-3 check. Feedback arrives in CTU order over the whole frame, pass 1
  // first, so CTU a of a pass needs base + a - 2 reports.
  assign pass_base    = i_desc.pass1 ? '0 : pass1_ctus_r;
  assign ctu_in_slice = FB_COUNT_W'(i_desc.addr) - FB_COUNT_W'(i_desc.slice_addr);
  assign fb_needed    = pass_base + FB_COUNT_W'(i_desc.addr) - FB_COUNT_W'(FB_LAG - 1);
  assign lag_met      = (ctu_in_slice < FB_COUNT_W'(FB_LAG)) || (fb_count_r >= fb_needed);

  assign out_fire     = out_valid_r && i_desc_ready;
  assign o_desc_ready = frame_active_r && lag_met && (!out_valid_r || i_desc_ready);
  assign in_fire      = i_desc_valid && o_desc_ready;
  assign fb_take      = i_fb_valid && frame_active_r;

  // Fixed QP from the job
  always_comb begin
    qp_nxt.ctu_qp    = i_cfg.qp;
    qp_nxt.qg_qp     = {QG_PER_CTU{i_cfg.qp}};
    qp_nxt.allowance = ALLOWANCE_NONE;
    qp_nxt.minimal   = 1'b0;
  end

  always_comb begin
    frame_active_nxt = frame_active_r;
    if (i_abort) begin
      frame_active_nxt = 1'b0;
    end else if (i_frame_start) begin
      frame_active_nxt = 1'b1;
    end else if (out_fire && o_desc.last_in_frame && !o_desc.pass1) begin
      frame_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r <= 1'b0;
    end else begin
      frame_active_r <= frame_active_nxt;
    end
  end

  // Output handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_abort || i_frame_start) begin
      out_valid_r <= 1'b0;
    end else if (in_fire) begin
      out_valid_r <= 1'b1;
    end else if (out_fire) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      out_desc_r <= i_desc;
      out_qp_r   <= qp_nxt;
    end
  end

  // Coder feedback
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_count_r  <= '0;
      bits_sum_r  <= '0;
      bits_last_r <= '0;
    end else if (i_frame_start || i_abort) begin
      fb_count_r  <= '0;
      bits_sum_r  <= '0;
      bits_last_r <= '0;
    end else if (fb_take) begin
      fb_count_r  <= fb_count_r + 1'b1;
      bits_sum_r  <= bits_sum_r + i_fb.bits;
      bits_last_r <= i_fb.bits;
    end
  end

  // Pass 1 length, known when its last CTU goes through
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass1_ctus_r <= '0;
    end else if (i_frame_start || i_abort) begin
      pass1_ctus_r <= '0;
    end else if (in_fire && i_desc.pass1 && i_desc.last_in_frame) begin
      pass1_ctus_r <= FB_COUNT_W'(i_desc.addr) + 1'b1;
    end
  end

  // Frame QP sum over the coded pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qp_sum_r <= '0;
    end else if (i_frame_start) begin
      qp_sum_r <= '0;
    end else if (out_fire && !o_desc.pass1) begin
      qp_sum_r <= qp_sum_r + 32'(o_qp_set.ctu_qp);
    end
  end

  assign o_desc_valid = out_valid_r;
  assign o_desc       = out_desc_r;
  assign o_qp_set     = out_qp_r;
  assign o_qp_sum     = qp_sum_r;
  assign o_idle       = !frame_active_r && !out_valid_r;

  // SATD and the feedback detail are for the rate model that follows
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_satd_ctu, i_satd_qg, i_fb.tag, i_fb.addr, i_fb.bin_count,
                           i_fb.cycles, bits_sum_r, bits_last_r};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready && !i_abort && !i_frame_start |=> o_desc_valid && $stable(
      o_desc
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready && !i_abort && !i_frame_start |=> $stable(
      o_qp_set
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_ready |-> frame_active_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fb_take |-> fb_count_r != '1);
`endif
endmodule
