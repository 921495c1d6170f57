/* Juneau-LPM register map and stream field layouts for software */
#ifndef JL_REGS_H
#define JL_REGS_H

/* Register offsets, bytes from the base of the AXI4-Lite window */
#define JL_REG_ID            0x000u
#define JL_REG_VERSION       0x004u
#define JL_REG_CTRL          0x008u
#define JL_REG_STATUS        0x00Cu
#define JL_REG_ERR_STATUS    0x010u
#define JL_REG_ERR_IRQ_EN    0x014u
#define JL_REG_DEFAULT_NH_V4 0x018u
#define JL_REG_DEFAULT_NH_V6 0x01Cu
#define JL_REG_WRITE_SHARE   0x020u
#define JL_REG_KICK_LIMIT    0x024u
#define JL_REG_PROBE_POOL    0x028u
#define JL_REG_FCNT_BASE     0x02Cu
#define JL_REG_LCNT_BASE     0x030u
#define JL_REG_LKP_LIMIT     0x034u
#define JL_REG_SEED_ROW      0x040u
#define JL_REG_SEED_DATA0    0x044u
#define JL_REG_SEED_DATA1    0x048u
#define JL_REG_SEED_DATA2    0x04Cu
#define JL_REG_LOG_COUNT     0x060u
#define JL_REG_LOG_OVERFLOW  0x064u
#define JL_REG_LOG_WORD0     0x068u
#define JL_REG_LOG_WORD1     0x06Cu
#define JL_REG_STAT_CTRL     0x080u

/* Reset values */
#define JL_REG_ID_RESET            0x4A4C504Du
#define JL_REG_VERSION_RESET       0x00010000u
#define JL_REG_CTRL_RESET          0x00000000u
#define JL_REG_STATUS_RESET        0x00000000u
#define JL_REG_ERR_STATUS_RESET    0x00000000u
#define JL_REG_ERR_IRQ_EN_RESET    0x00000000u
#define JL_REG_DEFAULT_NH_V4_RESET 0x00000000u
#define JL_REG_DEFAULT_NH_V6_RESET 0x00000000u
#define JL_REG_WRITE_SHARE_RESET   0x00000010u
#define JL_REG_KICK_LIMIT_RESET    0x00000003u
#define JL_REG_PROBE_POOL_RESET    0x00000200u
#define JL_REG_FCNT_BASE_RESET     0x00000000u
#define JL_REG_LCNT_BASE_RESET     0x00400000u
#define JL_REG_LKP_LIMIT_RESET     0x00000018u
#define JL_REG_SEED_ROW_RESET      0x00000000u
#define JL_REG_LOG_COUNT_RESET     0x00000000u
#define JL_REG_LOG_OVERFLOW_RESET  0x00000000u
#define JL_REG_LOG_WORD0_RESET     0x00000000u
#define JL_REG_LOG_WORD1_RESET     0x00000000u
#define JL_REG_STAT_CTRL_RESET     0x00000000u

/* Bits that hold a value in each read-write register */
#define JL_REG_CTRL_MASK          0x0000000Bu
#define JL_REG_ERR_IRQ_EN_MASK    0x000000FFu
#define JL_REG_DEFAULT_NH_MASK    0x000FFFFFu
#define JL_REG_WRITE_SHARE_MASK   0x000000FFu
#define JL_REG_KICK_LIMIT_MASK    0x0000003Fu
#define JL_REG_PROBE_POOL_MASK    0x000007FFu
#define JL_REG_FCNT_BASE_MASK     0xFFFFFFE0u
#define JL_REG_LCNT_BASE_MASK     0xFFFFFF00u
#define JL_REG_LKP_LIMIT_MASK     0x000000FFu
#define JL_REG_SEED_ROW_MASK      0x0000007Fu
#define JL_REG_SEED_DATA2_MASK    0x007FFFFFu

/* CTRL */
#define JL_CTRL_LOOKUP_EN     (1u << 0)
#define JL_CTRL_UPDATE_EN     (1u << 1)
#define JL_CTRL_INIT          (1u << 2)
#define JL_CTRL_INIT_SKIP_CNT (1u << 3)

/* STATUS */
#define JL_STATUS_INIT_BUSY   (1u << 0)
#define JL_STATUS_INITIALISED (1u << 1)
#define JL_STATUS_ENGINE_BUSY (1u << 2)
#define JL_STATUS_CNT_STALE   (1u << 3)

