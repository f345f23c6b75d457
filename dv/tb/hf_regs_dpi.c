/* ========================================================================== */
/* hf_regs_dpi.c : register header values for the testbench                   */
/* ========================================================================== */

#include <string.h>

#include "../../include/hf_regs.h"

/* C linkage also when a C++ compiler builds this file */
#ifdef __cplusplus
extern "C" {
#endif

/* Named constants */

typedef struct {
  const char *name;
  unsigned value;
} hf_named_t;

static const hf_named_t hf_named[] = {
    {"REG_ID", HF_REG_ID},
    {"REG_CONFIG", HF_REG_CONFIG},
    {"REG_CTRL", HF_REG_CTRL},
    {"REG_STATUS", HF_REG_STATUS},
    {"REG_TABLE_CFG", HF_REG_TABLE_CFG},
    {"REG_INT_STATUS", HF_REG_INT_STATUS},
    {"REG_INT_ENABLE", HF_REG_INT_ENABLE},
    {"REG_FIFO_LEVEL", HF_REG_FIFO_LEVEL},
    {"REG_CPL_LO", HF_REG_CPL_LO},
    {"REG_CPL_HI", HF_REG_CPL_HI},
    {"REG_ERRLOG_LO", HF_REG_ERRLOG_LO},
    {"REG_ERRLOG_HI", HF_REG_ERRLOG_HI},
    {"REG_ERR_SINGLE", HF_REG_ERR_SINGLE},
    {"REG_ERR_DOUBLE", HF_REG_ERR_DOUBLE},
    {"REG_ERR_OVFL", HF_REG_ERR_OVFL},
    {"REG_SCRUB_RATE", HF_REG_SCRUB_RATE},
    {"REG_CMD_DONE", HF_REG_CMD_DONE},
    {"REG_CMD_FAILED", HF_REG_CMD_FAILED},
    {"REG_LOOKUPS", HF_REG_LOOKUPS},
    {"REG_PLAN_RESTARTS", HF_REG_PLAN_RESTARTS},
    {"ID_VALUE", HF_ID_VALUE},
    {"CTRL_COUNTER_CLEAR", HF_CTRL_COUNTER_CLEAR},
    {"CTRL_ERRLOG_CLEAR", HF_CTRL_ERRLOG_CLEAR},
    {"STATUS_INIT_DONE", HF_STATUS_INIT_DONE},
    {"STATUS_CMD_FIFO_FULL", HF_STATUS_CMD_FIFO_FULL},
    {"STATUS_CMD_FIFO_EMPTY", HF_STATUS_CMD_FIFO_EMPTY},
    {"STATUS_CPL_FIFO_EMPTY", HF_STATUS_CPL_FIFO_EMPTY},
    {"STATUS_CPL_FIFO_FULL", HF_STATUS_CPL_FIFO_FULL},
    {"STATUS_ERRLOG_EMPTY", HF_STATUS_ERRLOG_EMPTY},
    {"INT_CPL_AVAIL", HF_INT_CPL_AVAIL},
    {"INT_ERRLOG", HF_INT_ERRLOG},
    {"INT_CMD_ERROR", HF_INT_CMD_ERROR},
    {"INT_INIT_DONE", HF_INT_INIT_DONE},
    {"INT_WIN_ERROR", HF_INT_WIN_ERROR},
    {"CPL_VALID", HF_CPL_VALID},
    {"ERRLOG_VALID", HF_ERRLOG_VALID},
    {"ERRLOG_DOUBLE", HF_ERRLOG_DOUBLE},
    {"OP_ADD", HF_OP_ADD},
    {"OP_DELETE", HF_OP_DELETE},
    {"OP_MODIFY", HF_OP_MODIFY},
    {"OP_NH_WRITE", HF_OP_NH_WRITE},
    {"OP_GROUP_WRITE", HF_OP_GROUP_WRITE},
    {"OP_BUCKET_WRITE", HF_OP_BUCKET_WRITE},
    {"OP_READBACK", HF_OP_READBACK},
    {"OP_BARRIER", HF_OP_BARRIER},
    {"ST_OK", HF_ST_OK},
    {"ST_EXISTS", HF_ST_EXISTS},
    {"ST_NOT_FOUND", HF_ST_NOT_FOUND},
    {"ST_NO_SPACE", HF_ST_NO_SPACE},
    {"ST_BAD_ARG", HF_ST_BAD_ARG},
    {"ST_ECC_ERROR", HF_ST_ECC_ERROR},
    {"ST_BAD_OPCODE", HF_ST_BAD_OPCODE},
    {"NH_FORWARD", HF_NH_FORWARD},
    {"NH_ECMP", HF_NH_ECMP},
    {"NH_DROP", HF_NH_DROP},
    {"NH_PUNT", HF_NH_PUNT},
    {"ACT_FORWARD", HF_ACT_FORWARD},
    {"ACT_DROP", HF_ACT_DROP},
    {"ACT_PUNT", HF_ACT_PUNT},
    {"ACT_ERROR", HF_ACT_ERROR},
    {"ARR_HDR_ROOT", HF_ARR_HDR_ROOT},
    {"ARR_NH", HF_ARR_NH},
    {"ARR_GROUP", HF_ARR_GROUP},
    {"ARR_BUCKET", HF_ARR_BUCKET},
    {"REG_SNAPSHOT", HF_REG_SNAPSHOT},
    {"REG_CHURN_INTERVAL", HF_REG_CHURN_INTERVAL},
    {"SNAPSHOT_TAKE", HF_SNAPSHOT_TAKE},
    {"TEL_ROUTES", HF_TEL_ROUTES},
    {"TEL_ADDS", HF_TEL_ADDS},
    {"TEL_DELETES", HF_TEL_DELETES},
    {"TEL_MODIFIES", HF_TEL_MODIFIES},
    {"TEL_FAILED", HF_TEL_FAILED},
    {"TEL_ENTRY_WRITES", HF_TEL_ENTRY_WRITES},
    {"TEL_HEADER_WRITES", HF_TEL_HEADER_WRITES},
    {"TEL_LATENCY_MAX", HF_TEL_LATENCY_MAX},
    {"TEL_CHURN_LAST", HF_TEL_CHURN_LAST},
    {"TEL_CHURN_MAX", HF_TEL_CHURN_MAX},
    {"REG_TEL_CMD_DONE", HF_REG_TEL_CMD_DONE},
    {"REG_TEL_CMD_FAILED", HF_REG_TEL_CMD_FAILED},
    {"REG_TEL_NH_WRITES", HF_REG_TEL_NH_WRITES},
    {"REG_TEL_GROUP_WRITES", HF_REG_TEL_GROUP_WRITES},
    {"REG_TEL_BUCKET_WRITES", HF_REG_TEL_BUCKET_WRITES},
    {"TEL_FREE", HF_TEL_FREE},
    {"TEL_AWAITING", HF_TEL_AWAITING},
    {"TEL_RETIRED", HF_TEL_RETIRED},
    {"TEL_LOW_WATER", HF_TEL_LOW_WATER},
};

/* Unknown names return all ones, which the testbench refuses. */
unsigned hf_dpi_const(const char *name) {
  unsigned i;
  for (i = 0; i < sizeof(hf_named) / sizeof(hf_named[0]); i++) {
    if (strcmp(hf_named[i].name, name) == 0) {
      return hf_named[i].value;
    }
  }
  return 0xFFFFFFFFu;
}

/* Parameterized macros */

unsigned hf_dpi_pool_free(unsigned level) { return HF_REG_POOL_FREE(level); }
unsigned hf_dpi_cfg_ipv6(unsigned table) { return HF_TABLE_CFG_IPV6(table); }
unsigned hf_dpi_cfg_miss_punt(unsigned table) { return HF_TABLE_CFG_MISS_PUNT(table); }
unsigned hf_dpi_arr_ent(unsigned level) { return HF_ARR_ENT(level); }
unsigned hf_dpi_arr_hdr(unsigned level) { return HF_ARR_HDR(level); }
unsigned hf_dpi_tel_table(unsigned table) { return HF_TEL_TABLE(table); }
unsigned hf_dpi_tel_chunks(unsigned level) { return HF_TEL_CHUNKS(level); }
unsigned hf_dpi_tel_level(unsigned level) { return HF_TEL_LEVEL(level); }
unsigned hf_dpi_tel_reg(unsigned table, unsigned offset) { return HF_REG_TEL(table, offset); }
unsigned hf_dpi_tel_pool(unsigned level, unsigned offset) { return HF_REG_TEL_POOL(level, offset); }

/* Field extraction */

unsigned hf_dpi_fifo_level_cmd(unsigned v) { return HF_FIFO_LEVEL_CMD(v); }
unsigned hf_dpi_fifo_level_cpl(unsigned v) { return HF_FIFO_LEVEL_CPL(v); }
unsigned hf_dpi_cpl_status(unsigned v) { return HF_CPL_STATUS(v); }
unsigned hf_dpi_cpl_opcode(unsigned v) { return HF_CPL_OPCODE(v); }
unsigned hf_dpi_cpl_tag(unsigned v) { return HF_CPL_TAG(v); }
unsigned hf_dpi_errlog_source(unsigned v) { return HF_ERRLOG_SOURCE(v); }
unsigned hf_dpi_errlog_array(unsigned v) { return HF_ERRLOG_ARRAY(v); }
unsigned hf_dpi_errlog_bank(unsigned v) { return HF_ERRLOG_BANK(v); }
unsigned hf_dpi_errlog_row(unsigned v) { return HF_ERRLOG_ROW(v); }

/* Command beats */

unsigned long long hf_dpi_cmd_b0(unsigned op, unsigned table, unsigned tag, unsigned length,
                                 unsigned array) {
  return HF_CMD_B0(op, table, tag, length, array);
}

unsigned long long hf_dpi_cmd_b2(unsigned nh, unsigned repl_valid, unsigned repl_length) {
  return HF_CMD_B2(nh, repl_valid, repl_length);
}

unsigned long long hf_dpi_cmd_b3(unsigned index, unsigned data) { return HF_CMD_B3(index, data); }

#ifdef __cplusplus
}
#endif
