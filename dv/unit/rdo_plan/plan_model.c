/* Expected work-limit plan of one CTU, from the reference model's planner */
#include <string.h>

/* The simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#include "model.h"

void plan_model(int rdo_candidates, int lim8_x, int lim8_y, const int *list32,
                const int *list64, const int *qp_differs, int transform_skip, int budget,
                int *cycles, int *steps, int *removed, int *mpm, int *rank, int *shared64_only)
{
    work_plan_input in;
    work_plan plan;

    memset(&in, 0, sizeof(in));
    in.rdo_candidates = rdo_candidates;
    in.width = 8 * lim8_x;
    in.height = 8 * lim8_y;
    for (int q = 0; q < 4; q++) {
        in.qp_differs[q] = qp_differs[q];
        for (int k = 0; k < rdo_candidates; k++)
            in.list32[q][k] = list32[q * MAX_CANDIDATES + k];
    }
    for (int k = 0; k < rdo_candidates; k++)
        in.list64[k] = list64[k];
    in.transform_skip = transform_skip;
    in.budget = budget;
    in.work_limit = 1;
    in.mpm_candidates = 1;

    plan_work_limit(&in, &plan);
    *cycles = plan.cycles;
    *steps = plan.steps;
    *removed = plan.removed;
    *mpm = plan.mpm;
    *rank = plan.rank;
    *shared64_only = plan.shared64_only;
}

#ifdef __cplusplus
}
#endif
