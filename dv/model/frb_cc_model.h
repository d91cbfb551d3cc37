/* Congestion-control engine reference model */

#ifndef FRB_CC_MODEL_H
#define FRB_CC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Every call reports one port event in the cycle it happens, counted by the
   engine's time counter. Grants are reported in the cycle they are taken on
   gr, with the cycle they first showed on gr_tvalid. The model holds events
   back and checks them in cycle order once every grant that could come
   before them has been reported, so a mismatch can be printed some cycles
   after the event that caused it. */

/* Port events */
void frb_cc_model_reset(void);
void frb_cc_model_doorbell(uint32_t cycle, uint32_t flow, uint32_t bytes);
void frb_cc_model_feedback(uint32_t cycle, uint32_t tdata);
void frb_cc_model_apb(uint32_t setup, uint32_t complete, int write, uint32_t addr,
                      uint32_t wdata, uint32_t wstrb, uint32_t prdata, int pslverr);
void frb_cc_model_grant(uint32_t shown, uint32_t w0, uint32_t w1, uint32_t w2, uint32_t w3);
void frb_cc_model_finish(uint32_t cycle, int drained);

/* Cycle reached with no other event, so that held checks can go ahead */
void frb_cc_model_cycle(uint32_t cycle);

/* Queries */
int frb_cc_model_errors(void);
int frb_cc_model_checks(void);
uint32_t frb_cc_model_expected_rate(uint32_t flow, uint32_t path, int target);

/* Unsent bytes of a flow with the events up to cycle applied, the least or
   the most over the doorbell histories that fit the grants seen */
uint32_t frb_cc_model_unsent(uint32_t flow, uint32_t cycle, int most);

/* Estimated cycles for a deficit of tokens to refill at a rate, by the reciprocal table */
uint32_t frb_cc_model_wait(uint32_t deficit, uint32_t rate);

/* Print mismatches as notes instead of errors, for the model's own test */
void frb_cc_model_print_errors(int on);

#ifdef __cplusplus
}
#endif

#endif