/* ERR_STATUS and ERR_IRQ_EN */
#define JL_ERR_IDX_CORR     (1u << 0)
#define JL_ERR_IDX_UNCORR   (1u << 1)
#define JL_ERR_HT_CORR      (1u << 2)
#define JL_ERR_HT_UNCORR    (1u << 3)
#define JL_ERR_BF_PARITY    (1u << 4)
#define JL_ERR_MEM_ERR      (1u << 5)
#define JL_ERR_LOG_OVERFLOW (1u << 6)
#define JL_ERR_CNT_SAT      (1u << 7)

/* Effective limits of the tuning registers */
#define JL_WRITE_SHARE_MIN 2u
#define JL_KICK_LIMIT_MAX  3u
#define JL_PROBE_POOL_MIN  48u
#define JL_PROBE_POOL_MAX  512u
#define JL_LKP_LIMIT_MIN   8u
#define JL_LKP_LIMIT_MAX   128u

/* STAT_CTRL */
#define JL_STAT_CTRL_CLEAR (1u << 0)

/* Seed matrix window */
#define JL_SEED_ROWS      72u
#define JL_SEED_ROW_BITS  87u

/* Error log */
#define JL_LOG_DEPTH 16u

/* Statistics counters */
#define JL_STAT_LKP_ACCEPTED   0x100u
#define JL_STAT_RSP_SENT       0x104u
#define JL_STAT_RSP_SHORT      0x108u
#define JL_STAT_RSP_LONG       0x10Cu
#define JL_STAT_RSP_DEFAULT    0x110u
#define JL_STAT_RSP_ERROR      0x114u
#define JL_STAT_BF_QUERIES     0x118u
#define JL_STAT_BF_POSITIVES   0x11Cu
#define JL_STAT_PROBES         0x120u
#define JL_STAT_PROBE_MISSES   0x124u
#define JL_STAT_HOLD_CYCLES    0x128u
#define JL_STAT_STALL_SLOT     0x12Cu
#define JL_STAT_STALL_CREDIT   0x130u
#define JL_STAT_STALL_BUF      0x134u
#define JL_STAT_CMD_INSERT     0x138u
#define JL_STAT_CMD_DELETE     0x13Cu
#define JL_STAT_CMD_MODIFY     0x140u
#define JL_STAT_CMD_OTHER      0x144u
#define JL_STAT_STS_OK         0x148u
#define JL_STAT_STS_EXISTS     0x14Cu
#define JL_STAT_STS_NOT_FOUND  0x150u
#define JL_STAT_STS_TABLE_FULL 0x154u
#define JL_STAT_STS_BAD_CMD    0x158u
#define JL_STAT_STS_MEM_ERROR  0x15Cu
#define JL_STAT_STS_ECC_ERROR  0x160u
#define JL_STAT_MOVES          0x164u
#define JL_STAT_MOVES_MAX      0x168u
#define JL_STAT_CNT_SAT        0x16Cu
#define JL_STAT_IDX_CORR       0x170u
#define JL_STAT_IDX_UNCORR     0x174u
#define JL_STAT_HT_CORR        0x178u
#define JL_STAT_HT_UNCORR      0x17Cu
#define JL_STAT_BF_PARITY      0x180u
#define JL_STAT_MEM_ERR        0x184u
#define JL_STAT_BYPASS         0x188u
#define JL_STAT_ERR_DROPPED    0x18Cu
#define JL_STAT_IDX_REBUILT    0x190u
#define JL_STAT_FIRST          JL_STAT_LKP_ACCEPTED
#define JL_STAT_LAST           JL_STAT_IDX_REBUILT
#define JL_STAT_COUNT          37u

/* Error log record, word 0 */
#define JL_LOG_SYN_SHIFT    0
#define JL_LOG_SYN_MASK     0x000000FFu
#define JL_LOG_RAM_SHIFT    16
#define JL_LOG_RAM_MASK     0x000F0000u
#define JL_LOG_KIND_SHIFT   20
#define JL_LOG_KIND_MASK    0x00F00000u
#define JL_LOG_AGENT_SHIFT  24
#define JL_LOG_AGENT_MASK   0x0F000000u

#define JL_RAM_IDX_V4 0u
#define JL_RAM_IDX_V6 1u
#define JL_RAM_FILTER 2u
#define JL_RAM_HASH   3u
#define JL_RAM_CNTMEM 4u

