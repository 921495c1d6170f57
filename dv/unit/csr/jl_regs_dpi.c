/* Register header values handed to the register-file testbench */
#include "../../../include/jl_regs.h"

struct jl_reg_entry {
  unsigned offset;
  unsigned reset;
  unsigned mask;
};

/* same order as the testbench's own register table */
static const struct jl_reg_entry jl_regs[] = {
    {JL_REG_ID, JL_REG_ID_RESET, 0},
    {JL_REG_VERSION, JL_REG_VERSION_RESET, 0},
    {JL_REG_CTRL, JL_REG_CTRL_RESET, JL_REG_CTRL_MASK},
    {JL_REG_STATUS, JL_REG_STATUS_RESET, 0},
    {JL_REG_ERR_STATUS, JL_REG_ERR_STATUS_RESET, 0},
    {JL_REG_ERR_IRQ_EN, JL_REG_ERR_IRQ_EN_RESET, JL_REG_ERR_IRQ_EN_MASK},
    {JL_REG_DEFAULT_NH_V4, JL_REG_DEFAULT_NH_V4_RESET, JL_REG_DEFAULT_NH_MASK},
    {JL_REG_DEFAULT_NH_V6, JL_REG_DEFAULT_NH_V6_RESET, JL_REG_DEFAULT_NH_MASK},
    {JL_REG_WRITE_SHARE, JL_REG_WRITE_SHARE_RESET, JL_REG_WRITE_SHARE_MASK},
    {JL_REG_KICK_LIMIT, JL_REG_KICK_LIMIT_RESET, JL_REG_KICK_LIMIT_MASK},
    {JL_REG_PROBE_POOL, JL_REG_PROBE_POOL_RESET, JL_REG_PROBE_POOL_MASK},
    {JL_REG_FCNT_BASE, JL_REG_FCNT_BASE_RESET, JL_REG_FCNT_BASE_MASK},
    {JL_REG_LCNT_BASE, JL_REG_LCNT_BASE_RESET, JL_REG_LCNT_BASE_MASK},
    {JL_REG_LKP_LIMIT, JL_REG_LKP_LIMIT_RESET, JL_REG_LKP_LIMIT_MASK},
    {JL_REG_SEED_ROW, JL_REG_SEED_ROW_RESET, JL_REG_SEED_ROW_MASK},
    {JL_REG_LOG_COUNT, JL_REG_LOG_COUNT_RESET, 0},
    {JL_REG_LOG_OVERFLOW, JL_REG_LOG_OVERFLOW_RESET, 0},
    {JL_REG_LOG_WORD0, JL_REG_LOG_WORD0_RESET, 0},
    {JL_REG_LOG_WORD1, JL_REG_LOG_WORD1_RESET, 0},
    {JL_REG_STAT_CTRL, JL_REG_STAT_CTRL_RESET, 0},
};

static const unsigned jl_stats[] = {
    JL_STAT_LKP_ACCEPTED, JL_STAT_RSP_SENT, JL_STAT_RSP_SHORT, JL_STAT_RSP_LONG,
    JL_STAT_RSP_DEFAULT, JL_STAT_RSP_ERROR, JL_STAT_BF_QUERIES, JL_STAT_BF_POSITIVES,
    JL_STAT_PROBES, JL_STAT_PROBE_MISSES, JL_STAT_HOLD_CYCLES, JL_STAT_STALL_SLOT,
    JL_STAT_STALL_CREDIT, JL_STAT_STALL_BUF, JL_STAT_CMD_INSERT, JL_STAT_CMD_DELETE,
    JL_STAT_CMD_MODIFY, JL_STAT_CMD_OTHER, JL_STAT_STS_OK, JL_STAT_STS_EXISTS,
    JL_STAT_STS_NOT_FOUND, JL_STAT_STS_TABLE_FULL, JL_STAT_STS_BAD_CMD, JL_STAT_STS_MEM_ERROR,
    JL_STAT_STS_ECC_ERROR, JL_STAT_MOVES, JL_STAT_MOVES_MAX, JL_STAT_CNT_SAT,
    JL_STAT_IDX_CORR, JL_STAT_IDX_UNCORR, JL_STAT_HT_CORR, JL_STAT_HT_UNCORR,
    JL_STAT_BF_PARITY, JL_STAT_MEM_ERR, JL_STAT_BYPASS, JL_STAT_ERR_DROPPED,
    JL_STAT_IDX_REBUILT,
};

/* bit fields, in the testbench's order */
static const unsigned jl_fields[] = {
    JL_CTRL_LOOKUP_EN, JL_CTRL_UPDATE_EN, JL_CTRL_INIT, JL_CTRL_INIT_SKIP_CNT,
    JL_STATUS_INIT_BUSY, JL_STATUS_INITIALISED, JL_STATUS_ENGINE_BUSY, JL_STATUS_CNT_STALE,
    JL_ERR_IDX_CORR, JL_ERR_IDX_UNCORR, JL_ERR_HT_CORR, JL_ERR_HT_UNCORR,
    JL_ERR_BF_PARITY, JL_ERR_MEM_ERR, JL_ERR_LOG_OVERFLOW, JL_ERR_CNT_SAT,
    JL_STAT_CTRL_CLEAR, JL_SEED_ROWS, JL_SEED_ROW_BITS, JL_LOG_DEPTH, JL_STAT_COUNT,
    JL_WRITE_SHARE_MIN, JL_KICK_LIMIT_MAX, JL_PROBE_POOL_MIN, JL_PROBE_POOL_MAX, JL_LKP_LIMIT_MIN,
    JL_LKP_LIMIT_MAX, JL_REG_SEED_DATA0, JL_REG_SEED_DATA1, JL_REG_SEED_DATA2, JL_REG_SEED_DATA2_MASK,
};

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int jl_hdr_reg_count(void) { return (int)(sizeof jl_regs / sizeof jl_regs[0]); }
int jl_hdr_reg_offset(int i) { return (int)jl_regs[i].offset; }
int jl_hdr_reg_reset(int i) { return (int)jl_regs[i].reset; }
int jl_hdr_reg_mask(int i) { return (int)jl_regs[i].mask; }
int jl_hdr_stat_count(void) { return (int)(sizeof jl_stats / sizeof jl_stats[0]); }
int jl_hdr_stat_offset(int i) { return (int)jl_stats[i]; }
int jl_hdr_field_count(void) { return (int)(sizeof jl_fields / sizeof jl_fields[0]); }
int jl_hdr_field(int i) { return (int)jl_fields[i]; }

#ifdef __cplusplus
}
#endif
