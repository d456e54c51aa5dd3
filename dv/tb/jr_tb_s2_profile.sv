// Stage-2 datapath use per CTU, by quadrant
module jr_tb_s2_profile
  import jr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_start,
    input logic                   i_done,
    input logic [FRAME_TAG_W-1:0] i_tag,
    input logic [ CTU_ADDR_W-1:0] i_addr,

    input logic              i_dec_valid,
    input jr_blk_cmd_t       i_dec_cmd,
    input logic              i_walk_valid,
    input jr_blk_cmd_t       i_walk_cmd,
    input logic        [3:0] i_quad_ready
);

  // Idle cycles are charged to the command that ends them, so an idle stretch before a
  // reconstruction TU counts as a reconstruction wait. Idle cycles after the last command
  // of the CTU are the tail.
  typedef struct {
    int run;
    int dec[4];
    int rec[4];
    int dec_wait[4];
    int rec_wait[4];
    int tail;
    int decided_at[4];
    int rec_first[4];
    int rec_last[4];
  } profile_t;

  profile_t profiles[int];
  profile_t cur;
  int key_r;
  int idle;
  bit active;

  function automatic int quadrant(jr_blk_cmd_t cmd);
    if (cmd.comp == COMP_Y) return {cmd.y4[3], cmd.x4[3]};
    return {cmd.y4[2], cmd.x4[2]};
  endfunction

  function automatic profile_t empty();
    profile_t p;
    p.run  = 0;
    p.tail = 0;
    for (int q = 0; q < 4; q++) begin
      p.dec[q] = 0;
      p.rec[q] = 0;
      p.dec_wait[q] = 0;
      p.rec_wait[q] = 0;
      p.decided_at[q] = -1;
      p.rec_first[q] = -1;
      p.rec_last[q] = -1;
    end
    return p;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      active = 0;
    end else begin
      if (i_start) begin
        cur = empty();
        key_r = int'(i_tag) * 8192 + int'(i_addr);
        idle = 0;
        active = 1;
      end else if (active && !i_done) begin
        cur.run++;
        for (int q = 0; q < 4; q++)
        if (i_quad_ready[q] && cur.decided_at[q] < 0) cur.decided_at[q] = cur.run;
        if (i_dec_valid) begin
          cur.dec[quadrant(i_dec_cmd)]++;
          cur.dec_wait[quadrant(i_dec_cmd)] += idle;
          idle = 0;
        end else if (i_walk_valid) begin
          int q;
          q = quadrant(i_walk_cmd);
          cur.rec[q]++;
          cur.rec_wait[q] += idle;
          if (cur.rec_first[q] < 0) cur.rec_first[q] = cur.run;
          cur.rec_last[q] = cur.run;
          idle = 0;
        end else begin
          idle++;
        end
      end else if (active) begin
        cur.tail = idle;
        profiles[key_r] = cur;
        active = 0;
      end
    end
  end

  function automatic string line(int k);
    profile_t p;
    string s;
    if (!profiles.exists(k)) return "none";
    p = profiles[k];
    s = $sformatf("run %0d tail %0d", p.run, p.tail);
    for (int q = 0; q < 4; q++) begin
      s = {
        s,
        $sformatf(
            " | q%0d dec %0d dec_wait %0d rec %0d rec_wait %0d decided %0d rec_from %0d rec_to %0d",
            q,
            p.dec[q],
            p.dec_wait[q],
            p.rec[q],
            p.rec_wait[q],
            p.decided_at[q],
            p.rec_first[q],
            p.rec_last[q]
        )
      };
    end
    return s;
  endfunction
endmodule
