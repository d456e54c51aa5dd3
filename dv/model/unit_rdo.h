/* Decision and reconstruction pass on given levels, for the unit testbench of jr_rdo */
#ifndef UNIT_RDO_H
#define UNIT_RDO_H

#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

typedef struct unit_rdo {
    encoder enc;
} unit_rdo;

/* Planes, maps and allowances of a frame. Besides the geometry, the job's qp, qg_depth,
   rough_only, rdo_candidates, SAO flags, slice_bytes, sign_hiding and transform_skip are
   used. The caller sets enc.stimulus and keeps enc.slice_start up to date. */
void unit_rdo_start(unit_rdo *rdo, const jr_model_job *job);
void unit_rdo_free(unit_rdo *rdo);

/* One CTU, in order. The caller fills enc.rough (counts, candidates and best modes),
   enc.qg_qp and enc.estimate_contexts first. A minimal CTU is coded as rate control hands
   it over, without a decision pass. Afterwards enc.syntax holds the CUs in coding order. */
void unit_rdo_ctu(unit_rdo *rdo, int address, int minimal);

/* Bound of the last CTU as its REC_CTU word carries it (after the 3/2 factor), and its coder
   cycles without the SAO syntax */
int64_t unit_rdo_bound(const unit_rdo *rdo);
int unit_rdo_cycles(const unit_rdo *rdo);

/* Residual rate of one TB in Q15 bits at the given context states (model layout), 0 for a
   TB without levels */
uint64_t unit_rdo_rate(const uint8_t *contexts, int sign_hiding, int transform_skip_enabled,
                       const int16_t *levels, int log2_size, int component, int mode,
                       int transform_skip);

/* Context state from the coder's layout, valMps in bit 6 and pStateIdx below it */
int unit_rdo_model_state(int hardware_state);

#ifdef __cplusplus
}
#endif

#endif
