/* Decision and reconstruction pass on given levels, for the unit testbench of jr_rdo */
#include <stdlib.h>
#include <string.h>
#include "unit_rdo.h"

void unit_rdo_start(unit_rdo *rdo, const jr_model_job *job)
{
    encoder *enc = &rdo->enc;

    memset(rdo, 0, sizeof(*rdo));
    unit_encoder_start(enc, job);

    int width = enc->ctb_columns * CTB_SIZE, height = enc->ctb_rows * CTB_SIZE;

    size_t blocks = (size_t)(width / 4) * (size_t)(height / 4);
    enc->mode_map = calloc(blocks, 1);
    enc->depth_map = calloc(blocks, 1);
    enc->qpy_map = calloc(blocks, 1);
    enc->tu_map = calloc(blocks, sizeof(int32_t));
    enc->slice_start = calloc((size_t)enc->ctb_count, sizeof(int));
    enc->sao = calloc((size_t)enc->ctb_count, sizeof(sao_params));
    enc->last_qpy = job->qp;
    allowance_frame_start(enc);
}

void unit_rdo_free(unit_rdo *rdo)
{
    encoder *enc = &rdo->enc;

    for (int c = 0; c < 3; c++) {
        free(enc->source[c].samples);
        free(enc->recon[c].samples);
    }
    free(enc->mode_map);
    free(enc->depth_map);
    free(enc->qpy_map);
    free(enc->tu_map);
    free(enc->slice_start);
    free(enc->sao);
    allowance_free(enc);
    memset(rdo, 0, sizeof(*rdo));
}

void unit_rdo_ctu(unit_rdo *rdo, int address, int minimal)
{
    encoder *enc = &rdo->enc;

    enc->ctu_address = address;
    enc->ctu_x = address % enc->ctb_columns;
    enc->ctu_y = address / enc->ctb_columns;
    if (enc->slice_start[address] == address)
        enc->last_qpy = enc->job.qp;
    memset(&enc->work, 0, sizeof(enc->work));

    if (minimal) {
        rough_only_decide(enc);
        allowance_ctu_start(enc);
        allowance_ctu_minimal(enc);
    } else {
        if (enc->job.rough_only)
            rough_only_decide(enc);
        else
            fine_decide(enc);
        allowance_ctu_start(enc);
        reconstruct_ctu(enc);
        allowance_ctu_finish(enc);
    }

    /* No bits are coded here, so only the cycle counts of this call are used */
    allowance_ctu_end(enc, 0);
}

int64_t unit_rdo_bound(const unit_rdo *rdo)
{
    return allowance_segment_bound(&rdo->enc);
}

int unit_rdo_cycles(const unit_rdo *rdo)
{
    return rdo->enc.allow.tree_cycles;
}

uint64_t unit_rdo_rate(const uint8_t *contexts, int sign_hiding, int transform_skip_enabled,
                       const int16_t *levels, int log2_size, int component, int mode,
                       int transform_skip)
{
    bin_sink sink = {.contexts = (uint8_t *)contexts, .estimate = 1};
    int coded = 0;

    for (int i = 0; i < 1 << (2 * log2_size); i++)
        coded |= levels[i] != 0;
    if (!coded)
        return 0;
    code_residual(&sink, levels, log2_size, component, scan_index_for(log2_size, component, mode),
                  sign_hiding, transform_skip_enabled, transform_skip);
    return sink.bits_q15;
}

int unit_rdo_model_state(int hardware_state)
{
    return ((hardware_state & 63) << 1) | ((hardware_state >> 6) & 1);
}
