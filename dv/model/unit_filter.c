/* Loop filter of a given reconstruction, for the unit testbench of jr_lf */
#include <stdlib.h>
#include <string.h>
#include "unit_filter.h"

void unit_filter_start(unit_filter *filter, const jr_model_job *job)
{
    encoder *enc = &filter->enc;

    memset(filter, 0, sizeof(*filter));
    unit_encoder_start(enc, job);

    int width = enc->ctb_columns * CTB_SIZE, height = enc->ctb_rows * CTB_SIZE;
    for (int c = 0; c < 3; c++) {
        int shift = c ? 1 : 0;
        plane_alloc(&enc->filtered[c], width >> shift, height >> shift);
        plane_alloc(&filter->deblocked[c], width >> shift, height >> shift);
    }
    size_t blocks = (size_t)(width / 4) * (size_t)(height / 4);
    enc->qpy_map = calloc(blocks, 1);
    enc->tu_map = calloc(blocks, sizeof(int32_t));
    enc->slice_start = calloc((size_t)enc->ctb_count, sizeof(int));
    enc->sao = calloc((size_t)enc->ctb_count, sizeof(sao_params));
    for (int i = 0; i < enc->ctb_count; i++)
        enc->slice_start[i] = job->slice_ctus ? (i / job->slice_ctus) * job->slice_ctus : 0;
}

void unit_filter_free(unit_filter *filter)
{
    encoder *enc = &filter->enc;

    for (int c = 0; c < 3; c++) {
        free(enc->source[c].samples);
        free(enc->recon[c].samples);
        free(enc->filtered[c].samples);
        free(filter->deblocked[c].samples);
    }
    free(enc->qpy_map);
    free(enc->tu_map);
    free(enc->slice_start);
    free(enc->sao);
    memset(filter, 0, sizeof(*filter));
}

void unit_filter_run(unit_filter *filter, const uint8_t *minimal)
{
    encoder *enc = &filter->enc;

    for (int address = 0; address < enc->ctb_count; address++) {
        enc->ctu_address = address;
        enc->ctu_x = address % enc->ctb_columns;
        enc->ctu_y = address / enc->ctb_columns;
        enc->allow.minimal = minimal ? minimal[address] : 0;
        loop_filter_ctu(enc);
    }
    enc->allow.minimal = 0;
    for (int c = 0; c < 3; c++)
        memcpy(filter->deblocked[c].samples, enc->filtered[c].samples,
               (size_t)enc->filtered[c].stride * (size_t)enc->filtered[c].height * sizeof(uint16_t));
    loop_filter_finish(enc);
}
