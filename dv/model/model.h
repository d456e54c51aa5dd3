/* Jarosite-VENC reference model, internal definitions */
#ifndef MODEL_H
#define MODEL_H

#include <stdint.h>
#include <stddef.h>
#include "jr_model.h"

enum {
    CTB_LOG2 = 6,
    CTB_SIZE = 64,
    PU_COUNT = 341,
    PU_64 = 340,
    MAX_CANDIDATES = 4,
    NUM_MODES = 35,
    NUM_CTX = 130,
    CTU_LEVELS = 6144
};

/* Context index map, the same as the hardware package */
enum {
    CTX_SAO_MERGE = 0,
    CTX_SAO_TYPE = 1,
    CTX_SPLIT_CU = 2,
    CTX_PART_MODE = 5,
    CTX_PREV_INTRA = 6,
    CTX_CHROMA_MODE = 7,
    CTX_CBF_LUMA = 8,
    CTX_CBF_CHROMA = 10,
    CTX_QP_DELTA = 14,
    CTX_TS_FLAG = 16,
    CTX_LAST_X = 18,
    CTX_LAST_Y = 36,
    CTX_CSBF = 54,
    CTX_SIG = 58,
    CTX_GT1 = 100,
    CTX_GT2 = 124
};

/* Sample sources for intra references */
enum reference_source {
    REFS_SOURCE,
    REFS_DECISION,
    REFS_RECON
};

/* Tables */
extern const uint8_t context_init_values[NUM_CTX];
extern const uint8_t range_lps[64][4];
extern const uint8_t next_state_lps[64];
extern const int intra_angle[NUM_MODES];
extern const int intra_inverse_angle[NUM_MODES];
extern const int quant_scale[6];
extern const int dequant_scale[6];
extern const int beta_table[52];
extern const int tc_table[54];
extern const int dst4[4][4];
extern int dct_coefficient(int size, int row, int column);
extern int chroma_qp_mapping(int qpi);
extern int lambda_q8(int qp, int bit_depth);
extern int sqrt_lambda_q8(int qp, int bit_depth);
extern uint32_t bits_q15(int state, int lps);

/* Scans of blocks up to 8x8, positions packed as y * size + x */
const uint8_t *scan_order(int log2_size, int scan_index);
void scan_tables_init(void);
int z_index(int x4, int y4);

/* Growable byte buffer */
typedef struct byte_buffer {
    uint8_t *data;
    size_t size;
    size_t capacity;
} byte_buffer;

void buffer_put(byte_buffer *buffer, uint8_t byte);
void buffer_append(byte_buffer *buffer, const void *data, size_t size);
void buffer_printf(byte_buffer *buffer, const char *format, ...)
    __attribute__((format(printf, 2, 3)));
void buffer_free(byte_buffer *buffer);

/* RBSP bit writer */
typedef struct bit_writer {
    byte_buffer bytes;
    uint32_t accumulator;
    int count;
} bit_writer;

void bits_put(bit_writer *writer, uint32_t value, int count);
void bits_ue(bit_writer *writer, uint32_t value);
void bits_se(bit_writer *writer, int value);
void bits_align_with_one(bit_writer *writer);
int bits_aligned(const bit_writer *writer);

/* Bits that the arithmetic coder puts out in a slice segment, one byte each, with the
   count of those that no carry can change any more */
typedef struct segment_bits {
    byte_buffer bits;
    size_t settled;
    size_t held;
} segment_bits;

/* Arithmetic coder */
typedef struct cabac_coder {
    uint32_t low;
    uint32_t range;
    int bits_left;
    int buffered_byte;
    int buffered_count;
    byte_buffer out;
    uint64_t regular_bins;
    uint64_t bypass_bins;
    segment_bits *track;
} cabac_coder;

