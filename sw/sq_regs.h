#ifndef SQ_REGS_H
#define SQ_REGS_H

/* register offsets on the APB interface */
#define SQ_REG_ID 0x000u
#define SQ_REG_CTRL 0x004u
#define SQ_REG_STATUS 0x008u
#define SQ_REG_IRQ_STATUS 0x00cu
#define SQ_REG_IRQ_ENABLE 0x010u
#define SQ_REG_RING_BASE_LO 0x014u
#define SQ_REG_RING_BASE_HI 0x018u
#define SQ_REG_RING_SIZE 0x01cu
#define SQ_REG_RING_HEAD 0x020u
#define SQ_REG_RING_TAIL 0x024u
#define SQ_REG_SLOT_LEN 0x028u
#define SQ_REG_PIVOT_THRESH 0x02cu
#define SQ_REG_RETRY_LOAD 0x030u
#define SQ_REG_MMSE_FLOOR 0x034u
#define SQ_REG_REF_FLOOR 0x038u
#define SQ_REG_RETRY_MAX 0x03cu
#define SQ_REG_LAST_TAG 0x040u
#define SQ_REG_LAST_STATUS 0x044u
#define SQ_REG_ERR_CODE 0x048u
#define SQ_REG_ERR_ADDR_LO 0x04cu
#define SQ_REG_ERR_ADDR_HI 0x050u
#define SQ_REG_JOB_CYCLES 0x060u

/* running counters, 32 bits each, wrapping */
#define SQ_REG_CNT_BASE 0x080u
#define SQ_REG_CNT_END 0x0fcu
#define SQ_REG_CNT_JOB 0x080u
#define SQ_REG_CNT_GRAM 0x084u
#define SQ_REG_CNT_FILTER 0x088u
#define SQ_REG_CNT_DETECT 0x08cu
#define SQ_REG_CNT_DL_GRAM 0x090u
#define SQ_REG_CNT_DL_FILTER 0x094u
#define SQ_REG_CNT_PRECODE 0x098u
#define SQ_REG_CNT_ARRAY_IDLE 0x09cu
#define SQ_REG_CNT_GJ_BUSY 0x0a0u
#define SQ_REG_CNT_RETRY 0x0a4u
#define SQ_REG_CNT_STARVED 0x0a8u
#define SQ_REG_CNT_BACKPRESSURE 0x0acu
#define SQ_CNT_COUNT 12u

/* reset values */
#define SQ_ID_VALUE 0x53510100u
#define SQ_STATUS_RESET 0x00000001u
#define SQ_SLOT_LEN_RESET 184320u
#define SQ_PIVOT_THRESH_RESET 0x33800000u
#define SQ_RETRY_LOAD_RESET 0x3c000000u
#define SQ_MMSE_FLOOR_RESET 0x35800000u
#define SQ_REF_FLOOR_RESET 0x2f800000u
#define SQ_RETRY_MAX_RESET 511u

/* CTRL */
#define SQ_CTRL_ENABLE_SHIFT 0u
#define SQ_CTRL_ENABLE 0x00000001u
#define SQ_CTRL_ABORT_SHIFT 1u
#define SQ_CTRL_ABORT 0x00000002u

/* STATUS */
#define SQ_STATUS_IDLE_SHIFT 0u
#define SQ_STATUS_IDLE 0x00000001u
#define SQ_STATUS_BUSY_SHIFT 1u
#define SQ_STATUS_BUSY 0x00000002u
#define SQ_STATUS_HALTED_SHIFT 2u
#define SQ_STATUS_HALTED 0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define SQ_IRQ_DONE_SHIFT 0u
#define SQ_IRQ_DONE 0x00000001u
#define SQ_IRQ_FAIL_SHIFT 1u
#define SQ_IRQ_FAIL 0x00000002u
#define SQ_IRQ_HALT_SHIFT 2u
#define SQ_IRQ_HALT 0x00000004u
#define SQ_IRQ_MASK 0x00000007u

/* ring registers */
#define SQ_RING_BASE_LO_MASK 0xffffffc0u
#define SQ_RING_SIZE_MASK 0x0000001fu
#define SQ_RING_SIZE_MAX 15u
#define SQ_RING_HEAD_MASK 0x0000ffffu
#define SQ_RING_TAIL_MASK 0x0000ffffu

/* RETRY_MAX */
#define SQ_RETRY_MAX_MASK 0x000001ffu

/* ERR_CODE */
#define SQ_ERR_CHAN_SHIFT 0u
#define SQ_ERR_CHAN_MASK 0x0000000fu
#define SQ_ERR_RESP_SHIFT 4u
#define SQ_ERR_RESP_MASK 0x00000030u

/* error channels */
#define SQ_CH_NONE 0u
#define SQ_CH_CHAN_READ 1u
#define SQ_CH_SMP_READ 2u
#define SQ_CH_SMP_WRITE 3u
#define SQ_CH_REC_WRITE 4u
#define SQ_CH_DESC_READ 5u
#define SQ_CH_DESC_WRITE 6u

/* AXI responses */
#define SQ_RESP_OKAY 0u
#define SQ_RESP_SLVERR 2u
#define SQ_RESP_DECERR 3u

