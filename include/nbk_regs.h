/* Nobeoka-ROC registers as seen from the controller */
#ifndef NBK_REGS_H
#define NBK_REGS_H

#define NBK_ADDR_W 8u
#define NBK_REG_W 32u

/* Chip registers */
#define NBK_REG_ID_CODE 0x00u
#define NBK_REG_CHIP_ID 0x01u
#define NBK_REG_MODE 0x02u
#define NBK_REG_ACTION 0x03u
#define NBK_REG_ROUTE 0x04u
#define NBK_REG_COMMAND_MASK 0x05u
#define NBK_REG_CMD_ENABLE 0x06u
#define NBK_REG_PORT_MODE 0x07u
#define NBK_REG_PORT_TEST_TIME 0x08u
#define NBK_REG_LINK_RESET 0x09u
#define NBK_REG_WEIGHT 0x0Au
#define NBK_REG_HOP_LIMIT 0x0Bu
#define NBK_REG_LOCK_CFG 0x0Cu
#define NBK_REG_HORIZON 0x0Du
#define NBK_REG_LATENCY 0x0Eu
#define NBK_REG_PRE 0x0Fu
#define NBK_REG_POST 0x10u
#define NBK_REG_HOLDOFF 0x11u
#define NBK_REG_SAMPLES 0x12u
#define NBK_REG_CONV_TIMEOUT 0x13u
#define NBK_REG_PERIOD 0x14u
#define NBK_REG_INJ_TIME 0x15u
#define NBK_REG_INJ_CODE 0x16u
#define NBK_REG_INJ_MASK_LO 0x17u
#define NBK_REG_INJ_MASK_HI 0x18u
#define NBK_REG_CH_ENABLE_LO 0x19u
#define NBK_REG_CH_ENABLE_HI 0x1Au
#define NBK_REG_TEST_PULSE 0x1Bu
#define NBK_REG_RUN_ROOM 0x1Cu
#define NBK_REG_STATUS 0x1Du
#define NBK_REG_TIME 0x1Eu
#define NBK_REG_SCRATCH 0x1Fu
#define NBK_REG_TRIM_BASE 0x20u
#define NBK_REG_CH_SELECT 0x28u
#define NBK_REG_CH_HITS 0x29u
#define NBK_REG_CH_DROPS 0x2Au
#define NBK_REG_CH_TIMEOUTS 0x2Bu
#define NBK_REG_CH_LATE_DONE 0x2Cu
#define NBK_REG_BUF_DROPS 0x30u
#define NBK_REG_TRIG_ACCEPTED 0x31u
#define NBK_REG_TRIG_LATE 0x32u
#define NBK_REG_TRIG_BUSY 0x33u
#define NBK_REG_TRIG_MISSED 0x34u
#define NBK_REG_SYNC_COUNT 0x35u
#define NBK_REG_STALE 0x36u
#define NBK_REG_LAST_DELTA 0x37u
#define NBK_REG_HOLD_REFUSED 0x38u
#define NBK_REG_SYNC_BASE 0x39u

/* Trim registers, 8 channels of 4 bits each */
#define NBK_REG_TRIM(channel) (NBK_REG_TRIM_BASE + ((channel) >> 3))

/* Port registers, 16 for each port (north 0, east 1, south 2, west 3) */
#define NBK_REG_PORT_BASE 0x40u
#define NBK_PORT_REG_STRIDE 16u
#define NBK_REG_PORT(port, offset) (NBK_REG_PORT_BASE + (port) * NBK_PORT_REG_STRIDE + (offset))

#define NBK_PREG_CODE_ERR 0x0u
#define NBK_PREG_DISP_ERR 0x1u
#define NBK_PREG_CRC_ERR 0x2u
#define NBK_PREG_FIELD_ERR 0x3u
#define NBK_PREG_PRBS_ERR 0x4u
#define NBK_PREG_PKT_IN 0x5u
#define NBK_PREG_PKT_OUT 0x6u
#define NBK_PREG_XOFF_TIME 0x7u
#define NBK_PREG_DELAY 0x8u
#define NBK_PREG_DRIFT 0x9u
#define NBK_PREG_FIFO_OVERFLOW 0xAu
#define NBK_PREG_HOP_KILL 0xBu
#define NBK_PREG_LOCK_LOSS 0xCu
#define NBK_PREG_ABORT 0xDu
#define NBK_PREG_FIFO_LEVEL 0xEu
#define NBK_PREG_KCHAR_OUT 0xFu

/* DELAY fields */
#define NBK_DELAY_ASYM 16u
#define NBK_DELAY_VALID 17u
#define NBK_DELAY_STALE 18u
#define NBK_DELAY_ASYM_MASK 0x00010000u
#define NBK_DELAY_VALID_MASK 0x00020000u
#define NBK_DELAY_STALE_MASK 0x00040000u

