/* ========================================================================== */
/* hf_regs.h : Henna-FIB register map for software                            */
/* ========================================================================== */

#ifndef HF_REGS_H
#define HF_REGS_H

/* Register offsets */
#define HF_REG_ID             0x000u
#define HF_REG_CONFIG         0x004u
#define HF_REG_CTRL           0x008u
#define HF_REG_STATUS         0x00Cu
#define HF_REG_TABLE_CFG      0x010u
#define HF_REG_INT_STATUS     0x014u
#define HF_REG_INT_ENABLE     0x018u
#define HF_REG_FIFO_LEVEL     0x01Cu
#define HF_REG_CPL_LO         0x020u
#define HF_REG_CPL_HI         0x024u
#define HF_REG_ERRLOG_LO      0x028u
#define HF_REG_ERRLOG_HI      0x02Cu
#define HF_REG_ERR_SINGLE     0x030u
#define HF_REG_ERR_DOUBLE     0x034u
#define HF_REG_ERR_OVFL       0x038u
#define HF_REG_SCRUB_RATE     0x03Cu
#define HF_REG_CMD_DONE       0x040u
#define HF_REG_CMD_FAILED     0x044u
#define HF_REG_LOOKUPS        0x048u
#define HF_REG_PLAN_RESTARTS  0x04Cu
#define HF_REG_POOL_FREE(lvl) (0x050u + 4u * ((lvl) - 1u)) /* lvl 1..6 = /24../64 */
#define HF_REG_SNAPSHOT       0x068u
#define HF_REG_CHURN_INTERVAL 0x06Cu

/* Telemetry page: table window t (0..3), block-wide words, level window */
#define HF_TEL_TABLE(t)       (0x100u + 0x40u * (t))
#define HF_TEL_ROUTES         0x00u
#define HF_TEL_ADDS           0x04u
#define HF_TEL_DELETES        0x08u
#define HF_TEL_MODIFIES       0x0Cu
#define HF_TEL_FAILED         0x10u
#define HF_TEL_ENTRY_WRITES   0x14u
#define HF_TEL_HEADER_WRITES  0x18u
#define HF_TEL_LATENCY_MAX    0x1Cu
#define HF_TEL_CHURN_LAST     0x20u
#define HF_TEL_CHURN_MAX      0x24u
#define HF_TEL_CHUNKS(lvl)    (0x28u + 4u * ((lvl) - 1u)) /* lvl 1..6 = /24../64 */
#define HF_REG_TEL(t, off)    (HF_TEL_TABLE(t) + (off))

#define HF_REG_TEL_CMD_DONE      0x200u
#define HF_REG_TEL_CMD_FAILED    0x204u
#define HF_REG_TEL_NH_WRITES     0x208u
#define HF_REG_TEL_GROUP_WRITES  0x20Cu
#define HF_REG_TEL_BUCKET_WRITES 0x210u

#define HF_TEL_LEVEL(lvl)     (0x220u + 0x10u * ((lvl) - 1u)) /* lvl 1..6 = /24../64 */
#define HF_TEL_FREE           0x0u
#define HF_TEL_AWAITING       0x4u
#define HF_TEL_RETIRED        0x8u
#define HF_TEL_LOW_WATER      0xCu
#define HF_REG_TEL_POOL(lvl, off) (HF_TEL_LEVEL(lvl) + (off))

#define HF_ID_VALUE           0x48460100u

/* CTRL */
#define HF_CTRL_COUNTER_CLEAR (1u << 0)
#define HF_CTRL_ERRLOG_CLEAR  (1u << 1)

/* SNAPSHOT and CHURN_INTERVAL */
#define HF_SNAPSHOT_TAKE      (1u << 0)
#define HF_CHURN_INTERVAL(v)  ((v) & 0xFFFFu) /* units of 1,024 cycles */

/* STATUS */
#define HF_STATUS_INIT_DONE      (1u << 0)
#define HF_STATUS_CMD_FIFO_FULL  (1u << 1)
#define HF_STATUS_CMD_FIFO_EMPTY (1u << 2)
#define HF_STATUS_CPL_FIFO_EMPTY (1u << 3)
#define HF_STATUS_CPL_FIFO_FULL  (1u << 4)
#define HF_STATUS_ERRLOG_EMPTY   (1u << 5)

