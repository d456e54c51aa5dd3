// Cover points of the test plan, on the ports and the documented observation points
module jr_tb_cover
  import jr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB and interrupt
    input logic i_psel,
    input logic i_penable,
    input logic i_pready,
    input logic i_pslverr,
    input logic i_irq,

    // AXI
    input logic       i_arvalid,
    input logic       i_arready,
    input logic [7:0] i_arlen,
    input logic       i_rvalid,
    input logic       i_rready,
    input logic [1:0] i_rresp,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_bvalid,
    input logic       i_bready,
    input logic [1:0] i_bresp,

    // Stage 2 handoff and coefficient ring
    input logic              i_s2_valid,
    input logic              i_s2_ready,
    input jr_ctu_desc_t      i_s2_desc,
    input logic              i_ring_wr_en,
    input logic [RING_W-1:0] i_ring_wr_data,

    // SAO parameters to the coder
    input logic    i_sao_valid,
    input logic    i_sao_ready,
    input jr_sao_t i_sao
);

  // Ring word fields
  logic        [1:0] kind;
  jr_rec_ctu_t       ctu;
  jr_rec_cu_t        cu;
  jr_rec_tu_t        tu;
  logic              cu_word;
  logic              tu_word;
  logic              ctu_word;
  logic              sao_take;
  logic              s2_take;

  assign kind     = i_ring_wr_data[RING_KIND_LSB+:2];
  assign ctu      = i_ring_wr_data[$bits(jr_rec_ctu_t)-1:0];
  assign cu       = i_ring_wr_data[$bits(jr_rec_cu_t)-1:0];
  assign tu       = i_ring_wr_data[RING_TU_LSB+:$bits(jr_rec_tu_t)];
  assign ctu_word = i_ring_wr_en && kind == REC_CTU && !ctu.pass1;
  assign cu_word  = i_ring_wr_en && kind == REC_CU;
  assign tu_word  = i_ring_wr_en && kind == REC_TU;
  assign sao_take = i_sao_valid && i_sao_ready;
  assign s2_take  = i_s2_valid && i_s2_ready;

  // Registers, errors and backpressure
  cov_apb_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && i_pready && i_pslverr);
  cov_irq_rise : cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_irq));
  cov_read_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid && i_rready && i_rresp != 2'b00);
  cov_write_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_bready && i_bresp != 2'b00);
  cov_read_stall : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !i_arready);
  cov_write_stall : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready);
  // The fetch's longest burst is one P010 row segment of 64 samples (128 bytes, 8 beats), so
  // the interface's 16-beat limit is never reached on reads
  cov_read_burst8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && i_arready && i_arlen == 8'd7);

  // Slices
  cov_slice_start_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_take && i_s2_desc.first_in_slice && i_s2_desc.addr != '0 && i_s2_desc.x == '0);
  cov_slice_start_mid_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_take && i_s2_desc.first_in_slice && i_s2_desc.x != '0);
  cov_two_pass : cover property (@(posedge i_clk) disable iff (!i_rst_n) s2_take && i_s2_desc.pass1);

  // Coding tree
  cov_ctu_minimal : cover property (@(posedge i_clk) disable iff (!i_rst_n) ctu_word && ctu.minimal);
  cov_cu_64 : cover property (@(posedge i_clk) disable iff (!i_rst_n) cu_word && cu.log2_size_m3 == 2'd3);
  cov_cu_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cu_word && cu.log2_size_m3 == 2'd0 && !cu.part_nxn);
  cov_cu_nxn : cover property (@(posedge i_clk) disable iff (!i_rst_n) cu_word && cu.part_nxn);
  cov_cu_no_residual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      cu_word && cu.cbf_luma == '0 && cu.cbf_cb == '0 && cu.cbf_cr == '0);
  cov_qp_delta_negative :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cu_word && cu.qp_delta_coded && cu.qp_delta < 0);
  cov_qp_delta_positive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cu_word && cu.qp_delta_coded && cu.qp_delta > 0);
  cov_chroma_not_dm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cu_word && cu.chroma_pred_mode != 3'd4);
  cov_mode_rem :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cu_word && cu.prev_intra_luma_pred_flag[0] == 1'b0);
  cov_tu_skip : cover property (@(posedge i_clk) disable iff (!i_rst_n) tu_word && tu.ts);
  cov_tu_32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tu_word && tu.log2_size == 3'd5);
  cov_tu_scan_vertical : cover property (@(posedge i_clk) disable iff (!i_rst_n) tu_word && tu.scan_idx == 2'd2);

  // SAO
  cov_sao_band : cover property (@(posedge i_clk) disable iff (!i_rst_n) sao_take && i_sao.type_luma == 2'd1);
  cov_sao_edge_chroma :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sao_take && i_sao.type_chroma == 2'd2);
  cov_sao_merge_left : cover property (@(posedge i_clk) disable iff (!i_rst_n) sao_take && i_sao.merge_left);
  cov_sao_merge_up : cover property (@(posedge i_clk) disable iff (!i_rst_n) sao_take && i_sao.merge_up);
  for (genvar c = 0; c < 4; c++) begin : g_edge_class
    cov_sao_edge_class :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        sao_take && !i_sao.merge_left && !i_sao.merge_up && i_sao.type_luma == 2'd2 &&
        i_sao.eo_luma == 2'(c));
  end
endmodule