void cabac_start(cabac_coder *coder);
void cabac_encode(cabac_coder *coder, uint8_t *state, int bin);
void cabac_bypass(cabac_coder *coder, int bin);
void cabac_terminate(cabac_coder *coder, int bin);
void cabac_finish(cabac_coder *coder);
void cabac_flush(cabac_coder *coder, bit_writer *writer);
void contexts_init(uint8_t *contexts, int qp);

/* A bin sink either codes bins or adds up their estimated cost
   from a frozen set of context states. */
typedef struct bin_sink {
    cabac_coder *coder;
    uint8_t *contexts;
    int estimate;
    uint64_t bits_q15;
    /* Bound sink of the allowances: largest cost per bin in 1/256 bit, and coder cycles */
    int bound;
    uint64_t bound_q8;
    int cycles;
    int bypass_run;
    int rides;
    /* Set while residual_coding runs, so that a sink can leave its bins out */
    int in_residual;
    int skip_residual;
} bin_sink;

void sink_bin(bin_sink *sink, int context, int bin);
void sink_bypass(bin_sink *sink, uint32_t value, int count);
void sink_bound_bin(bin_sink *sink, int context, int bin);
void sink_bound_bypass(bin_sink *sink, int count);
void sink_string_end(bin_sink *sink);

/* Coded syntax of one CTU */
typedef struct transform_block {
    int component;
    int log2_size;
    int x;
    int y;
    int cbf;
    int transform_skip;
    int scan_index;
    int nonzero;
    int16_t *levels;
} transform_block;

typedef struct coding_unit {
    int x;
    int y;
    int log2_size;
    int nxn;
    int luma_mode[4];
    int chroma_index;
    int chroma_mode;
    int qp;
    int qpy;
    int qp_delta_coded;
    int qp_delta;
    int qp_delta_tu;
    int luma_count;
    int chroma_count;
    transform_block luma[4];
    transform_block cb[4];
    transform_block cr[4];
} coding_unit;

typedef struct ctu_syntax {
    int cu_count;
    coding_unit cu[64];
    int levels_used;
    int16_t levels[CTU_LEVELS];
} ctu_syntax;

/* Decided partition and modes of one CTU */
typedef struct cu_decision {
    int x;
    int y;
    int log2_size;
    int nxn;
    int luma_mode[4];
    int transform_skip[4];
    int chroma_index;
} cu_decision;

typedef struct ctu_decision {
    int cu_count;
    cu_decision cu[64];
} ctu_decision;

/* Rough decision of one CTU */
typedef struct rough_result {
    int valid;
    int count[PU_COUNT];
    int mode[PU_COUNT][MAX_CANDIDATES];
    uint32_t cost[PU_COUNT][MAX_CANDIDATES];
    int best[PU_COUNT];
    int spare[PU_COUNT];
    int ts_mode[256];
    uint32_t sad_cost[256][NUM_MODES];
    uint32_t satd_ctu;
    uint32_t satd_qg[16];
} rough_result;

typedef struct plane {
    uint16_t *samples;
    int stride;
    int width;
    int height;
} plane;

/* SAO parameters of one CTU, with the merges resolved. Offsets are SaoOffsetVal[1..4]
   before the bit-depth shift. */
enum {
    SAO_OFF = 0,
    SAO_BAND = 1,
    SAO_EDGE = 2
};

typedef struct sao_component {
    int type;
    int eo_class;
    int band_position;
    int offset[4];
} sao_component;

typedef struct sao_params {
    int merge_left;
    int merge_up;
    sao_component component[3];
} sao_params;

/* Rate control of one frame, kept across its two passes */
typedef struct rate_control {
    int enabled;
    int qp;
    int qg_depth;
    int bit_depth;
    int ctu_count;
    uint32_t target;
    uint32_t cap;
    int two_pass;
    int pass;
    int slices;
    int first_slices;
    uint32_t satd_total;
    uint32_t *bits;
    uint32_t *first_bits;
    int *offset;
    uint8_t *reported;
    uint8_t *first_reported;
} rate_control;

