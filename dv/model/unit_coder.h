/* Coder of given CTU syntax, for the unit testbenches of jr_cabac */
#ifndef UNIT_CODER_H
#define UNIT_CODER_H

#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

/* Token kinds as the coder hands them to the NAL packer */
enum {
    UNIT_TOKEN_BYTE = 0,
    UNIT_TOKEN_SEGMENT_START = 1,
    UNIT_TOKEN_SEGMENT_END = 2,
    UNIT_TOKEN_FRAME_END = 3
};

typedef struct unit_token {
    int kind;
    int data;
    int dependent;
    int address;
} unit_token;

/* Feedback of one CTU. The contexts are in the model's layout. */
typedef struct unit_ctu_result {
    uint32_t bits;
    uint32_t bins;
    int cycles;
    int tree_cycles;
    int dependent_start;
    uint8_t contexts[NUM_CTX];
} unit_ctu_result;

typedef struct unit_coder {
    encoder enc;
    bit_writer header;
    int open_address;
    uint64_t open_shifts;
    uint64_t open_bins;
    unit_ctu_result *ctu;
    unit_token *tokens;
    int token_count;
    int token_capacity;
} unit_coder;

/* Geometry, slices and maps of a frame; the job's width, height, p010, qp, slice_ctus,
   slice_bytes, SAO flags, sign_hiding and transform_skip are used */
void unit_coder_start(unit_coder *coder, const jr_model_job *job);
void unit_coder_free(unit_coder *coder);

/* A CTU is given by unit_coder_begin_ctu, then its CUs in decoding order in enc.syntax,
   each placed with unit_coder_place_cu once its modes are set, and its SAO parameters in
   enc.sao[address] as the coder receives them */
void unit_coder_begin_ctu(unit_coder *coder, int address);
int16_t *unit_coder_levels(unit_coder *coder, int log2_size);
void unit_coder_place_cu(unit_coder *coder, const coding_unit *cu);
void unit_coder_mode_syntax(const unit_coder *coder, const coding_unit *cu, int part,
                            int *flag, int *mpm_index, int *remaining);
void unit_mode_syntax(const encoder *enc, const coding_unit *cu, int part, int *flag,
                      int *mpm_index, int *remaining);
void unit_coder_last_position(const transform_block *block, int *x, int *y);
void unit_coder_resolve_sao(unit_coder *coder);

/* Bound of the placed CTU as stage 2 writes it into REC_CTU (bits, after the 3/2 factor) */
int64_t unit_coder_bound(unit_coder *coder);

/* Codes the placed CTU, first deciding a dependent segment break before it from the
   open segment's size and the bound given */
void unit_coder_ctu(unit_coder *coder, int64_t bound);
void unit_coder_finish(unit_coder *coder);

/* Bypass bin that keeps the held run growing, or -1 when neither bin does */
int unit_coder_held_bypass(const cabac_coder *coder);
int unit_coder_held(const cabac_coder *coder);

/* Slice data bytes of a terminated segment, with the stop bit and alignment */
void unit_coder_flush(cabac_coder *coder, byte_buffer *out);

/* Contexts in the coder's layout, valMps in bit 6 and pStateIdx below it */
int unit_coder_hardware_state(int state);

#ifdef __cplusplus
}
#endif

#endif
