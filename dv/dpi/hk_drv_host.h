/*
 * Hickory-AXI testbench: what the driver test programs (hk_drv_prog.c) see of the simulation.
 * The register functions hand each access to the testbench, which performs it with its APB
 * requester and returns the read data; parameters come from the test, result words go back to
 * it. Implemented by hk_drv_bridge.cpp; the program runs in a thread of its own and never
 * touches simulator state.
 */
#ifndef HK_DRV_HOST_H
#define HK_DRV_HOST_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* hk_dev_t.read32 / write32 for the simulation (arg unused). */
uint32_t hk_host_read32(void *arg, uint32_t offset);
void hk_host_write32(void *arg, uint32_t offset, uint32_t value);

/* Parameter idx of the current step as the test set it (0 when not set). */
uint32_t hk_host_param(uint32_t idx);

/* Appends one word to the step's results. */
void hk_host_result(uint32_t value);

/* One step of the test program (hk_drv_prog.c): its return value is the step's result code. */
int hk_drv_prog_step(uint32_t step);

#ifdef __cplusplus
}
#endif

#endif /* HK_DRV_HOST_H */