/* Fine-time registers and fields */
#define NBK_REG_FINE_SELECT 0x3Au
#define NBK_REG_FINE_COUNT_BASE 0x3Cu
#define NBK_REG_FINE_COUNT(q) (NBK_REG_FINE_COUNT_BASE + (q))

#define NBK_MODE_FINE 6u
#define NBK_MODE_FINE_ACTIVE 7u
#define NBK_MODE_FINE_MASK 0x00000040u
#define NBK_MODE_FINE_ACTIVE_MASK 0x00000080u
#define NBK_INJ_CODE_FINE_HI 9u
#define NBK_INJ_CODE_FINE_LO 8u
#define NBK_INJ_CODE_FINE_MASK 0x00000300u
#define NBK_FINE_SELECT_CHANNEL_HI 5u
#define NBK_FINE_SELECT_CHANNEL_LO 0u
#define NBK_FINE_SELECT_ALL 8u
#define NBK_FINE_SELECT_CHANNEL_MASK 0x0000003Fu
#define NBK_FINE_SELECT_ALL_MASK 0x00000100u
#define NBK_MODE_DELTA 8u
#define NBK_MODE_DELTA_MASK 0x00000100u

/* Reset values */
#define NBK_ID_CODE_VALUE 0x4E424B01u
#define NBK_RST_MODE 0x00000004u
#define NBK_RST_CMD_ENABLE 0x0000000Fu
#define NBK_RST_PORT_TEST_TIME 0x00100000u
#define NBK_RST_WEIGHT 0x01010101u
#define NBK_RST_HOP_LIMIT 31u
#define NBK_RST_LOCK_CFG 0x04010008u
#define NBK_RST_HORIZON 256u
#define NBK_RST_LATENCY 1024u
#define NBK_RST_PRE 64u
#define NBK_RST_POST 64u
#define NBK_RST_HOLDOFF 4u
#define NBK_RST_CONV_TIMEOUT 48u
#define NBK_RST_PERIOD 65536u
#define NBK_RST_CH_ENABLE 0xFFFFFFFFu
#define NBK_RST_RUN_ROOM 16u

/* Command packet fields, bit positions in the 64-bit packet */
#define NBK_CMD_WRITE 48u
#define NBK_CMD_ADDR_HI 47u
#define NBK_CMD_ADDR_LO 40u
#define NBK_CMD_DATA_HI 39u
#define NBK_CMD_DATA_LO 8u
#define NBK_CMD_WRITE_MASK 0x0001000000000000ull
#define NBK_CMD_ADDR_MASK 0x0000FF0000000000ull
#define NBK_CMD_DATA_MASK 0x000000FFFFFFFF00ull

/* Register reply packet fields */
#define NBK_REPLY_ADDR_HI 48u
#define NBK_REPLY_ADDR_LO 41u
#define NBK_REPLY_DATA_HI 40u
#define NBK_REPLY_DATA_LO 9u
#define NBK_REPLY_ERROR 8u
#define NBK_REPLY_ADDR_MASK 0x0001FE0000000000ull
#define NBK_REPLY_DATA_MASK 0x000001FFFFFFFE00ull
#define NBK_REPLY_ERROR_MASK 0x0000000000000100ull

/* Hit packet format, and the fields of a pair packet (delta-coded stamps) */
#define NBK_HIT_FORMAT_HI 9u
#define NBK_HIT_FORMAT_LO 8u
#define NBK_HIT_FORMAT_MASK 0x0000000000000300ull
#define NBK_HIT_FORMAT_W 2u
#define NBK_FORMAT_SINGLE 0u
#define NBK_FORMAT_PAIR_TICKS 1u
#define NBK_FORMAT_PAIR_QUARTERS 2u
#define NBK_PAIR_CHANNEL_A_HI 51u
#define NBK_PAIR_CHANNEL_A_LO 46u
#define NBK_PAIR_CODE_A_HI 45u
#define NBK_PAIR_CODE_A_LO 38u
#define NBK_PAIR_DELTA_A_HI 37u
#define NBK_PAIR_DELTA_A_LO 31u
#define NBK_PAIR_CHANNEL_B_HI 30u
#define NBK_PAIR_CHANNEL_B_LO 25u
#define NBK_PAIR_CODE_B_HI 24u
#define NBK_PAIR_CODE_B_LO 17u
#define NBK_PAIR_DELTA_B_HI 16u
#define NBK_PAIR_DELTA_B_LO 10u
#define NBK_DELTA_W 7u
#define NBK_PAIR_TIME_W 26u
#define NBK_PAIR_LIMIT 15u

/* Error report: the in-stream bit of a loss marker */
#define NBK_ERR_IN_STREAM 22u
#define NBK_ERR_IN_STREAM_MASK 0x0000000000400000ull

#endif
