/* Ukiah-UFD readout block APB register map */
#ifndef UFD_RDO_REGS_H
#define UFD_RDO_REGS_H

/* Byte offsets */
#define UFD_RDO_ID                  0x00u
#define UFD_RDO_CTRL                0x04u
#define UFD_RDO_NEXT_EXP            0x08u
#define UFD_RDO_CODEWORDS           0x0Cu
#define UFD_RDO_STATUS              0x10u
#define UFD_RDO_FLAGS               0x14u
#define UFD_RDO_IRQ_ENABLE          0x18u
#define UFD_RDO_LOGICAL             0x1Cu
#define UFD_RDO_CAL_ADDR            0x20u
#define UFD_RDO_CAL_DATA            0x24u
#define UFD_RDO_SHOT_CTRL           0x28u
#define UFD_RDO_SHOT_STATUS         0x2Cu
#define UFD_RDO_SHOT_ADDR           0x30u
#define UFD_RDO_SHOT_IQ             0x34u
#define UFD_RDO_SHOT_STATE          0x38u
#define UFD_RDO_READOUTS            0x40u
#define UFD_RDO_RESULTS_0           0x44u
#define UFD_RDO_RESULTS_1           0x48u
#define UFD_RDO_RESULTS_LEAKED      0x4Cu
#define UFD_RDO_CODEWORDS_SENT      0x50u
#define UFD_RDO_FRAMING_ERRS        0x54u
#define UFD_RDO_SEQUENCE_ERRS       0x58u
#define UFD_RDO_PAIRING_ERRS        0x5Cu
#define UFD_RDO_STALL_CYCLES        0x60u
#define UFD_RDO_LOGICAL_RESULTS     0x64u

/* ID (RO) */
#define UFD_RDO_ID_VALUE            0x55465201u

/* CTRL (RW) */
#define UFD_RDO_CTRL_FEEDBACK_EN_SHIFT  0u
#define UFD_RDO_CTRL_FEEDBACK_EN_MASK   0x00000001u
#define UFD_RDO_CTRL_LEAK_VALUE_SHIFT   1u
#define UFD_RDO_CTRL_LEAK_VALUE_MASK    0x00000002u
#define UFD_RDO_CTRL_DECODER_EN_SHIFT   2u
#define UFD_RDO_CTRL_DECODER_EN_MASK    0x00000004u
#define UFD_RDO_CTRL_RESET              0x00000004u

/* NEXT_EXP (RW), sampled when the next experiment opens */
#define UFD_RDO_NEXT_EXP_BASIS_SHIFT    0u
#define UFD_RDO_NEXT_EXP_BASIS_MASK     0x00000001u
#define UFD_RDO_NEXT_EXP_MODE_SHIFT     1u
#define UFD_RDO_NEXT_EXP_MODE_MASK      0x00000002u
#define UFD_RDO_NEXT_EXP_RESET          0x00000000u
#define UFD_RDO_BASIS_X                 0u
#define UFD_RDO_BASIS_Z                 1u
#define UFD_RDO_MODE_RESET              0u
#define UFD_RDO_MODE_NO_RESET           1u

/* CODEWORDS (RW): one 4-bit codeword per kind and state, field (kind * 3 + state) */
#define UFD_RDO_CODEWORD_W              4u
#define UFD_RDO_CODEWORD_MASK           0x0000000Fu
#define UFD_RDO_CODEWORD_SHIFT(kind, state) (4u * (3u * (unsigned)(kind) + (unsigned)(state)))
#define UFD_RDO_CODEWORDS_MASK          0x00FFFFFFu
#define UFD_RDO_CODEWORDS_RESET         0x00000000u

/* Kinds and states */
#define UFD_RDO_KIND_MEASURE            0u
#define UFD_RDO_KIND_DATA               1u
#define UFD_RDO_STATE_0                 0u
#define UFD_RDO_STATE_1                 1u
#define UFD_RDO_STATE_LEAKED            2u
#define UFD_RDO_MEASURE_QUBITS          120u
#define UFD_RDO_DATA_QUBITS             121u

/* STATUS (RO) */
#define UFD_RDO_STATUS_OPEN_SHIFT       0u
#define UFD_RDO_STATUS_OPEN_MASK        0x00000001u
#define UFD_RDO_STATUS_BASIS_SHIFT      1u
#define UFD_RDO_STATUS_BASIS_MASK       0x00000002u
#define UFD_RDO_STATUS_MODE_SHIFT       2u
#define UFD_RDO_STATUS_MODE_MASK        0x00000004u
#define UFD_RDO_STATUS_RECEIVING_SHIFT  3u
#define UFD_RDO_STATUS_RECEIVING_MASK   0x00000008u
#define UFD_RDO_STATUS_PAIRS_OWED_SHIFT 8u
#define UFD_RDO_STATUS_PAIRS_OWED_MASK  0x00001F00u
#define UFD_RDO_STATUS_ROUNDS_BUFFERED_SHIFT 16u
#define UFD_RDO_STATUS_ROUNDS_BUFFERED_MASK  0x00030000u
#define UFD_RDO_STATUS_FLUSHING_SHIFT   20u
#define UFD_RDO_STATUS_FLUSHING_MASK    0x00100000u

