// Behavioural stand-in for the inverse transform in the jr_recon testbench.
// The residual of a block is its level times three, saturated. Blocks leave
// in order once their whole TU has arrived and DELAY cycles have passed.
module jr_itx
  import jr_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  jr_cfg_t                        i_cfg,
    input  logic                           i_valid,
    input  jr_blk_cmd_t                    i_cmd,
    input  logic        [15:0][COEF_W-1:0] i_lvl,
    output logic                           o_valid,
    output jr_blk_cmd_t                    o_cmd,
    output logic signed [15:0][      15:0] o_resid,
    output logic                           o_idle
);
  localparam int DELAY = 5;

  typedef struct {
    jr_blk_cmd_t cmd;
    logic signed [15:0][15:0] resid;
    longint arrival;
  } entry_t;

  entry_t pending[$];
  int complete_blocks;
  longint now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending.delete();
      complete_blocks <= 0;
      now <= 0;
      o_valid <= 1'b0;
    end else begin
      entry_t e;
      int complete;
      now <= now + 1;
      complete = complete_blocks;
      o_valid <= 1'b0;
      if (pending.size() > 0 && complete > 0 && now >= pending[0].arrival + DELAY) begin
        e = pending.pop_front();
        o_valid <= 1'b1;
        o_cmd   <= e.cmd;
        o_resid <= e.resid;
        complete--;
      end
      if (i_valid) begin
        e.cmd = i_cmd;
        e.arrival = now;
        for (int i = 0; i < 16; i++) begin
          int v;
          v = 3 * int'($signed(i_lvl[i]));
          if (v > 32767) v = 32767;
          if (v < -32768) v = -32768;
          e.resid[i] = 16'(v);
        end
        pending.push_back(e);
        // A TU becomes releasable with its last block
        if (int'(i_cmd.blk) == (1 << (2 * (int'(i_cmd.log2_size) - 2))) - 1) begin
          complete = pending.size();
        end
      end
      complete_blocks <= complete;
    end
  end

  assign o_idle = (pending.size() == 0) && !o_valid;

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;
endmodule
