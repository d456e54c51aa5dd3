/* Jarosite-VENC register map */
#ifndef JR_VENC_REGS_H
#define JR_VENC_REGS_H

#define JR_ID_VALUE                 0x4A525643u

/* Block control and status */
#define JR_REG_ID                   0x000u
#define JR_REG_BUILD                0x004u
#define JR_REG_CTRL                 0x008u
#define JR_REG_STATUS               0x00Cu
#define JR_REG_IRQ_STATUS           0x010u
#define JR_REG_IRQ_ENABLE           0x014u
#define JR_REG_JOB_PUSH             0x018u
#define JR_REG_JOB_REFUSE           0x01Cu

/* Result FIFO head */
#define JR_REG_RESULT_BYTES         0x020u
#define JR_REG_RESULT_QP_SUM        0x024u
#define JR_REG_RESULT_FLAGS         0x028u
#define JR_REG_RESULT_OFFSET        0x02Cu
#define JR_REG_RESULT_POP           0x030u

/* Stream ring */
#define JR_REG_RING_BASE            0x040u
#define JR_REG_RING_SIZE            0x044u
#define JR_REG_RING_WPTR            0x048u
#define JR_REG_RING_RPTR            0x04Cu
#define JR_REG_RING_THRESH          0x050u

/* Job staging set, pushed by JOB_PUSH */
#define JR_REG_JOB_SRC_LUMA         0x100u
#define JR_REG_JOB_SRC_CHROMA       0x104u
#define JR_REG_JOB_SRC_STRIDE       0x108u
#define JR_REG_JOB_PIC_SIZE         0x10Cu
#define JR_REG_JOB_FORMAT           0x110u
#define JR_REG_JOB_REC_LUMA         0x114u
#define JR_REG_JOB_REC_CHROMA       0x118u
#define JR_REG_JOB_REC_STRIDE       0x11Cu
#define JR_REG_JOB_QP               0x120u
#define JR_REG_JOB_TARGET_BITS      0x124u
#define JR_REG_JOB_CAP_BITS         0x128u
#define JR_REG_JOB_SLICE            0x12Cu
#define JR_REG_JOB_LF               0x130u
#define JR_REG_JOB_CODING           0x134u
#define JR_REG_JOB_WORK_BUDGET      0x138u
#define JR_REG_JOB_UNIT_EN          0x13Cu
#define JR_REG_JOB_CODER_BUDGET     0x140u

/* BUILD fields */
#define JR_BUILD_BIT_DEPTH_SHIFT    0
#define JR_BUILD_BIT_DEPTH_MASK     0x0000000Fu
#define JR_BUILD_MAX_W64_SHIFT      8
#define JR_BUILD_MAX_W64_MASK       0x0000FF00u
#define JR_BUILD_RDO_CAND_SHIFT     16
#define JR_BUILD_RDO_CAND_MASK      0x000F0000u

/* CTRL fields */
#define JR_CTRL_ABORT               0x00000001u

/* STATUS fields */
#define JR_STATUS_BUSY              0x00000001u
#define JR_STATUS_ABORTING          0x00000002u
#define JR_STATUS_QUEUE_SHIFT       4
#define JR_STATUS_QUEUE_MASK        0x00000070u
#define JR_STATUS_RESULTS_SHIFT     8
#define JR_STATUS_RESULTS_MASK      0x00000700u

/* Interrupt bits (IRQ_STATUS, IRQ_ENABLE) */
#define JR_IRQ_FRAME_DONE           0x00000001u
#define JR_IRQ_QUEUE_SPACE          0x00000002u
#define JR_IRQ_RING_SPACE           0x00000004u
#define JR_IRQ_ERROR                0x00000008u
#define JR_IRQ_ABORT_DONE           0x00000010u

/* JOB_REFUSE reasons of the last refused push */
#define JR_REFUSE_FULL              0x00000001u
#define JR_REFUSE_ALIGN             0x00000002u
#define JR_REFUSE_SIZE              0x00000004u
#define JR_REFUSE_FORMAT            0x00000008u
#define JR_REFUSE_QP                0x00000010u
#define JR_REFUSE_UNIT_EN           0x00000020u
#define JR_REFUSE_RANGE             0x00000040u
#define JR_REFUSE_RING              0x00000080u

/* RESULT_FLAGS fields */
#define JR_RESULT_VALID             0x00000001u
#define JR_RESULT_ERR_READ          0x00000002u
#define JR_RESULT_ERR_WRITE         0x00000004u
#define JR_RESULT_ABORTED           0x00000008u
#define JR_RESULT_OVERSIZE_SEG      0x00000010u
#define JR_RESULT_TAG_SHIFT         8
#define JR_RESULT_TAG_MASK          0x00000300u
#define JR_RESULT_CTUS_SHIFT        16
#define JR_RESULT_CTUS_MASK         0x1FFF0000u

/* JOB_PIC_SIZE fields */
#define JR_PIC_WIDTH_SHIFT          0
#define JR_PIC_WIDTH_MASK           0x00001FFFu
#define JR_PIC_HEIGHT_SHIFT         16
#define JR_PIC_HEIGHT_MASK          0x1FFF0000u

/* JOB_FORMAT fields */
#define JR_FORMAT_P010              0x00000001u

/* JOB_REC_STRIDE fields */
#define JR_REC_STRIDE_MASK          0x0000FFFFu
#define JR_REC_ENABLE               0x80000000u

/* JOB_QP fields */
#define JR_QP_QP_SHIFT              0
#define JR_QP_QP_MASK               0x0000003Fu
#define JR_QP_QG_DEPTH_SHIFT        8
#define JR_QP_QG_DEPTH_MASK         0x00000300u
#define JR_QP_RC_ENABLE             0x00010000u
#define JR_QP_TWO_PASS_SHIFT        24
#define JR_QP_TWO_PASS_MASK         0x7F000000u

/* JOB_SLICE fields */
#define JR_SLICE_CTUS_SHIFT         0
#define JR_SLICE_CTUS_MASK          0x00000FFFu
#define JR_SLICE_BYTES_SHIFT        16
#define JR_SLICE_BYTES_MASK         0xFFFF0000u

/* JOB_LF fields */
#define JR_LF_DEBLOCK_DISABLE       0x00000001u
#define JR_LF_BETA_SHIFT            4
#define JR_LF_BETA_MASK             0x000000F0u
#define JR_LF_TC_SHIFT              8
#define JR_LF_TC_MASK               0x00000F00u
#define JR_LF_SAO_LUMA              0x00010000u
#define JR_LF_SAO_CHROMA            0x00020000u

/* JOB_CODING fields */
#define JR_CODING_SDH               0x00000001u
#define JR_CODING_TS                0x00000002u
#define JR_CODING_ROUGH_ONLY        0x00000004u
#define JR_CODING_CB_OFFSET_SHIFT   8
#define JR_CODING_CB_OFFSET_MASK    0x00001F00u
#define JR_CODING_CR_OFFSET_SHIFT   16
#define JR_CODING_CR_OFFSET_MASK    0x001F0000u
#define JR_CODING_QOFFSET_SHIFT     23
#define JR_CODING_QOFFSET_MASK      0xFF800000u

/* JOB_WORK_BUDGET fields */
#define JR_WORK_BUDGET_MASK         0x0000FFFFu

/* JOB_CODER_BUDGET fields */
#define JR_CODER_BUDGET_MASK        0x0000FFFFu

/* JOB_UNIT_EN: one bit per unit, in jr_pkg's unit order */
#define JR_UNIT_EN_ALL              0x000007FFu

#endif
