/* Shared declarations between the readout model's own C files */
#ifndef UFD_RDO_MODEL_INT_H
#define UFD_RDO_MODEL_INT_H

#include <stdint.h>

#include "ufd_rdo_model.h"

#define RDO_CAL_WORDS 4
#define RDO_LANES 4
#define RDO_STABILIZERS 60
#define RDO_MEASURE_GROUPS 30
#define RDO_DATA_GROUPS 31

/* Calibration word fields */
#define RDO_CAL_LEAK_EN_BIT 28
#define RDO_CAL_FEEDBACK_EN_BIT 29

/* Round TUSER marks */
#define RDO_MARK_FIRST 1
#define RDO_MARK_FINAL 2

/* Pairing entries waiting for a trailer, oldest at index 0 */
int rdo_model_pair_count(void);
int rdo_model_pair_peek(int index, int *basis, int *has_parity, int *parity, int *rounds);

#endif
