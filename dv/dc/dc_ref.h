// Stage 3 reference of the D&C testbench
#ifndef DC_REF_H
#define DC_REF_H

#include <stdint.h>

#define DC_REF_K_MAX 32

#ifdef __cplusplus
extern "C" {
#endif

// Lambda has kmax entries, qd is kmax x kmax row-major
void dc_ref_stage(int k, int kmax, int iters, const uint32_t *d, const uint32_t *e, uint32_t *lambda,
                  uint32_t *qd, int *ndefl);

#ifdef __cplusplus
}
#endif

#endif