/* TABLE_CFG, per table t */
#define HF_TABLE_CFG_IPV6(t)      (1u << (8u * (t)))
#define HF_TABLE_CFG_MISS_PUNT(t) (1u << (8u * (t) + 1u))

/* INT_STATUS and INT_ENABLE */
#define HF_INT_CPL_AVAIL (1u << 0)
#define HF_INT_ERRLOG    (1u << 1)
#define HF_INT_CMD_ERROR (1u << 2)
#define HF_INT_INIT_DONE (1u << 3)
#define HF_INT_WIN_ERROR (1u << 4)

/* FIFO_LEVEL */
#define HF_FIFO_LEVEL_CMD(v) ((v) & 0x3FFu)
#define HF_FIFO_LEVEL_CPL(v) (((v) >> 16) & 0x1FFu)

/* CPL_LO */
#define HF_CPL_VALID         (1u << 31)
#define HF_CPL_STATUS(v)     (((v) >> 24) & 0xFu)
#define HF_CPL_OPCODE(v)     (((v) >> 16) & 0xFFu)
#define HF_CPL_TAG(v)        ((v) & 0xFFFFu)

/* ERRLOG_LO */
#define HF_ERRLOG_VALID      (1u << 31)
#define HF_ERRLOG_DOUBLE     (1u << 27)
#define HF_ERRLOG_SOURCE(v)  (((v) >> 25) & 0x3u)
#define HF_ERRLOG_ARRAY(v)   (((v) >> 19) & 0x3Fu)
#define HF_ERRLOG_BANK(v)    (((v) >> 16) & 0x7u)
#define HF_ERRLOG_ROW(v)     ((v) & 0xFFFFu)

/* Opcodes */
#define HF_OP_ADD          0x01u
#define HF_OP_DELETE       0x02u
#define HF_OP_MODIFY       0x03u
#define HF_OP_NH_WRITE     0x04u
#define HF_OP_GROUP_WRITE  0x05u
#define HF_OP_BUCKET_WRITE 0x06u
#define HF_OP_READBACK     0x07u
#define HF_OP_BARRIER      0x08u

/* Completion status */
#define HF_ST_OK         0u
#define HF_ST_EXISTS     1u
#define HF_ST_NOT_FOUND  2u
#define HF_ST_NO_SPACE   3u
#define HF_ST_BAD_ARG    4u
#define HF_ST_ECC_ERROR  5u
#define HF_ST_BAD_OPCODE 6u

/* Next-hop types */
#define HF_NH_FORWARD 0u
#define HF_NH_ECMP    1u
#define HF_NH_DROP    2u
#define HF_NH_PUNT    3u

/* Result actions */
#define HF_ACT_FORWARD 0u
#define HF_ACT_DROP    1u
#define HF_ACT_PUNT    2u
#define HF_ACT_ERROR   3u

/* Readback array codes */
#define HF_ARR_ENT(lvl)  (0x00u + (lvl)) /* lvl 0..6 = /16../64 */
#define HF_ARR_HDR_ROOT  0x08u
#define HF_ARR_HDR(lvl)  (0x08u + (lvl)) /* lvl 1..6 */
#define HF_ARR_NH        0x10u
#define HF_ARR_GROUP     0x11u
#define HF_ARR_BUCKET    0x12u

/* Command beats: beat 0 */
#define HF_CMD_B0(op, table, tag, len, arr) \
  ((unsigned long long)(op) | ((unsigned long long)(table) << 8) | \
   ((unsigned long long)(tag) << 16) | ((unsigned long long)(len) << 32) | \
   ((unsigned long long)(arr) << 40))
/* Beat 2 */
#define HF_CMD_B2(nh, repl_valid, repl_len) \
  ((unsigned long long)(nh) | ((unsigned long long)(repl_valid) << 15) | \
   ((unsigned long long)(repl_len) << 16))
/* Beat 3 */
#define HF_CMD_B3(index, data) \
  ((unsigned long long)(index) | ((unsigned long long)(data) << 32))

#endif