/* descriptor layout, byte offsets */
#define SQ_DESC_BYTES 64u
#define SQ_DESC_ALIGN 64u
#define SQ_DESC_CTRL 0x00u
#define SQ_DESC_RANGE 0x04u
#define SQ_DESC_NOISE 0x08u
#define SQ_DESC_TAG 0x0cu
#define SQ_DESC_H 0x10u
#define SQ_DESC_IN 0x18u
#define SQ_DESC_OUT 0x20u
#define SQ_DESC_REC 0x28u
#define SQ_DESC_ANT_SYM_STRIDE 0x30u
#define SQ_DESC_ANT_PLANE_STRIDE 0x34u
#define SQ_DESC_LAY_SYM_STRIDE 0x38u
#define SQ_DESC_STATUS 0x3cu

/* descriptor ctrl word */
#define SQ_DESC_DIR_SHIFT 0u
#define SQ_DESC_DIR_MASK 0x00000001u
#define SQ_DESC_MODE_SHIFT 1u
#define SQ_DESC_MODE_MASK 0x00000006u
#define SQ_DESC_ANT_SHIFT 4u
#define SQ_DESC_ANT_MASK 0x000007f0u
#define SQ_DESC_LAYERS_SHIFT 11u
#define SQ_DESC_LAYERS_MASK 0x0000f800u
#define SQ_DESC_GROUP_SHIFT 16u
#define SQ_DESC_GROUP_MASK 0x00070000u
#define SQ_DESC_SYMBOLS_SHIFT 20u
#define SQ_DESC_SYMBOLS_MASK 0x00f00000u
#define SQ_DESC_SLOT_SHIFT 24u
#define SQ_DESC_SLOT_MASK 0xff000000u
#define SQ_DESC_CTRL_RESERVED 0x00080008u

#define SQ_DIR_UL 0u
#define SQ_DIR_DL 1u
#define SQ_MODE_MMSE 0u
#define SQ_MODE_ZF 1u
#define SQ_MODE_RZF 2u

/* descriptor range word */
#define SQ_DESC_FIRST_SHIFT 0u
#define SQ_DESC_FIRST_MASK 0x000001ffu
#define SQ_DESC_LAST_SHIFT 16u
#define SQ_DESC_LAST_MASK 0x01ff0000u
#define SQ_DESC_RANGE_RESERVED 0xfe00fe00u

/* descriptor status word */
#define SQ_DSTAT_CODE_SHIFT 0u
#define SQ_DSTAT_CODE_MASK 0x000000ffu
#define SQ_DSTAT_CAUSE_SHIFT 8u
#define SQ_DSTAT_CAUSE_MASK 0x0000ff00u
#define SQ_DSTAT_GROUPS_SHIFT 16u
#define SQ_DSTAT_GROUPS_MASK 0x01ff0000u

/* status codes, in the status word and in records */
#define SQ_STATUS_PENDING 0u
#define SQ_STATUS_DONE 1u
#define SQ_STATUS_INVALID 2u
#define SQ_STATUS_REFUSED 3u
#define SQ_STATUS_BUS_ERROR 4u
#define SQ_STATUS_ABORTED 5u

/* failed field checks, bits 15:8 of an INVALID status word */
#define SQ_INV_ANT 0x00000100u
#define SQ_INV_LAYERS 0x00000200u
#define SQ_INV_RANGE 0x00000400u
#define SQ_INV_GROUP 0x00000800u
#define SQ_INV_SYMBOLS 0x00001000u
#define SQ_INV_ALIGN 0x00002000u
#define SQ_INV_NOISE 0x00004000u
#define SQ_INV_MODE 0x00008000u

/* record flags, bits 31:24 of a record and 15:8 of a DONE, BUS_ERROR or ABORTED status word */
#define SQ_FLAG_RETRIED 0x01u
#define SQ_FLAG_SINGULAR 0x02u
#define SQ_FLAG_REF_FLOOR 0x04u
#define SQ_FLAG_LAYER_FLOOR 0x08u
#define SQ_FLAG_SINR_SAT 0x10u
#define SQ_FLAG_RETRY_DENIED 0x20u

/* group record layout, byte offsets */
#define SQ_REC_BYTES 128u
#define SQ_REC_INFO 0x00u
#define SQ_REC_LAMBDA 0x04u
#define SQ_REC_TAG 0x08u
#define SQ_REC_FLOOR_MASK 0x0cu
#define SQ_REC_SHIFT 0x10u
#define SQ_REC_VALUES 0x40u
#define SQ_REC_GROUP_SHIFT 0u
#define SQ_REC_GROUP_MASK 0x0000ffffu
#define SQ_REC_STATUS_SHIFT 16u
#define SQ_REC_STATUS_MASK 0x00ff0000u
#define SQ_REC_FLAGS_SHIFT 24u
#define SQ_REC_FLAGS_MASK 0xff000000u

/* admission refuses when 10 * sum > 9 * SLOT_LEN */
#define SQ_ADMIT_NUM 9u
#define SQ_ADMIT_DEN 10u

#endif