int rc_log2(uint32_t x);
uint64_t cabac_shifts(const cabac_coder *coder);
void ratectl_init(rate_control *rc, const jr_model_job *job, int ctu_count);
void ratectl_free(rate_control *rc);
void ratectl_start_pass(rate_control *rc, int pass);
void ratectl_report(rate_control *rc, int first_pass, int address, uint64_t bits);
int ratectl_waiting(const rate_control *rc, int address);
int ratectl_ctu(rate_control *rc, int address, int slice_start, uint32_t satd_ctu,
                const uint32_t *satd_qg, int *qg_qp);
/* Decision-pass work of one CTU in 4x4 luma blocks, for the work report */
typedef struct work_count {
    int candidates;
    int blocks;
    int reuse64;
    int stopped;
    int dropped64;
    int changed64;
    int truncated64;
    int exempt64;
    int unexempt64;
    int spec_cus;
    int spec_nxn;
    int spec_small;
    int spec_large;
    int plan;
    int plan_steps;
    int plan_removed;
} work_count;

/* Hard bit and coder allowances: the current CTU's bound and cycle count, and the
   frame's final bounds, reserves and coded bits per CTU */
enum {
    DROP_LIMIT = 0,
    DROP_ROOM = 1,
    DROP_CODER = 2
};

typedef struct allowance {
    uint8_t contexts[NUM_CTX];
    uint8_t start_contexts[NUM_CTX];
    int start_qpy;
    int budget;
    int has_room;
    int64_t room;
    int minimal_first;
    int minimal;
    int64_t bound;
    int cycles;
    int64_t quadrant_charge[4];
    int quadrant_cycles[4];
    int next_quadrant;
    int flag_count[64];
    int flags[64][3][4];
    int groups_charged;
    int groups_released;
    int drops[3];
    int exact_cycles;
    int tree_cycles;
    uint64_t coded_bits;
    int64_t parameter_bits;
    int64_t *final_bound;
    int64_t *reserve;
} allowance;

/* What jr_rc knows of the frame when it forms a CTU's room */
typedef struct room_counts {
    int64_t cap;
    int64_t parameter_bits;
    int slices;
    int byte_limit;
    int ctb_count;
    const uint32_t *reported;
    const int64_t *final_bound;
    const int64_t *reserve;
} room_counts;

/* Whole encoder state for one job */
typedef struct encoder {
    jr_model_job job;
    int bit_depth;
    int width8;
    int height8;
    int ctb_columns;
    int ctb_rows;
    int ctb_count;
    int blocks_per_row;
    plane source[3];
    plane recon[3];
    plane filtered[3];

    uint8_t *mode_map;
    uint8_t *depth_map;
    int8_t *qpy_map;
    int32_t *tu_map;
    int *slice_start;
    uint8_t (*snapshots)[NUM_CTX];
    sao_params *sao;

    /* Same-depth decision: the CTU's plane of the level being decided per component
       (64 or 32 samples a row), and the luma size of the blocks written into it */
    const uint16_t *level_plane[3];
    int level_log2;

    /* Luma of the decided CUs, read outside the current PU's node of size
       1 << decided_log2 at (decided_x, decided_y) */
    const uint16_t *decided_plane;
    int decided_log2;
    int decided_x;
    int decided_y;

    /* Unit testbench of jr_rdo only: levels and SSE of every block in place of its
       prediction, transform and quantization (NULL in the picture loop) */
    struct block_result (*stimulus)(int component, int x, int y, int log2_size, int mode,
                                    int qpy, enum reference_source source, int16_t *levels);

    rough_result rough;
    rough_result rough_left;
    uint32_t rough_satd8[64][NUM_MODES];
    ctu_decision decision;
    work_count work;
    ctu_syntax syntax;
    int qg_qp[16];
    rate_control *rc;
    uint32_t qp_sum;
    allowance allow;

    cabac_coder coder;
    uint8_t contexts[NUM_CTX];
    uint8_t estimate_contexts[NUM_CTX];
    int last_qpy;

    int ctu_address;
    int ctu_x;
    int ctu_y;

    byte_buffer stream;
    byte_buffer records;
    byte_buffer candidates;
    byte_buffer sao_records;
    byte_buffer work_report;

    /* Slice segment being coded */
    int segment_address;
    int segment_ctus;
    int segment_dependent;
    segment_bits segment_track;
    int segment_count;
    int oversize_segment;
    byte_buffer segment_report;
} encoder;