/* FLAGS (W1C) and IRQ_ENABLE (RW) share one bit per event */
#define UFD_RDO_FLAG_FRAMING_SHIFT      0u
#define UFD_RDO_FLAG_FRAMING            0x00000001u
#define UFD_RDO_FLAG_SEQUENCE_SHIFT     1u
#define UFD_RDO_FLAG_SEQUENCE           0x00000002u
#define UFD_RDO_FLAG_PAIRING_SHIFT      2u
#define UFD_RDO_FLAG_PAIRING            0x00000004u
#define UFD_RDO_FLAG_DECODER_SHIFT      3u
#define UFD_RDO_FLAG_DECODER            0x00000008u
#define UFD_RDO_FLAG_LOGICAL_SHIFT      8u
#define UFD_RDO_FLAG_LOGICAL            0x00000100u
#define UFD_RDO_FLAG_ALL                0x0000010Fu
#define UFD_RDO_FLAGS_RESET             0x00000000u
#define UFD_RDO_IRQ_ENABLE_RESET        0x00000000u

/* LOGICAL (RO): the most recent logical result */
#define UFD_RDO_LOGICAL_OUTCOME_SHIFT   0u
#define UFD_RDO_LOGICAL_OUTCOME_MASK    0x00000001u
#define UFD_RDO_LOGICAL_RAW_SHIFT       1u
#define UFD_RDO_LOGICAL_RAW_MASK        0x00000002u
#define UFD_RDO_LOGICAL_BASIS_SHIFT     2u
#define UFD_RDO_LOGICAL_BASIS_MASK      0x00000004u
#define UFD_RDO_LOGICAL_OK_SHIFT        3u
#define UFD_RDO_LOGICAL_OK_MASK         0x00000008u
#define UFD_RDO_LOGICAL_EXPERIMENT_SHIFT 16u
#define UFD_RDO_LOGICAL_EXPERIMENT_MASK 0xFFFF0000u
#define UFD_RDO_LOGICAL_RESET           0x00000000u

/* CAL_ADDR (RW) selects the word that CAL_DATA reads and writes */
#define UFD_RDO_CAL_ADDR_WORD_SHIFT     0u
#define UFD_RDO_CAL_ADDR_WORD_MASK      0x00000003u
#define UFD_RDO_CAL_ADDR_QUBIT_SHIFT    2u
#define UFD_RDO_CAL_ADDR_QUBIT_MASK     0x000001FCu
#define UFD_RDO_CAL_ADDR_KIND_SHIFT     9u
#define UFD_RDO_CAL_ADDR_KIND_MASK      0x00000200u
#define UFD_RDO_CAL_ADDR_RESET          0x00000000u
#define UFD_RDO_CAL_ADDR_OF(kind, qubit, word) \
  (((unsigned)(kind) << 9) | ((unsigned)(qubit) << 2) | (unsigned)(word))

/* CAL_DATA words: writable bits, then fields */
#define UFD_RDO_CAL_WORD0_MASK          0x0FFF0FFFu
#define UFD_RDO_CAL_WORD1_MASK          0x0FFFFFFFu
#define UFD_RDO_CAL_WORD2_MASK          0x0FFF0FFFu
#define UFD_RDO_CAL_WORD3_MASK          0xFFFFFFFFu
#define UFD_RDO_CAL_A_SHIFT             0u
#define UFD_RDO_CAL_A_MASK              0x00000FFFu
#define UFD_RDO_CAL_B_SHIFT             16u
#define UFD_RDO_CAL_B_MASK              0x0FFF0000u
#define UFD_RDO_CAL_C_SHIFT             0u
#define UFD_RDO_CAL_C_MASK              0x0FFFFFFFu
#define UFD_RDO_CAL_LEAK_EN_SHIFT       28u
#define UFD_RDO_CAL_LEAK_EN_MASK        0x10000000u
#define UFD_RDO_CAL_FEEDBACK_EN_SHIFT(state) (29u + (unsigned)(state))
#define UFD_RDO_CAL_FEEDBACK_EN_MASK    0xE0000000u

/* SHOT_CTRL (RW); a write with ENABLE set clears the log and starts it again */
#define UFD_RDO_SHOT_CTRL_QUBIT_SHIFT   0u
#define UFD_RDO_SHOT_CTRL_QUBIT_MASK    0x0000007Fu
#define UFD_RDO_SHOT_CTRL_KIND_SHIFT    7u
#define UFD_RDO_SHOT_CTRL_KIND_MASK     0x00000080u
#define UFD_RDO_SHOT_CTRL_ENABLE_SHIFT  8u
#define UFD_RDO_SHOT_CTRL_ENABLE_MASK   0x00000100u
#define UFD_RDO_SHOT_CTRL_RESET         0x00000000u

/* SHOT_STATUS (RO), SHOT_ADDR (RW) and the logged entry */
#define UFD_RDO_SHOT_STATUS_LEVEL_SHIFT 0u
#define UFD_RDO_SHOT_STATUS_LEVEL_MASK  0x000001FFu
#define UFD_RDO_SHOT_DEPTH              256u
#define UFD_RDO_SHOT_ADDR_MASK          0x000000FFu
#define UFD_RDO_SHOT_ADDR_RESET         0x00000000u
#define UFD_RDO_SHOT_IQ_I_SHIFT         0u
#define UFD_RDO_SHOT_IQ_I_MASK          0x0000FFFFu
#define UFD_RDO_SHOT_IQ_Q_SHIFT         16u
#define UFD_RDO_SHOT_IQ_Q_MASK          0xFFFF0000u
#define UFD_RDO_SHOT_STATE_MASK         0x00000003u

/* Event counters: 32 bits, wrapping, cleared by a write of any value */
#define UFD_RDO_COUNTER_RESET           0x00000000u

#endif
