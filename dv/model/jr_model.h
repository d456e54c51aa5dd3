/* Jarosite-VENC transaction-level reference model, C interface */
#ifndef JR_MODEL_H
#define JR_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Job parameters, one field per job register field */
typedef struct jr_model_job {
    int width;
    int height;
    int p010;
    int qp;
    int qg_depth;
    int slice_ctus;
    int deblock_disable;
    int beta_offset_div2;
    int tc_offset_div2;
    int sao_luma;
    int sao_chroma;
    int sign_hiding;
    int transform_skip;
    int cb_qp_offset;
    int cr_qp_offset;
    int quant_offset;
    int rough_only;
    int rdo_candidates;
    /* Test hook standing in for rate control: QG QPs spread by up to
       this many steps around the frame QP in a fixed pattern */
    int qp_spread;
    /* Model only: 1 tries every luma mode with full RDO on reconstructed
       neighbours, the reference for rate comparisons; 2 tries only the
       rough candidates that way */
    int exhaustive;
    /* Rate control: JOB_QP RC_ENABLE and TWO_PASS, JOB_TARGET_BITS, JOB_CAP_BITS */
    int rc_enable;
    int two_pass_ctus;
    uint32_t target_bits;
    uint32_t cap_bits;
    /* Test hook in place of the SAO decision: N > 0 gives each CTU parameters from a
       fixed table of cases, starting at case N */
    int sao_pattern;
    /* Decision-pass options, whose defaults are the decision that the RTL makes: predict
       from the reconstruction of the same PU size inside the CTU (default 1), add the DM
       chroma cost to every split decision (2: the best of the five chroma modes, which
       the CU keeps), add those of the first 0 to 3 most probable modes that a candidate
       list lacks (default 1), and drop 64x64 candidates between quadrants */
    int same_depth;
    int split_chroma;
    int mpm_candidates;
    int drop64;
    /* Work limit, planned per CTU before its decision, against JOB_WORK_BUDGET
       (0 for the default); model only until the RTL follows */
    int work_limit;
    int work_budget;
    /* Transform-skip trial of a 4x4 PU when the job enables transform skip: 0 none,
       1 with the rough rank-1 candidate, 2 with every candidate; model only */
    int ts_trial;
    /* Hard bit allowance and coder allowance of the reconstruction pass, and the coder
       budget (0 for the default); model only until the RTL follows */
    int bit_allowance;
    int coder_allowance;
    int coder_budget;
    /* JOB_SLICE.BYTES, the byte limit of a slice segment (0 for none) */
    int slice_bytes;
    /* Model only, for measuring the decision's losses: the exhaustive search on
       same-depth references and with the rates of the lag-3 snapshot, the 64x64 CU
       evaluated exactly in the decision pass, and the weight of the mode bits in the
       rough cost in quarters (0 for the algorithm's weight of 4) */
    int search_same_depth;
    int search_snapshot;
    int exact64;
    int rough_weight;
    /* Model only: luma references of the decision pass outside the PU's own node of
       this log2 size (3 to 5, 0 for none) from the decided CUs instead of the level,
       for PUs and decisions up to the log2 size decided_top (0 for 5) */
    int decided_refs;
    int decided_top;
    /* No MPMs added to the 64x64 list (default 1, as the RTL does), and, model only,
       the decision pass's luma below-left references inside the CTU from source samples */
    int mpm_skip64;
    int source_below_left;
    /* Early termination applied in the decision: a stopped candidate keeps its partial
       cost. It never changes a decision, so the output equals that without it. */
    int early_stop;
    /* Model only, rough decision: mode bits of MPM 0, MPMs 1 and 2 and the other modes
       as three digits (0 for 236), the largest log2 PU size scored with 4x4 Hadamards
       (0 for none), unfiltered references, planar last in a list that lacks it, and
       angular modes next to a listed one passed over */
    int rough_bits;
    int rough_hadamard;
    int rough_unfiltered;
    int rough_planar;
    int rough_spread;
    /* Model only, fine decision: the split side of the 16x16 to 64x64 decisions and the
       NxN side weighed by 1 + N/256, the luma decisions' lambda in sixteenths (0 for 16),
       the mode of the rank-1 transform-skip trial (1 the lowest rough SAD cost of the 35
       modes, 2 the first MPM, 3 the lowest rough SAD cost of the PU's candidates), and
       where the rough list already holds the first MPM, the next rough mode (1) or the
       next MPM that it lacks (2) */
    int split_bias;
    int nxn_bias;
    int decision_lambda;
    int ts_choice;
    int mpm_fill;
} jr_model_job;