/* Geometry helpers */
int block_available(const encoder *enc, int x_current, int y_current,
                    int x_neighbour, int y_neighbour, int use_slices);
int map_index(const encoder *enc, int x, int y);

/* Prediction */
void predict_block(const encoder *enc, int component, int x, int y,
                   int log2_size, int mode, enum reference_source source,
                   int x_current, int y_current, int32_t *prediction);
void build_references(const encoder *enc, int component, int x, int y,
                      int log2_size, enum reference_source source,
                      int x_current, int y_current, int32_t *references);
int reference_availability(const encoder *enc, int component, int x, int y,
                           int log2_size, enum reference_source source,
                           int x_current, int y_current, uint8_t *available);
void predict_from_references(const int32_t *references, int component,
                             int log2_size, int mode, int bit_depth,
                             int32_t *prediction);
void filter_references(const int32_t *references, int log2_size,
                       int bit_depth, int32_t *filtered, int *strong);
int mode_uses_filter(int mode, int log2_size);

/* Transform and quantization */
void forward_transform(const int32_t *residual, int log2_size, int use_dst,
                       int bit_depth, int64_t *coefficients);
void inverse_transform(const int32_t *coefficients, int log2_size, int use_dst,
                       int bit_depth, int32_t *residual);
void forward_transform_skip(const int32_t *residual, int log2_size, int bit_depth,
                            int64_t *coefficients);
void inverse_transform_skip(const int32_t *coefficients, int log2_size, int bit_depth,
                            int32_t *residual);
int quantize(const int64_t *coefficients, int log2_size, int qp, int bit_depth,
             int quant_offset, int sign_hiding, int scan_index, int16_t *levels);
void dequantize(const int16_t *levels, int log2_size, int qp, int bit_depth,
                int32_t *coefficients);
int component_qp(const encoder *enc, int qpy, int component);

/* Residual path of one block: returns the number of nonzero levels */
typedef struct block_result {
    int nonzero;
    uint64_t sse;
} block_result;

block_result code_block(const encoder *enc, int component, int x, int y,
                        int log2_size, int mode, int qp,
                        enum reference_source source, int x_current,
                        int y_current, int scan_index, int transform_skip,
                        int16_t *levels, uint16_t *recon_out, int recon_stride);

/* The same at luma QP qpy, from the stimulus when the encoder has one */
block_result code_block_qpy(const encoder *enc, int component, int x, int y,
                            int log2_size, int mode, int qpy,
                            enum reference_source source, int x_current,
                            int y_current, int scan_index, int transform_skip,
                            int16_t *levels, uint16_t *recon_out, int recon_stride);

int scan_index_for(int log2_size, int component, int mode);
int chroma_mode_from(int chroma_index, int luma_mode);

/* Syntax */
void code_residual(bin_sink *sink, const int16_t *levels, int log2_size,
                   int component, int scan_index, int sign_hiding,
                   int transform_skip_enabled, int transform_skip);
void mpm_list(int left, int above, int *list);
void code_luma_mode(bin_sink *sink, int mode, const int *list);
void code_chroma_index(bin_sink *sink, int chroma_index);
void code_ctu(encoder *enc, bin_sink *sink);
void code_coding_unit(const encoder *enc, bin_sink *sink, const coding_unit *cu);
int neighbour_mode(const encoder *enc, int x, int y, int x_neighbour,
                   int y_neighbour);
