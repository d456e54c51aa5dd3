// Types of the NAL packer
package jr_nal_pkg;

  typedef enum logic [2:0] {
    NAL_VPS   = 3'd0,
    NAL_SPS   = 3'd1,
    NAL_PPS   = 3'd2,
    NAL_SLICE = 3'd3,
    NAL_NONE  = 3'd4
  } jr_nal_kind_e;

  typedef enum logic [1:0] {
    CODE_U   = 2'd0,
    CODE_UE  = 2'd1,
    CODE_SE  = 2'd2,
    CODE_END = 2'd3
  } jr_field_code_e;

  // One header field: a fixed-length value or an Exp-Golomb code
  typedef struct packed {
    jr_field_code_e code;
    logic [5:0]     len;
    logic [31:0]    value;
  } jr_field_t;

  localparam int FIELD_STEP_W = 6;

  // The job fields that reach the headers
  typedef struct packed {
    logic                         fmt_p010;
    logic [jr_pkg::PIC_DIM_W-1:0] pic_w;
    logic [jr_pkg::PIC_DIM_W-1:0] pic_h;
    logic [jr_pkg::QP_W-1:0]      qp;
    logic [1:0]                   qg_depth;
    logic                         slice_bytes_set;
    logic                         deblock_dis;
    logic signed [3:0]            beta_offset_div2;
    logic signed [3:0]            tc_offset_div2;
    logic                         sao_luma;
    logic                         sao_chroma;
    logic signed [4:0]            cb_qp_offset;
    logic signed [4:0]            cr_qp_offset;
    logic                         sdh_en;
    logic                         ts_en;
  } jr_nal_cfg_t;

endpackage