/* Source planes in the layout the block reads (NV12 or P010) */
typedef struct jr_model_source {
    const uint8_t *luma;
    const uint8_t *chroma;
    size_t luma_stride;
    size_t chroma_stride;
} jr_model_source;

/* Outputs, allocated by the model and released with jr_model_release.
   The reconstruction is written like the source, with a stride of
   width samples, luma plane first. */
typedef struct jr_model_result {
    uint8_t *stream;
    size_t stream_size;
    uint8_t *recon;
    size_t recon_size;
    char *records;
    size_t records_size;
    char *candidates;
    size_t candidates_size;
    uint32_t qp_sum;
    char *sao;
    size_t sao_size;
    char *work;
    size_t work_size;
    /* One line per slice segment, and whether one passed the byte limit */
    char *segments;
    size_t segments_size;
    int oversize_segment;
} jr_model_result;

void jr_model_defaults(jr_model_job *job);

/* Returns 0 on success, or a negative value for a job the block refuses */
int jr_model_check(const jr_model_job *job);

int jr_model_encode(const jr_model_job *job, const jr_model_source *source,
                    jr_model_result *result);

void jr_model_release(jr_model_result *result);

/* Flat form for DPI-C. job_fields holds the int fields of jr_model_job in
   declaration order (field_count of them, the rest take their defaults).
   The source is one packed frame, luma plane then chroma plane, with a
   stride of width samples. Returns 0, -1 to -9 for a refused job, or -10
   when a buffer is too small; the sizes are set in every case but refusal. */
int jr_model_encode_flat(const int *job_fields, int field_count, const uint8_t *source,
                         uint8_t *stream, int stream_capacity, int *stream_size,
                         uint8_t *recon, int recon_capacity, int *recon_size,
                         char *records, int records_capacity, int *records_size);

/* Rate control alone, for the unit testbench of jr_rc. One frame at a time in one global
   state, so not for concurrent use. jr_model_rc_frame starts a frame and returns its pass
   count. jr_model_rc_ctu gives the QP of each 16x16 block in z-order and returns the CTU QP,
   or -2 while a report it needs is missing. Reports may come in any order. */
int jr_model_rc_frame(int rc_enable, int qp, int qg_depth, int p010, int ctu_count,
                      int two_pass_ctus, uint32_t target_bits, uint32_t cap_bits);
int jr_model_rc_ctu(int pass1, int address, int slice_start, uint32_t satd_ctu,
                    const uint32_t *satd_qg, int *qg_qp);
void jr_model_rc_feedback(int pass1, int address, uint32_t bits);
int jr_model_rc_allowance(int p010);

/* Frame room of the same frame. jr_model_rc_room_frame gives the picture and the counts of
   the frame, jr_model_rc_bound each CTU's final bound from stage 2 (before the 3/2 factor),
   and jr_model_rc_room the allowance and minimal mark that jr_rc hands on with CTU address,
   or -2 while a report or bound it needs is missing. */
int jr_model_rc_room_frame(int width, int height, int sao_luma, int sao_chroma, int byte_limit,
                           int slice_ctus, uint32_t cap_bits, uint32_t parameter_bits);
void jr_model_rc_bound(int address, int64_t bound);
int jr_model_rc_room(int pass1, int address, uint32_t *allowance_bits, int *minimal);

/* Rough decision of one CTU alone, for the unit testbench of jr_rmd. The CTU's 64x64
   luma samples come row by row, replicated past the picture edge as the fetch does.
   above holds p[-1][-1] then p[0..127][-1], left holds p[-1][0..63], and left_best the
   rough best mode of each PU of the CTU to the left in PU order (NULL for none).
   Neighbours outside the picture or not yet coded are not read. */
typedef struct jr_model_rough_ctu {
    int width;
    int height;
    int bit_depth;
    int qp;
    int candidates;
    int ctu_x;
    int ctu_y;
    const uint16_t *samples;
    const uint16_t *above;
    const uint16_t *left;
    const int *left_best;
} jr_model_rough_ctu;

/* Candidate lists and best modes of the 341 PUs in PU order (256 4x4, 64 8x8, 16 16x16,
   4 32x32, then the 64x64), and the SATD sums that rate control reads */
typedef struct jr_model_rough_out {
    int modes[341][4];
    int best[341];
    uint32_t satd_ctu;
    uint32_t satd_qg[16];
} jr_model_rough_out;

/* Returns 0, or -1 for parameters out of range */
int jr_model_rough(const jr_model_rough_ctu *ctu, jr_model_rough_out *out);

#ifdef __cplusplus
}
#endif

#endif
