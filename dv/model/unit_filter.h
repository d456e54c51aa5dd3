/* Loop filter of a given reconstruction, for the unit testbench of jr_lf */
#ifndef UNIT_FILTER_H
#define UNIT_FILTER_H

#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

typedef struct unit_filter {
    encoder enc;
    plane deblocked[3];
} unit_filter;

/* Planes and maps of a frame; the job's width, height, p010, deblocking and chroma QP
   offsets, SAO flags and slice_ctus are used. The caller fills enc.recon, enc.source (edge-replicated
   up to the CTU grid), enc.qpy_map and enc.tu_map, which holds one number per TU. */
void unit_filter_start(unit_filter *filter, const jr_model_job *job);
void unit_filter_free(unit_filter *filter);

/* Deblocking, SAO statistics and decision CTU by CTU, then SAO on the whole picture. A CTU
   marked minimal keeps SAO off. Afterwards enc.recon holds the written picture, deblocked
   the picture before SAO, and enc.sao the parameters of every CTU. */
void unit_filter_run(unit_filter *filter, const uint8_t *minimal);

#ifdef __cplusplus
}
#endif

#endif