#define JL_EK_CORRECTED     1u
#define JL_EK_UNCORRECTABLE 2u
#define JL_EK_PARITY        3u
#define JL_EK_AXI_READ      4u
#define JL_EK_AXI_WRITE     5u

#define JL_AGENT_LOOKUP 0u
#define JL_AGENT_ENGINE 1u

/* Error log record, word 1 (location) */
#define JL_LOC_IDX_TOP16_MASK   0x0000FFFFu
#define JL_LOC_BF_BANK_SHIFT    0
#define JL_LOC_BF_BANK_MASK     0x0000001Fu
#define JL_LOC_BF_WORD_SHIFT    5
#define JL_LOC_BF_WORD_MASK     0x0001FFE0u
#define JL_LOC_HT_BANK_SHIFT    0
#define JL_LOC_HT_BANK_MASK     0x00000007u
#define JL_LOC_HT_BUCKET_SHIFT  3
#define JL_LOC_HT_BUCKET_MASK   0x0001FFF8u
#define JL_LOC_HT_WAY_SHIFT     17
#define JL_LOC_HT_WAY_MASK      0x00060000u

/*
 * Stream layouts. Each field gives its least significant bit in the whole
 * beat; a beat is sent as 32-bit words, word n holding bits 32n+31:32n.
 */

/* Lookup request, 160 bits */
#define JL_REQ_BITS        160u
#define JL_REQ_ADDR_LSB    0u
#define JL_REQ_ADDR_BITS   128u
#define JL_REQ_TAG_LSB     128u
#define JL_REQ_TAG_BITS    16u
#define JL_REQ_FAMILY_BIT  144u

/* Lookup response, 48 bits */
#define JL_RSP_BITS        48u
#define JL_RSP_TAG_LSB     0u
#define JL_RSP_TAG_BITS    16u
#define JL_RSP_NH_LSB      16u
#define JL_RSP_NH_BITS     20u
#define JL_RSP_LEN_LSB     36u
#define JL_RSP_LEN_BITS    7u
#define JL_RSP_MATCH_BIT   43u
#define JL_RSP_DEFAULT_BIT 44u
#define JL_RSP_ERROR_BIT   45u
#define JL_RSP_FAMILY_BIT  46u

/* Route command, 128 bits */
#define JL_CMD_BITS            128u
#define JL_CMD_OP_LSB          0u
#define JL_CMD_OP_BITS         4u
#define JL_CMD_FAMILY_BIT      4u
#define JL_CMD_LEN_LSB         5u
#define JL_CMD_LEN_BITS        7u
#define JL_CMD_TAG_LSB         16u
#define JL_CMD_TAG_BITS        16u
#define JL_CMD_NH_LSB          32u
#define JL_CMD_NH_BITS         20u
#define JL_CMD_PREFIX_LSB      64u
#define JL_CMD_PREFIX_BITS     64u
#define JL_CMD_LOC_BANK_LSB    64u
#define JL_CMD_LOC_BANK_BITS   3u
#define JL_CMD_LOC_BUCKET_LSB  67u
#define JL_CMD_LOC_BUCKET_BITS 14u
#define JL_CMD_LOC_WAY_LSB     81u
#define JL_CMD_LOC_WAY_BITS    2u

/* Command opcodes */
#define JL_OP_INSERT 1u
#define JL_OP_DELETE 2u
#define JL_OP_MODIFY 3u
#define JL_OP_CLEAR  4u

/* Command status, 32 bits */
#define JL_STS_TAG_SHIFT    0
#define JL_STS_TAG_MASK     0x0000FFFFu
#define JL_STS_CODE_SHIFT   16
#define JL_STS_CODE_MASK    0x000F0000u
#define JL_STS_OP_SHIFT     20
#define JL_STS_OP_MASK      0x00F00000u
#define JL_STS_MOVES_SHIFT  24
#define JL_STS_MOVES_MASK   0x3F000000u

/* Status codes */
#define JL_ST_OK         0u
#define JL_ST_EXISTS     1u
#define JL_ST_NOT_FOUND  2u
#define JL_ST_TABLE_FULL 3u
#define JL_ST_BAD_CMD    4u
#define JL_ST_MEM_ERROR  5u
#define JL_ST_ECC_ERROR  6u

/* Address families */
#define JL_FAMILY_IPV4 0u
#define JL_FAMILY_IPV6 1u

#endif /* JL_REGS_H */