int split_flag_context(const encoder *enc, int x, int y, int depth);

/* Decisions */
int intended_qp(const encoder *enc, int x, int y);
void rough_decide(encoder *enc);
void rough_only_decide(encoder *enc);
void plan_minimal_ctu(encoder *enc);
void fine_decide(encoder *enc);
void exhaustive_decide(encoder *enc);

/* Work limit of one CTU, from what is known before its decision starts */
typedef struct work_plan_input {
    int rdo_candidates;
    int width;
    int height;
    int list32[4][MAX_CANDIDATES];
    int list64[MAX_CANDIDATES];
    int qp_differs[4];
    int transform_skip;
    int budget;
    int work_limit;
    /* MPMs that each PU's list may gain, and whether the 64x64 list gains them too */
    int mpm_candidates;
    int mpm64;
} work_plan_input;

typedef struct work_plan {
    int mpm;
    int rank;
    int shared64_only;
    int cycles;
    int steps;
    int removed;
} work_plan;

void plan_work_limit(const work_plan_input *in, work_plan *plan);

/* Rate estimates from the frozen context states */
uint64_t bin_bits(const encoder *enc, int context, int bin);
uint64_t residual_bits(const encoder *enc, const int16_t *levels, int log2_size, int component,
                       int scan_index);
uint64_t mode_bits(const encoder *enc, int mode, const int *list);
int64_t rate_cost(int lambda, uint64_t bits);
int64_t trial_cost(int lambda, uint64_t sse, uint64_t bits);
/* Appends the first 'added' most probable modes that a candidate list lacks */
int add_missing_mpms(int *modes, int count, const int *mpm, int added);
void reconstruct_ctu(encoder *enc);

/* Allowances */
void allowance_frame_start(encoder *enc);
void allowance_free(encoder *enc);
int64_t room_of_ctu(const room_counts *counts, int k);
int64_t allowance_of_room(int64_t limit, int has_room, int64_t room);
int allowance_room(encoder *enc);
void allowance_ctu_start(encoder *enc);
void allowance_cu_start(encoder *enc, const cu_decision *cu);
void allowance_cu_end(encoder *enc, int index, const coding_unit *cu);
void allowance_ctu_finish(encoder *enc);
void allowance_ctu_minimal(encoder *enc);
int allowance_block(encoder *enc, transform_block *block, int mode, int x_current,
                    int y_current, int nonzero);
void allowance_ctu_end(encoder *enc, uint64_t coded_bits);
void allowance_record(encoder *enc);
int64_t allowance_segment_bound(const encoder *enc);

/* Size after emulation prevention of a slice header followed by slice data */
size_t escaped_size(const byte_buffer *header, const uint8_t *data, size_t size);

/* Job and picture geometry of an encoder */
void encoder_geometry(encoder *enc, const jr_model_job *job);
void plane_alloc(plane *target, int width, int height);
void unit_encoder_start(encoder *enc, const jr_model_job *job);

/* Slice segments */
void write_slice_header(const encoder *enc, bit_writer *bits, int address, int dependent);
int64_t segment_bytes(const encoder *enc, const bit_writer *slice);

/* Loop filter */
void deblock_ctu(encoder *enc, plane *planes, int address);
void loop_filter_ctu(encoder *enc);
void loop_filter_finish(encoder *enc);

/* SAO */
int sao_offset_limit(int bit_depth);
int sao_component_enabled(const encoder *enc, int component);
int sao_merge_left_allowed(const encoder *enc, int address);
int sao_merge_up_allowed(const encoder *enc, int address);
void sao_resolve(const encoder *enc, int address, sao_params *params);
void code_sao_params(const encoder *enc, bin_sink *sink, int address, const sao_params *params);
void code_sao(const encoder *enc, bin_sink *sink);
void record_sao(encoder *enc);
int sao_edge_category(int sample, int first, int second);
int sao_band_category(const sao_component *component, int sample, int bit_depth);

#endif
