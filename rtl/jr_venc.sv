// Jarosite-VENC top level
module jr_venc
  import jr_pkg::*;
  import jr_pred_pkg::REF_SIDE;
  import jr_pred_pkg::jr_sd_best_t;
#(
  parameter int BIT_DEPTH = 10,
  parameter int MAX_PIC_WIDTH = 4096,
  parameter int RDO_CAND = 3
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // APB4 slave
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_paddr,
  input  logic [APB_DATA_W-1:0]   i_pwdata,
  input  logic [APB_DATA_W/8-1:0] i_pstrb,
  input  logic [2:0]              i_pprot,
  output logic [APB_DATA_W-1:0]   o_prdata,
  output logic                    o_pready,
  output logic                    o_pslverr,

  // AXI4 master, write address
  output logic [AXI_ID_W-1:0]     o_awid,
  output logic [AXI_ADDR_W-1:0]   o_awaddr,
  output logic [AXI_LEN_W-1:0]    o_awlen,
  output logic [2:0]              o_awsize,
  output logic [1:0]              o_awburst,
  output logic [3:0]              o_awcache,
  output logic [2:0]              o_awprot,
  output logic                    o_awvalid,
  input  logic                    i_awready,

  // AXI4 master, write data
  output logic [AXI_DATA_W-1:0]   o_wdata,
  output logic [AXI_STRB_W-1:0]   o_wstrb,
  output logic                    o_wlast,
  output logic                    o_wvalid,
  input  logic                    i_wready,

  // AXI4 master, write response
  input  logic [AXI_ID_W-1:0]     i_bid,
  input  logic [1:0]              i_bresp,
  input  logic                    i_bvalid,
  output logic                    o_bready,

  // AXI4 master, read address
  output logic [AXI_ID_W-1:0]     o_arid,
  output logic [AXI_ADDR_W-1:0]   o_araddr,
  output logic [AXI_LEN_W-1:0]    o_arlen,
  output logic [2:0]              o_arsize,
  output logic [1:0]              o_arburst,
  output logic [3:0]              o_arcache,
  output logic [2:0]              o_arprot,
  output logic                    o_arvalid,
  input  logic                    i_arready,

  // AXI4 master, read data
  input  logic [AXI_ID_W-1:0]     i_rid,
  input  logic [AXI_DATA_W-1:0]   i_rdata,
  input  logic [1:0]              i_rresp,
  input  logic                    i_rlast,
  input  logic                    i_rvalid,
  output logic                    o_rready,

  output logic                    o_irq
);

  // Reset
  logic                                 rst_n_r;
  logic                                 ports_open;
  logic                                 fetch_ar_valid;
  logic                                 fetch_r_ready;
  logic                                 arb_aw_valid;
  logic                                 arb_w_valid;
  logic                                 arb_b_ready;

  // Frame control
  jr_cfg_t                              cfg;
  logic                                 frame_start;
  logic                                 frame_active;
  logic                                 abort;
  logic                                 frame_idle;
  logic [NUM_UNITS-1:0]                 unit_en;
  logic [NUM_UNITS-1:0]                 unit_idle;
  logic [NUM_UNITS-1:0]                 unit_clk_en;
  logic [NUM_UNITS-1:0]                 unit_wake;
  logic [NUM_UNITS-1:0]                 unit_clk;

  // Fetch to rough decision
  logic                                 fetch_desc_valid;
  logic                                 fetch_desc_ready;
  jr_ctu_desc_t                         fetch_desc;
  logic                                 src_slot_release;
  logic                                 rmd_src_rd_en;
  logic [SRC_SLOT_W-1:0]                rmd_src_rd_slot;
  logic [SRC_ADDR_W-1:0]                rmd_src_rd_addr;
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] rmd_src_rd_data;
  logic                                 s2_src_rd_en;
  logic [SRC_SLOT_W-1:0]                s2_src_rd_slot;
  logic [SRC_ADDR_W-1:0]                s2_src_rd_addr;
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] s2_src_rd_data;
  logic                                 lf_src_rd_en;
  logic [SRC_SLOT_W-1:0]                lf_src_rd_slot;
  logic [SRC_ADDR_W-1:0]                lf_src_rd_addr;
  logic [SRC_TILE_SAMPLES-1:0][BIT_DEPTH-1:0] lf_src_rd_data;
  logic                                 err_read;

  // Rough decision to rate control
  logic                                 rmd_desc_valid;
  logic                                 rmd_desc_ready;
  jr_ctu_desc_t                         rmd_desc;
  logic [31:0]                          rmd_satd_ctu;
  logic [QG_PER_CTU-1:0][23:0]          rmd_satd_qg;
  logic                                 cand_rd_en;
  logic                                 cand_rd_slot;
  logic [PU_IDX_W-1:0]                  cand_rd_pu;
  logic [RDO_CAND-1:0][MODE_W-1:0]      cand_rd_modes;
  logic                                 cand_release;

  // Rate control to stage 2
  logic                                 rc_desc_valid;
  logic                                 rc_desc_ready;
  jr_ctu_desc_t                         rc_desc;
  jr_qp_set_t                           rc_qp_set;
  logic [31:0]                          qp_sum;

  // Coder feedback
  logic                                 fb_valid;
  jr_fb_t                               fb;
  jr_ctx_set_t                          fb_ctx;
  jr_cabac_pkg::jr_coder_obs_t          coder_obs;
  logic                                 coder_stream_wait;

  // Stage-2 datapath
  logic                                 s2_ctu_start;
  jr_ctu_desc_t                         s2_ctu;
  logic                                 cmd_valid;
  jr_blk_cmd_t                          cmd;
  logic                                 nb_rd_en;
  logic                                 nb_rd_sd;
  logic [1:0]                           nb_rd_level;
  logic [1:0]                           nb_rd_comp;
  logic                                 sd_best_valid;
  jr_sd_best_t                          sd_best;
  logic                                 sd_done;
  logic [3:0]                           nb_rd_x4;
  logic [3:0]                           nb_rd_y4;
  logic [REF_SIDE:0][BIT_DEPTH-1:0]     nb_rd_top;
  logic [REF_SIDE-1:0][BIT_DEPTH-1:0]   nb_rd_left;
  logic                                 nb_busy;
  logic                                 blk_valid;
  jr_blk_cmd_t                          blk_cmd;
  logic [15:0][BIT_DEPTH-1:0]           blk_pred;
  logic [15:0][BIT_DEPTH-1:0]           blk_src;
  logic                                 cg_valid;
  jr_blk_cmd_t                          cg_cmd;
  logic [15:0][COEF_W-1:0]              cg_lvl;
  logic                                 tu_done_valid;
  jr_blk_cmd_t                          tu_done_cmd;
  logic [31:0]                          tu_sse;
  logic                                 blk_done_valid;
  jr_blk_cmd_t                          blk_done_cmd;
  logic                                 keep_valid;
  logic                                 keep;
  logic                                 cu_valid;
  jr_rec_cu_t                           cu;
  logic                                 recon_commit;
  logic                          [31:0] commit_bound;
  logic                                 param_valid;
  logic                          [31:0] param_bytes;
  logic                                 recon_rollback;

  // Coefficient ring
  logic                                 ring_wr_en;
  logic [RING_AW-1:0]                   ring_wr_addr;
  logic [RING_W-1:0]                    ring_wr_data;
  logic                                 ring_commit;
  logic [RING_AW:0]                     ring_commit_ptr;
  logic [RING_AW:0]                     ring_rd_ptr;

  // Stage 2 to loop filter
  logic                                 s2_desc_valid;
  logic                                 s2_desc_ready;
  jr_ctu_desc_t                         s2_desc;
  logic                                 recon_release;
  logic                                 lf_rec_rd_en;
  logic                                 lf_rec_rd_slot;
  logic [REC_ADDR_W-1:0]                lf_rec_rd_addr;
  logic [15:0][BIT_DEPTH-1:0]           lf_rec_rd_data;
  logic [63:0][QP_W-1:0]                lf_qpy_map;
  logic [255:0][1:0]                    lf_edge_map;

  // Loop filter to coder
  logic                                 sao_valid;
  logic                                 sao_ready;
  jr_sao_t                              sao;
  logic                                 lf_desc_valid;
  logic                                 lf_desc_ready;
  logic                                 s3_busy_r;

  // Loop filter CTU ends, read only by the testbench
  logic                                 lf_ctu_done;
  jr_ctu_desc_t                         lf_ctu_desc;

  // Coder to NAL packer
  logic                                 tok_valid;
  logic                                 tok_ready;
  jr_tok_t                              tok;

  // Writers to the arbiter
  logic                                 lf_aw_valid;
  logic                                 lf_aw_ready;
  jr_aw_t                               lf_aw;
  logic                                 lf_w_valid;
  logic                                 lf_w_ready;
  jr_w_t                                lf_w;
  logic                                 lf_b_valid;
  logic                                 lf_b_ready;
  logic [1:0]                           lf_b_resp;
  logic                                 nal_aw_valid;
  logic                                 nal_aw_ready;
  jr_aw_t                               nal_aw;
  logic                                 nal_w_valid;
  logic                                 nal_w_ready;
  jr_w_t                                nal_w;
  logic                                 nal_b_valid;
  logic                                 nal_b_ready;
  logic [1:0]                           nal_b_resp;
  logic                                 arb_idle;

  // Frame result and ring
  logic [31:0]                          frame_bytes;
  logic [31:0]                          frame_offset;
  logic                                 oversize_seg;
  logic                                 err_write_lf;
  logic                                 err_write_nal;
  logic [AXI_ADDR_W-1:0]                ring_base;
  logic [AXI_ADDR_W-1:0]                ring_size;
  logic [AXI_ADDR_W-1:0]                ring_rptr;
  logic                                 ring_set;
  logic [AXI_ADDR_W-1:0]                ring_wptr;

  // The reset is registered once, so its tree starts at a flop with a whole cycle. The
  // logic leaves reset one cycle after i_rst_n rises. jr_regs makes APB wait in that cycle
  // and holds the interrupt low, and the AXI valids and readies stay low until then.
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign ports_open = i_rst_n && rst_n_r;
  assign o_arvalid  = fetch_ar_valid && ports_open;
  assign o_rready   = fetch_r_ready && ports_open;
  assign o_awvalid  = arb_aw_valid && ports_open;
  assign o_wvalid   = arb_w_valid && ports_open;
  assign o_bready   = arb_b_ready && ports_open;

  // Unit clock gates
  assign unit_idle[UNIT_REGS] = 1'b1;
  assign frame_idle = &unit_idle & arb_idle;

  // Reset, abort and frame start open every gate, so reset reaches every flop.
  // The register block answers APB at any time and runs on the free clock.
  assign unit_clk_en[UNIT_REGS] = 1'b1;
  assign unit_clk[UNIT_REGS] = i_clk;

  // The packer can wait for ring space with its gate closed. A host write may move the
  // ring read pointer, so the packer gets one clock in the cycle after every APB write.
  logic host_write_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      host_write_r <= 1'b0;
    end else begin
      host_write_r <= i_psel && i_penable && i_pwrite && o_pready;
    end
  end

  // A unit that has gone idle wakes in the cycle in which work or a read reaches its ports
  assign unit_wake[UNIT_REGS]  = 1'b1;
  assign unit_wake[UNIT_FETCH] = rmd_src_rd_en | s2_src_rd_en | lf_src_rd_en | src_slot_release |
      i_rvalid;
  // Stage 2 reads candidates only while jr_rdo is busy, so its registered idle
  // wakes the rough decision in place of the late candidate read enable.
  assign unit_wake[UNIT_RMD]   = fetch_desc_valid | ~unit_idle[UNIT_RDO];
  assign unit_wake[UNIT_RC]    = rmd_desc_valid | fb_valid | recon_commit;
  assign unit_wake[UNIT_PRED]  = cmd_valid | s2_ctu_start;
  assign unit_wake[UNIT_XFM]   = blk_valid;
  assign unit_wake[UNIT_RECON] = blk_valid | cg_valid | keep_valid | cu_valid | recon_commit |
      recon_rollback | s2_ctu_start | nb_rd_en | lf_rec_rd_en | sd_best_valid;
  assign unit_wake[UNIT_RDO]   = rc_desc_valid | fb_valid | cg_valid | tu_done_valid |
      blk_done_valid | recon_release;
  assign unit_wake[UNIT_LF]    = s2_desc_valid | lf_b_valid;
  assign unit_wake[UNIT_CABAC] = ring_wr_en | ring_commit | sao_valid;
  assign unit_wake[UNIT_NAL]   = tok_valid | nal_b_valid | host_write_r;

  for (genvar u = 1; u < NUM_UNITS; u++) begin : g_cg
    assign unit_clk_en[u] = ~i_rst_n | ~rst_n_r | abort | frame_start |
        (unit_en[u] & (~unit_idle[u] | unit_wake[u]));

    jr_clk_gate u_cg (
      .i_clk     (i_clk),
      .i_en      (unit_clk_en[u]),
      .i_test_en (1'b0),
      .o_clk     (unit_clk[u])
    );
  end

  // Fixed AXI attributes
  assign o_awsize  = AXI_SIZE_16B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = 4'b0011;
  assign o_awprot  = 3'b000;
  assign o_arid    = AXI_ID_FETCH;
  assign o_arsize  = AXI_SIZE_16B;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = 4'b0011;
  assign o_arprot  = 3'b000;

  jr_regs #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
    .RDO_CAND      (RDO_CAND)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n_r),
    .i_apb_rst_n    (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_irq          (o_irq),
    .o_cfg          (cfg),
    .o_frame_start  (frame_start),
    .o_frame_active (frame_active),
    .o_abort        (abort),
    .i_frame_idle   (frame_idle),
    .o_unit_en      (unit_en),
    .i_frame_bytes  (frame_bytes),
    .i_qp_sum       (qp_sum),
    .i_err_read     (err_read),
    .i_err_write    (err_write_lf | err_write_nal),
    .i_oversize_seg (oversize_seg),
    .i_frame_offset (frame_offset),
    .o_ring_base    (ring_base),
    .o_ring_size    (ring_size),
    .o_ring_rptr    (ring_rptr),
    .o_ring_set     (ring_set),
    .i_ring_wptr    (ring_wptr)
  );

  jr_fetch #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH)
  ) u_fetch (
    .i_clk          (unit_clk[UNIT_FETCH]),
    .i_rst_n        (rst_n_r),
    .i_cfg          (cfg),
    .i_frame_start  (frame_start),
    .i_abort        (abort),
    .o_ar_valid     (fetch_ar_valid),
    .i_ar_ready     (i_arready),
    .o_ar_addr      (o_araddr),
    .o_ar_len       (o_arlen),
    .i_r_valid      (i_rvalid),
    .o_r_ready      (fetch_r_ready),
    .i_r_data       (i_rdata),
    .i_r_resp       (i_rresp),
    .i_r_last       (i_rlast),
    .o_desc_valid   (fetch_desc_valid),
    .i_desc_ready   (fetch_desc_ready),
    .o_desc         (fetch_desc),
    .i_slot_release (src_slot_release),
    .i_rmd_rd_en    (rmd_src_rd_en),
    .i_rmd_rd_slot  (rmd_src_rd_slot),
    .i_rmd_rd_addr  (rmd_src_rd_addr),
    .o_rmd_rd_data  (rmd_src_rd_data),
    .i_s2_rd_en     (s2_src_rd_en),
    .i_s2_rd_slot   (s2_src_rd_slot),
    .i_s2_rd_addr   (s2_src_rd_addr),
    .o_s2_rd_data   (s2_src_rd_data),
    .i_lf_rd_en     (lf_src_rd_en),
    .i_lf_rd_slot   (lf_src_rd_slot),
    .i_lf_rd_addr   (lf_src_rd_addr),
    .o_lf_rd_data   (lf_src_rd_data),
    .o_err_read     (err_read),
    .o_idle         (unit_idle[UNIT_FETCH])
  );

  jr_rmd #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
    .RDO_CAND      (RDO_CAND)
  ) u_rmd (
    .i_clk           (unit_clk[UNIT_RMD]),
    .i_rst_n         (rst_n_r),
    .i_cfg           (cfg),
    .i_frame_start   (frame_start),
    .i_abort         (abort),
    .i_desc_valid    (fetch_desc_valid),
    .o_desc_ready    (fetch_desc_ready),
    .i_desc          (fetch_desc),
    .o_src_rd_en     (rmd_src_rd_en),
    .o_src_rd_slot   (rmd_src_rd_slot),
    .o_src_rd_addr   (rmd_src_rd_addr),
    .i_src_rd_data   (rmd_src_rd_data),
    .o_desc_valid    (rmd_desc_valid),
    .i_desc_ready    (rmd_desc_ready),
    .o_desc          (rmd_desc),
    .o_satd_ctu      (rmd_satd_ctu),
    .o_satd_qg       (rmd_satd_qg),
    .i_cand_rd_en    (cand_rd_en),
    .i_cand_rd_slot  (cand_rd_slot),
    .i_cand_rd_pu    (cand_rd_pu),
    .o_cand_rd_modes (cand_rd_modes),
    .i_cand_release  (cand_release),
    .o_idle          (unit_idle[UNIT_RMD])
  );

  jr_rc u_rc (
    .i_clk         (unit_clk[UNIT_RC]),
    .i_rst_n       (rst_n_r),
    .i_cfg         (cfg),
    .i_frame_start (frame_start),
    .i_abort       (abort),
    .i_desc_valid  (rmd_desc_valid),
    .o_desc_ready  (rmd_desc_ready),
    .i_desc        (rmd_desc),
    .i_satd_ctu    (rmd_satd_ctu),
    .i_satd_qg     (rmd_satd_qg),
    .o_desc_valid  (rc_desc_valid),
    .i_desc_ready  (rc_desc_ready),
    .o_desc        (rc_desc),
    .o_qp_set      (rc_qp_set),
    .i_fb_valid    (fb_valid),
    .i_fb          (fb),
    .i_param_valid (param_valid),
    .i_param_bytes (param_bytes),
    .i_bound_valid (recon_commit),
    .i_bound       (commit_bound),
    .o_qp_sum      (qp_sum),
    .o_coder_budget(),
    .o_floor_set   (),
    .o_idle        (unit_idle[UNIT_RC])
  );

  jr_rdo #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
    .RDO_CAND      (RDO_CAND)
  ) u_rdo (
    .i_clk             (unit_clk[UNIT_RDO]),
    .i_rst_n           (rst_n_r),
    .i_cfg             (cfg),
    .i_frame_start     (frame_start),
    .i_abort           (abort),
    .i_desc_valid      (rc_desc_valid),
    .o_desc_ready      (rc_desc_ready),
    .i_desc            (rc_desc),
    .i_qp_set          (rc_qp_set),
    .o_cand_rd_en      (cand_rd_en),
    .o_cand_rd_slot    (cand_rd_slot),
    .o_cand_rd_pu      (cand_rd_pu),
    .i_cand_rd_modes   (cand_rd_modes),
    .o_cand_release    (cand_release),
    .i_fb_valid        (fb_valid),
    .i_fb              (fb),
    .i_fb_ctx          (fb_ctx),
    .o_ctu_start       (s2_ctu_start),
    .o_ctu             (s2_ctu),
    .o_cmd_valid       (cmd_valid),
    .o_cmd             (cmd),
    .i_cg_valid        (cg_valid),
    .i_cg_cmd          (cg_cmd),
    .i_cg_lvl          (cg_lvl),
    .i_tu_done_valid   (tu_done_valid),
    .i_tu_done_cmd     (tu_done_cmd),
    .i_tu_sse          (tu_sse),
    .i_blk_done_valid  (blk_done_valid),
    .i_blk_done_cmd    (blk_done_cmd),
    .o_keep_valid      (keep_valid),
    .o_keep            (keep),
    .o_cu_valid        (cu_valid),
    .o_cu              (cu),
    .o_commit          (recon_commit),
    .o_commit_bound    (commit_bound),
    .o_rollback        (recon_rollback),
    .o_sd_best_valid   (sd_best_valid),
    .o_sd_best         (sd_best),
    .i_sd_done         (sd_done),
    .o_ring_wr_en      (ring_wr_en),
    .o_ring_wr_addr    (ring_wr_addr),
    .o_ring_wr_data    (ring_wr_data),
    .o_ring_commit     (ring_commit),
    .o_ring_commit_ptr (ring_commit_ptr),
    .i_ring_rd_ptr     (ring_rd_ptr),
    .o_desc_valid      (s2_desc_valid),
    .i_desc_ready      (s2_desc_ready),
    .o_desc            (s2_desc),
    .i_recon_release   (recon_release),
    .o_idle            (unit_idle[UNIT_RDO])
  );

  jr_pred #(
    .BIT_DEPTH (BIT_DEPTH)
  ) u_pred (
    .i_clk         (unit_clk[UNIT_PRED]),
    .i_rst_n       (rst_n_r),
    .i_cfg         (cfg),
    .i_frame_start (frame_start),
    .i_abort       (abort),
    .i_ctu_start   (s2_ctu_start),
    .i_ctu         (s2_ctu),
    .i_cmd_valid   (cmd_valid),
    .i_cmd         (cmd),
    .o_src_rd_en   (s2_src_rd_en),
    .o_src_rd_slot (s2_src_rd_slot),
    .o_src_rd_addr (s2_src_rd_addr),
    .i_src_rd_data (s2_src_rd_data),
    .o_nb_rd_en    (nb_rd_en),
    .o_nb_rd_sd    (nb_rd_sd),
    .o_nb_rd_level (nb_rd_level),
    .o_nb_rd_comp  (nb_rd_comp),
    .o_nb_rd_x4    (nb_rd_x4),
    .o_nb_rd_y4    (nb_rd_y4),
    .i_nb_rd_top   (nb_rd_top),
    .i_nb_rd_left  (nb_rd_left),
    .i_nb_busy     (nb_busy),
    .o_blk_valid   (blk_valid),
    .o_blk_cmd     (blk_cmd),
    .o_blk_pred    (blk_pred),
    .o_blk_src     (blk_src),
    .o_idle        (unit_idle[UNIT_PRED])
  );

  jr_xfm #(
    .BIT_DEPTH (BIT_DEPTH)
  ) u_xfm (
    .i_clk       (unit_clk[UNIT_XFM]),
    .i_rst_n     (rst_n_r),
    .i_cfg       (cfg),
    .i_abort     (abort),
    .i_blk_valid (blk_valid),
    .i_blk_cmd   (blk_cmd),
    .i_blk_pred  (blk_pred),
    .i_blk_src   (blk_src),
    .o_cg_valid  (cg_valid),
    .o_cg_cmd    (cg_cmd),
    .o_cg_lvl    (cg_lvl),
    .o_idle      (unit_idle[UNIT_XFM])
  );

  jr_recon #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH)
  ) u_recon (
    .i_clk            (unit_clk[UNIT_RECON]),
    .i_rst_n          (rst_n_r),
    .i_cfg            (cfg),
    .i_frame_start    (frame_start),
    .i_abort          (abort),
    .i_ctu_start      (s2_ctu_start),
    .i_ctu            (s2_ctu),
    .i_blk_valid      (blk_valid),
    .i_blk_cmd        (blk_cmd),
    .i_blk_pred       (blk_pred),
    .i_blk_src        (blk_src),
    .i_cg_valid       (cg_valid),
    .i_cg_cmd         (cg_cmd),
    .i_cg_lvl         (cg_lvl),
    .i_keep_valid     (keep_valid),
    .i_keep           (keep),
    .i_cu_valid       (cu_valid),
    .i_cu             (cu),
    .i_commit         (recon_commit),
    .i_rollback       (recon_rollback),
    .i_sd_best_valid  (sd_best_valid),
    .i_sd_best        (sd_best),
    .o_sd_done        (sd_done),
    .o_tu_done_valid  (tu_done_valid),
    .o_tu_done_cmd    (tu_done_cmd),
    .o_tu_sse         (tu_sse),
    .o_blk_done_valid (blk_done_valid),
    .o_blk_done_cmd   (blk_done_cmd),
    .i_nb_rd_en       (nb_rd_en),
    .i_nb_rd_sd       (nb_rd_sd),
    .i_nb_rd_level    (nb_rd_level),
    .i_nb_rd_comp     (nb_rd_comp),
    .i_nb_rd_x4       (nb_rd_x4),
    .i_nb_rd_y4       (nb_rd_y4),
    .o_nb_rd_top      (nb_rd_top),
    .o_nb_rd_left     (nb_rd_left),
    .o_nb_busy        (nb_busy),
    .i_lf_rd_en       (lf_rec_rd_en),
    .i_lf_rd_slot     (lf_rec_rd_slot),
    .i_lf_rd_addr     (lf_rec_rd_addr),
    .o_lf_rd_data     (lf_rec_rd_data),
    .o_lf_qpy_map     (lf_qpy_map),
    .o_lf_edge_map    (lf_edge_map),
    .o_idle           (unit_idle[UNIT_RECON])
  );

  jr_lf #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH)
  ) u_lf (
    .i_clk           (unit_clk[UNIT_LF]),
    .i_rst_n         (rst_n_r),
    .i_cfg           (cfg),
    .i_frame_start   (frame_start),
    .i_abort         (abort),
    .i_desc_valid    (lf_desc_valid),
    .o_desc_ready    (lf_desc_ready),
    .i_desc          (s2_desc),
    .o_rec_rd_en     (lf_rec_rd_en),
    .o_rec_rd_slot   (lf_rec_rd_slot),
    .o_rec_rd_addr   (lf_rec_rd_addr),
    .i_rec_rd_data   (lf_rec_rd_data),
    .i_qpy_map       (lf_qpy_map),
    .i_edge_map      (lf_edge_map),
    .o_recon_release (recon_release),
    .o_src_rd_en     (lf_src_rd_en),
    .o_src_rd_slot   (lf_src_rd_slot),
    .o_src_rd_addr   (lf_src_rd_addr),
    .i_src_rd_data   (lf_src_rd_data),
    .o_slot_release  (src_slot_release),
    .o_sao_valid     (sao_valid),
    .i_sao_ready     (sao_ready),
    .o_sao           (sao),
    .o_aw_valid      (lf_aw_valid),
    .i_aw_ready      (lf_aw_ready),
    .o_aw            (lf_aw),
    .o_w_valid       (lf_w_valid),
    .i_w_ready       (lf_w_ready),
    .o_w             (lf_w),
    .i_b_valid       (lf_b_valid),
    .o_b_ready       (lf_b_ready),
    .i_b_resp        (lf_b_resp),
    .o_err_write     (err_write_lf),
    .o_idle          (unit_idle[UNIT_LF]),
    .o_ctu_done      (lf_ctu_done),
    .o_ctu_desc      (lf_ctu_desc)
  );

  // Stage 3 holds one CTU. The loop filter takes the next CTU only once the coder
  // has coded the last one, so the coder is free when the SAO parameters arrive.
  always_ff @(posedge i_clk) begin
    if (!rst_n_r || abort || frame_start) begin
      s3_busy_r <= 1'b0;
    end else if (s2_desc_valid && s2_desc_ready) begin
      s3_busy_r <= 1'b1;
    end else if (fb_valid) begin
      s3_busy_r <= 1'b0;
    end
  end

  assign lf_desc_valid = s2_desc_valid && !s3_busy_r;
  assign s2_desc_ready = lf_desc_ready && !s3_busy_r;

  jr_cabac #(
    .BIT_DEPTH     (BIT_DEPTH),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH)
  ) u_cabac (
    .i_clk             (unit_clk[UNIT_CABAC]),
    .i_rst_n           (rst_n_r),
    .i_cfg             (cfg),
    .i_frame_start     (frame_start),
    .i_abort           (abort),
    .i_ring_wr_en      (ring_wr_en),
    .i_ring_wr_addr    (ring_wr_addr),
    .i_ring_wr_data    (ring_wr_data),
    .i_ring_commit     (ring_commit),
    .i_ring_commit_ptr (ring_commit_ptr),
    .o_ring_rd_ptr     (ring_rd_ptr),
    .i_sao_valid       (sao_valid),
    .o_sao_ready       (sao_ready),
    .i_sao             (sao),
    .o_fb_valid        (fb_valid),
    .o_fb              (fb),
    .o_fb_ctx          (fb_ctx),
    .o_tok_valid       (tok_valid),
    .i_tok_ready       (tok_ready),
    .o_tok             (tok),
    .o_obs             (coder_obs),
    .o_stream_wait     (coder_stream_wait),
    .o_idle            (unit_idle[UNIT_CABAC])
  );

  jr_nal #(
    .BIT_DEPTH (BIT_DEPTH)
  ) u_nal (
    .i_clk          (unit_clk[UNIT_NAL]),
    .i_rst_n        (rst_n_r),
    .i_cfg          (cfg),
    .i_frame_start  (frame_start),
    .i_abort        (abort),
    .i_tok_valid    (tok_valid),
    .o_tok_ready    (tok_ready),
    .i_tok          (tok),
    .o_seg_bytes    (),
    .o_aw_valid     (nal_aw_valid),
    .i_aw_ready     (nal_aw_ready),
    .o_aw           (nal_aw),
    .o_w_valid      (nal_w_valid),
    .i_w_ready      (nal_w_ready),
    .o_w            (nal_w),
    .i_b_valid      (nal_b_valid),
    .o_b_ready      (nal_b_ready),
    .i_b_resp       (nal_b_resp),
    .i_ring_base    (ring_base),
    .i_ring_size    (ring_size),
    .i_ring_rptr    (ring_rptr),
    .i_ring_set     (ring_set),
    .o_ring_wptr    (ring_wptr),
    .o_frame_bytes  (frame_bytes),
    .o_param_valid  (param_valid),
    .o_param_bytes  (param_bytes),
    .o_frame_offset (frame_offset),
    .o_oversize_seg (oversize_seg),
    .o_err_write    (err_write_nal),
    .o_idle         (unit_idle[UNIT_NAL])
  );

  jr_axi_wr_arb u_wr_arb (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n_r),
    .i_aw0_valid (lf_aw_valid),
    .o_aw0_ready (lf_aw_ready),
    .i_aw0       (lf_aw),
    .i_w0_valid  (lf_w_valid),
    .o_w0_ready  (lf_w_ready),
    .i_w0        (lf_w),
    .o_b0_valid  (lf_b_valid),
    .i_b0_ready  (lf_b_ready),
    .o_b0_resp   (lf_b_resp),
    .i_aw1_valid (nal_aw_valid),
    .o_aw1_ready (nal_aw_ready),
    .i_aw1       (nal_aw),
    .i_w1_valid  (nal_w_valid),
    .o_w1_ready  (nal_w_ready),
    .i_w1        (nal_w),
    .o_b1_valid  (nal_b_valid),
    .i_b1_ready  (nal_b_ready),
    .o_b1_resp   (nal_b_resp),
    .o_awid      (o_awid),
    .o_awaddr    (o_awaddr),
    .o_awlen     (o_awlen),
    .o_awvalid   (arb_aw_valid),
    .i_awready   (i_awready),
    .o_wdata     (o_wdata),
    .o_wstrb     (o_wstrb),
    .o_wlast     (o_wlast),
    .o_wvalid    (arb_w_valid),
    .i_wready    (i_wready),
    .i_bid       (i_bid),
    .i_bresp     (i_bresp),
    .i_bvalid    (i_bvalid),
    .o_bready    (arb_b_ready),
    .o_idle      (arb_idle)
  );

`ifndef SYNTHESIS
  // Frames never overlap. The coded pass of a two-pass job starts right after its first pass,
  // once every unit is idle.
  a_frame_start_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
    frame_start |-> $past(!frame_active || (cfg.first_pass && frame_idle)));

  // Every read carries the fetch ID, so read data returns in request order
  a_read_id :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) i_rvalid |-> i_rid == AXI_ID_FETCH);

  // The regs never pulse a frame start and an abort together
  a_start_apart_from_abort :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !(frame_start && abort));
`endif

endmodule
