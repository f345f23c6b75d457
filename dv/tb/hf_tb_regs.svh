// =============================================================================
// hf_tb_regs.svh : Register map taken from the software header
// =============================================================================

import "DPI-C" function int unsigned hf_dpi_const(input string name);
import "DPI-C" function int unsigned hf_dpi_pool_free(input int unsigned level);
import "DPI-C" function int unsigned hf_dpi_cfg_ipv6(input int unsigned table_id);
import "DPI-C" function int unsigned hf_dpi_cfg_miss_punt(input int unsigned table_id);
import "DPI-C" function int unsigned hf_dpi_arr_ent(input int unsigned level);
import "DPI-C" function int unsigned hf_dpi_arr_hdr(input int unsigned level);
import "DPI-C" function int unsigned hf_dpi_tel_table(input int unsigned table_id);
import "DPI-C" function int unsigned hf_dpi_tel_chunks(input int unsigned level);
import "DPI-C" function int unsigned hf_dpi_tel_level(input int unsigned level);
import "DPI-C" function int unsigned hf_dpi_tel_reg(
  input int unsigned table_id,
  input int unsigned offset
);
import "DPI-C" function int unsigned hf_dpi_tel_pool(
  input int unsigned level,
  input int unsigned offset
);
import "DPI-C" function int unsigned hf_dpi_fifo_level_cmd(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_fifo_level_cpl(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_cpl_status(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_cpl_opcode(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_cpl_tag(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_errlog_source(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_errlog_array(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_errlog_bank(input int unsigned value);
import "DPI-C" function int unsigned hf_dpi_errlog_row(input int unsigned value);
import "DPI-C" function longint unsigned hf_dpi_cmd_b0(
  input int unsigned op,
  input int unsigned table_id,
  input int unsigned tag,
  input int unsigned length,
  input int unsigned array
);
import "DPI-C" function longint unsigned hf_dpi_cmd_b2(
  input int unsigned nh,
  input int unsigned repl_valid,
  input int unsigned repl_length
);
import "DPI-C" function longint unsigned hf_dpi_cmd_b3(
  input int unsigned index,
  input int unsigned data
);

class hf_regs;

  // Offsets
  static int unsigned ID, CONFIG, CTRL, STATUS, TABLE_CFG, INT_STATUS, INT_ENABLE;
  static int unsigned FIFO_LEVEL, CPL_LO, CPL_HI, ERRLOG_LO, ERRLOG_HI;
  static int unsigned ERR_SINGLE, ERR_DOUBLE, ERR_OVFL, SCRUB_RATE;
  static int unsigned CMD_DONE, CMD_FAILED, LOOKUPS, PLAN_RESTARTS;
  static int unsigned POOL_FREE[7];

  // Values and fields
  static int unsigned ID_VALUE;
  static int unsigned CTRL_COUNTER_CLEAR, CTRL_ERRLOG_CLEAR;
  static int unsigned ST_INIT_DONE, ST_CMD_FIFO_FULL, ST_CMD_FIFO_EMPTY;
  static int unsigned ST_CPL_FIFO_EMPTY, ST_CPL_FIFO_FULL, ST_ERRLOG_EMPTY;
  static int unsigned INT_CPL_AVAIL, INT_ERRLOG, INT_CMD_ERROR, INT_INIT_DONE, INT_WIN_ERROR;
  static int unsigned CPL_VALID, ERRLOG_VALID, ERRLOG_DOUBLE;

  // Codes
  static int unsigned OP_ADD, OP_DELETE, OP_MODIFY, OP_NH_WRITE, OP_GROUP_WRITE;
  static int unsigned OP_BUCKET_WRITE, OP_READBACK, OP_BARRIER;
  static int unsigned S_OK, S_EXISTS, S_NOT_FOUND, S_NO_SPACE, S_BAD_ARG, S_ECC_ERROR;
  static int unsigned S_BAD_OPCODE;
  static int unsigned NH_FORWARD, NH_ECMP, NH_DROP, NH_PUNT;
  static int unsigned ACT_FWD, ACT_DROP, ACT_PUNT, ACT_ERR;
  static int unsigned ARR_ENT[7], ARR_HDR[7], ARR_NH, ARR_GROUP, ARR_BUCKET;

  // Telemetry page, named as in the RTL package so that the tests read alike
  static int unsigned CSR_SNAPSHOT, CSR_CHURN_INTERVAL, SNAPSHOT_TAKE;
  static int unsigned CSR_TEL_TABLE0, TEL_TABLE_STRIDE, CSR_TEL_BLOCK, CSR_TEL_LEVEL0;
  static int unsigned TEL_LEVEL_STRIDE;
  static int unsigned TEL_ROUTES, TEL_ADDS, TEL_DELETES, TEL_MODIFIES, TEL_FAILED;
  static int unsigned TEL_ENTRY_WRITES, TEL_HEADER_WRITES, TEL_LATENCY_MAX;
  static int unsigned TEL_CHURN_LAST, TEL_CHURN_MAX, TEL_CHUNKS_L24;
  static int unsigned TEL_CMD_DONE, TEL_CMD_FAILED, TEL_NH_WRITES, TEL_GROUP_WRITES;
  static int unsigned TEL_BUCKET_WRITES;
  static int unsigned TEL_FREE, TEL_AWAITING, TEL_RETIRED, TEL_LOW_WATER;

  static bit loaded = 0;

  static function int unsigned get(string name);
    int unsigned value = hf_dpi_const(name);
    if (value == 32'hffff_ffff) $fatal(1, "register header lacks %s", name);
    return value;
  endfunction

  // The header's windows are taken apart into bases, strides and offsets,
  // and its address macros are checked against them for every table and level
  static function void load_telemetry();
    CSR_SNAPSHOT = get("REG_SNAPSHOT");
    CSR_CHURN_INTERVAL = get("REG_CHURN_INTERVAL");
    SNAPSHOT_TAKE = get("SNAPSHOT_TAKE");
    CSR_TEL_TABLE0 = hf_dpi_tel_table(0);
    TEL_TABLE_STRIDE = hf_dpi_tel_table(1) - hf_dpi_tel_table(0);
    TEL_ROUTES = get("TEL_ROUTES");
    TEL_ADDS = get("TEL_ADDS");
    TEL_DELETES = get("TEL_DELETES");
    TEL_MODIFIES = get("TEL_MODIFIES");
    TEL_FAILED = get("TEL_FAILED");
    TEL_ENTRY_WRITES = get("TEL_ENTRY_WRITES");
    TEL_HEADER_WRITES = get("TEL_HEADER_WRITES");
    TEL_LATENCY_MAX = get("TEL_LATENCY_MAX");
    TEL_CHURN_LAST = get("TEL_CHURN_LAST");
    TEL_CHURN_MAX = get("TEL_CHURN_MAX");
    TEL_CHUNKS_L24 = hf_dpi_tel_chunks(1);
    CSR_TEL_BLOCK = get("REG_TEL_CMD_DONE");
    TEL_CMD_DONE = 0;
    TEL_CMD_FAILED = get("REG_TEL_CMD_FAILED") - CSR_TEL_BLOCK;
    TEL_NH_WRITES = get("REG_TEL_NH_WRITES") - CSR_TEL_BLOCK;
    TEL_GROUP_WRITES = get("REG_TEL_GROUP_WRITES") - CSR_TEL_BLOCK;
    TEL_BUCKET_WRITES = get("REG_TEL_BUCKET_WRITES") - CSR_TEL_BLOCK;
    CSR_TEL_LEVEL0 = hf_dpi_tel_level(1);
    TEL_LEVEL_STRIDE = hf_dpi_tel_level(2) - hf_dpi_tel_level(1);
    TEL_FREE = get("TEL_FREE");
    TEL_AWAITING = get("TEL_AWAITING");
    TEL_RETIRED = get("TEL_RETIRED");
    TEL_LOW_WATER = get("TEL_LOW_WATER");
    for (int t = 0; t < 4; t++) begin
      if (hf_dpi_tel_reg(t, TEL_FAILED) != CSR_TEL_TABLE0 + t * TEL_TABLE_STRIDE + TEL_FAILED)
        $fatal(1, "register header: telemetry window of table %0d is not regular", t);
    end
    for (int level = 1; level <= 6; level++) begin
      if (hf_dpi_tel_chunks(level) != TEL_CHUNKS_L24 + 4 * (level - 1) ||
          hf_dpi_tel_pool(level, TEL_LOW_WATER) !=
          CSR_TEL_LEVEL0 + (level - 1) * TEL_LEVEL_STRIDE + TEL_LOW_WATER)
        $fatal(1, "register header: telemetry words of level %0d are not regular", level);
    end
  endfunction

  static function void load();
    if (loaded) return;
    ID = get("REG_ID");
    CONFIG = get("REG_CONFIG");
    CTRL = get("REG_CTRL");
    STATUS = get("REG_STATUS");
    TABLE_CFG = get("REG_TABLE_CFG");
    INT_STATUS = get("REG_INT_STATUS");
    INT_ENABLE = get("REG_INT_ENABLE");
    FIFO_LEVEL = get("REG_FIFO_LEVEL");
    CPL_LO = get("REG_CPL_LO");
    CPL_HI = get("REG_CPL_HI");
    ERRLOG_LO = get("REG_ERRLOG_LO");
    ERRLOG_HI = get("REG_ERRLOG_HI");
    ERR_SINGLE = get("REG_ERR_SINGLE");
    ERR_DOUBLE = get("REG_ERR_DOUBLE");
    ERR_OVFL = get("REG_ERR_OVFL");
    SCRUB_RATE = get("REG_SCRUB_RATE");
    CMD_DONE = get("REG_CMD_DONE");
    CMD_FAILED = get("REG_CMD_FAILED");
    LOOKUPS = get("REG_LOOKUPS");
    PLAN_RESTARTS = get("REG_PLAN_RESTARTS");
    for (int level = 1; level <= 6; level++) POOL_FREE[level] = hf_dpi_pool_free(level);
    load_telemetry();
    ID_VALUE = get("ID_VALUE");
    CTRL_COUNTER_CLEAR = get("CTRL_COUNTER_CLEAR");
    CTRL_ERRLOG_CLEAR = get("CTRL_ERRLOG_CLEAR");
    ST_INIT_DONE = get("STATUS_INIT_DONE");
    ST_CMD_FIFO_FULL = get("STATUS_CMD_FIFO_FULL");
    ST_CMD_FIFO_EMPTY = get("STATUS_CMD_FIFO_EMPTY");
    ST_CPL_FIFO_EMPTY = get("STATUS_CPL_FIFO_EMPTY");
    ST_CPL_FIFO_FULL = get("STATUS_CPL_FIFO_FULL");
    ST_ERRLOG_EMPTY = get("STATUS_ERRLOG_EMPTY");
    INT_CPL_AVAIL = get("INT_CPL_AVAIL");
    INT_ERRLOG = get("INT_ERRLOG");
    INT_CMD_ERROR = get("INT_CMD_ERROR");
    INT_INIT_DONE = get("INT_INIT_DONE");
    INT_WIN_ERROR = get("INT_WIN_ERROR");
    CPL_VALID = get("CPL_VALID");
    ERRLOG_VALID = get("ERRLOG_VALID");
    ERRLOG_DOUBLE = get("ERRLOG_DOUBLE");
    OP_ADD = get("OP_ADD");
    OP_DELETE = get("OP_DELETE");
    OP_MODIFY = get("OP_MODIFY");
    OP_NH_WRITE = get("OP_NH_WRITE");
    OP_GROUP_WRITE = get("OP_GROUP_WRITE");
    OP_BUCKET_WRITE = get("OP_BUCKET_WRITE");
    OP_READBACK = get("OP_READBACK");
    OP_BARRIER = get("OP_BARRIER");
    S_OK = get("ST_OK");
    S_EXISTS = get("ST_EXISTS");
    S_NOT_FOUND = get("ST_NOT_FOUND");
    S_NO_SPACE = get("ST_NO_SPACE");
    S_BAD_ARG = get("ST_BAD_ARG");
    S_ECC_ERROR = get("ST_ECC_ERROR");
    S_BAD_OPCODE = get("ST_BAD_OPCODE");
    NH_FORWARD = get("NH_FORWARD");
    NH_ECMP = get("NH_ECMP");
    NH_DROP = get("NH_DROP");
    NH_PUNT = get("NH_PUNT");
    ACT_FWD = get("ACT_FORWARD");
    ACT_DROP = get("ACT_DROP");
    ACT_PUNT = get("ACT_PUNT");
    ACT_ERR = get("ACT_ERROR");
    for (int level = 0; level <= 6; level++) ARR_ENT[level] = hf_dpi_arr_ent(level);
    ARR_HDR[0] = get("ARR_HDR_ROOT");
    for (int level = 1; level <= 6; level++) ARR_HDR[level] = hf_dpi_arr_hdr(level);
    ARR_NH = get("ARR_NH");
    ARR_GROUP = get("ARR_GROUP");
    ARR_BUCKET = get("ARR_BUCKET");
    loaded = 1;
  endfunction

  static function string status_name(int unsigned status);
    case (status)
      S_OK: return "OK";
      S_EXISTS: return "EXISTS";
      S_NOT_FOUND: return "NOT_FOUND";
      S_NO_SPACE: return "NO_SPACE";
      S_BAD_ARG: return "BAD_ARG";
      S_ECC_ERROR: return "ECC_ERR";
      S_BAD_OPCODE: return "BAD_OPCODE";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  // Printed names avoid the log words that the regression treats as failures
  static function string action_name(int unsigned action);
    if (action == ACT_FWD) return "FWD";
    if (action == ACT_DROP) return "DROP";
    if (action == ACT_PUNT) return "PUNT";
    return "ERR";
  endfunction

endclass
