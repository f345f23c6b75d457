// =============================================================================
// hf_coverage.svh : Test plan cover points
// =============================================================================

class hf_coverage;

  // ===========================================================================
  // Codes as bin indices
  // ===========================================================================

  // The codes come from the register header at run time, so the covergroups
  // bin these fixed indices instead.
  localparam int unsigned OpAdd = 0;
  localparam int unsigned OpDelete = 1;
  localparam int unsigned OpModify = 2;
  localparam int unsigned OpNhWrite = 3;
  localparam int unsigned OpGroupWrite = 4;
  localparam int unsigned OpBucketWrite = 5;
  localparam int unsigned OpReadback = 6;
  localparam int unsigned OpBarrier = 7;
  localparam int unsigned OpUndefined = 8;

  localparam int unsigned StOk = 0;
  localparam int unsigned StExists = 1;
  localparam int unsigned StNotFound = 2;
  localparam int unsigned StNoSpace = 3;
  localparam int unsigned StBadArg = 4;
  localparam int unsigned StEccError = 5;
  localparam int unsigned StBadOpcode = 6;
  localparam int unsigned StOther = 7;

  // Register index: the header's offsets in order, then unmapped, then any
  // word of the telemetry page
  localparam int unsigned NumRegs = 28;
  localparam int unsigned RegUnmapped = NumRegs;
  localparam int unsigned RegPage = NumRegs + 1;

  function automatic int unsigned op_index(int unsigned opcode);
    if (opcode == hf_regs::OP_ADD) return OpAdd;
    if (opcode == hf_regs::OP_DELETE) return OpDelete;
    if (opcode == hf_regs::OP_MODIFY) return OpModify;
    if (opcode == hf_regs::OP_NH_WRITE) return OpNhWrite;
    if (opcode == hf_regs::OP_GROUP_WRITE) return OpGroupWrite;
    if (opcode == hf_regs::OP_BUCKET_WRITE) return OpBucketWrite;
    if (opcode == hf_regs::OP_READBACK) return OpReadback;
    if (opcode == hf_regs::OP_BARRIER) return OpBarrier;
    return OpUndefined;
  endfunction

  function automatic int unsigned status_index(int unsigned status);
    if (status == hf_regs::S_OK) return StOk;
    if (status == hf_regs::S_EXISTS) return StExists;
    if (status == hf_regs::S_NOT_FOUND) return StNotFound;
    if (status == hf_regs::S_NO_SPACE) return StNoSpace;
    if (status == hf_regs::S_BAD_ARG) return StBadArg;
    if (status == hf_regs::S_ECC_ERROR) return StEccError;
    if (status == hf_regs::S_BAD_OPCODE) return StBadOpcode;
    return StOther;
  endfunction

  function automatic int unsigned action_index(int unsigned action);
    if (action == hf_regs::ACT_FWD) return 0;
    if (action == hf_regs::ACT_DROP) return 1;
    if (action == hf_regs::ACT_PUNT) return 2;
    return 3;
  endfunction

  // Entries of levels 0 to 6, headers of levels 0 (root) to 6, next hop,
  // group, bucket
  function automatic int unsigned array_index(int unsigned array);
    for (int level = 0; level <= 6; level++) begin
      if (array == hf_regs::ARR_ENT[level]) return level;
      if (array == hf_regs::ARR_HDR[level]) return 7 + level;
    end
    if (array == hf_regs::ARR_NH) return 14;
    if (array == hf_regs::ARR_GROUP) return 15;
    if (array == hf_regs::ARR_BUCKET) return 16;
    return 17;
  endfunction

  function automatic int unsigned reg_index(int unsigned addr);
    int unsigned offsets[NumRegs];
    offsets = '{
        hf_regs::ID,
        hf_regs::CONFIG,
        hf_regs::CTRL,
        hf_regs::STATUS,
        hf_regs::TABLE_CFG,
        hf_regs::INT_STATUS,
        hf_regs::INT_ENABLE,
        hf_regs::FIFO_LEVEL,
        hf_regs::CPL_LO,
        hf_regs::CPL_HI,
        hf_regs::ERRLOG_LO,
        hf_regs::ERRLOG_HI,
        hf_regs::ERR_SINGLE,
        hf_regs::ERR_DOUBLE,
        hf_regs::ERR_OVFL,
        hf_regs::SCRUB_RATE,
        hf_regs::CMD_DONE,
        hf_regs::CMD_FAILED,
        hf_regs::LOOKUPS,
        hf_regs::PLAN_RESTARTS,
        hf_regs::POOL_FREE[1],
        hf_regs::POOL_FREE[2],
        hf_regs::POOL_FREE[3],
        hf_regs::POOL_FREE[4],
        hf_regs::POOL_FREE[5],
        hf_regs::POOL_FREE[6],
        hf_regs::CSR_SNAPSHOT,
        hf_regs::CSR_CHURN_INTERVAL
    };
    foreach (offsets[i]) if (addr == offsets[i]) return i;
    if (addr >= hf_regs::CSR_TEL_TABLE0 &&
        addr < hf_regs::CSR_TEL_LEVEL0 + 6 * hf_regs::TEL_LEVEL_STRIDE)
      return RegPage;
    return RegUnmapped;
  endfunction

  // ===========================================================================
  // Completions
  // ===========================================================================

  covergroup cg_command with function sample (int unsigned op, int unsigned status);
    cp_op: coverpoint op {
      bins add = {OpAdd};
      bins delete = {OpDelete};
      bins modify = {OpModify};
      bins nh_write = {OpNhWrite};
      bins group_write = {OpGroupWrite};
      bins bucket_write = {OpBucketWrite};
      bins readback = {OpReadback};
      bins barrier = {OpBarrier};
      bins undefined = {OpUndefined};
    }
    cp_status: coverpoint status {
      bins ok = {StOk};
      bins exists = {StExists};
      bins not_found = {StNotFound};
      bins no_space = {StNoSpace};
      bins bad_arg = {StBadArg};
      bins ecc_error = {StEccError};
      bins bad_opcode = {StBadOpcode};
    }
    // Outcomes that the specification gives for each opcode
    cp_outcome: coverpoint op * 8 + status {
      bins add_ok = {OpAdd * 8 + StOk};
      bins add_exists = {OpAdd * 8 + StExists};
      bins add_no_space = {OpAdd * 8 + StNoSpace};
      bins add_bad_arg = {OpAdd * 8 + StBadArg};
      bins delete_ok = {OpDelete * 8 + StOk};
      bins delete_not_found = {OpDelete * 8 + StNotFound};
      bins delete_bad_arg = {OpDelete * 8 + StBadArg};
      bins modify_ok = {OpModify * 8 + StOk};
      bins modify_not_found = {OpModify * 8 + StNotFound};
      bins modify_bad_arg = {OpModify * 8 + StBadArg};
      bins nh_write_ok = {OpNhWrite * 8 + StOk};
      bins nh_write_bad_arg = {OpNhWrite * 8 + StBadArg};
      bins group_write_ok = {OpGroupWrite * 8 + StOk};
      bins group_write_bad_arg = {OpGroupWrite * 8 + StBadArg};
      bins bucket_write_ok = {OpBucketWrite * 8 + StOk};
      bins bucket_write_bad_arg = {OpBucketWrite * 8 + StBadArg};
      bins readback_ok = {OpReadback * 8 + StOk};
      bins readback_bad_arg = {OpReadback * 8 + StBadArg};
      bins readback_ecc_error = {OpReadback * 8 + StEccError};
      bins barrier_ok = {OpBarrier * 8 + StOk};
      bins undefined_bad_opcode = {OpUndefined * 8 + StBadOpcode};
    }
  endgroup

  // Route commands by length, crossed with the opcode, per table family
  covergroup cg_route_ipv4 with function sample (int unsigned op, int unsigned length);
    cp_op: coverpoint op {
      bins add = {OpAdd};
      bins delete = {OpDelete};
      bins modify = {OpModify};
    }
    cp_length: coverpoint length {
      bins length[] = {[0 : 32]};
      bins past_width = {33};
    }
    x_op_length: cross cp_op, cp_length;
  endgroup

  covergroup cg_route_ipv6 with function sample (int unsigned op, int unsigned length);
    cp_op: coverpoint op {
      bins add = {OpAdd};
      bins delete = {OpDelete};
      bins modify = {OpModify};
    }
    cp_length: coverpoint length {
      bins length[] = {[0 : 64]};
      bins past_width = {65};
    }
    x_op_length: cross cp_op, cp_length;
  endgroup

  covergroup cg_route_table with function sample (int unsigned op, int unsigned table_id);
    cp_op: coverpoint op {
      bins add = {OpAdd};
      bins delete = {OpDelete};
      bins modify = {OpModify};
    }
    cp_table: coverpoint table_id {bins table_id[] = {[0 : 3]};}
    x_op_table: cross cp_op, cp_table;
  endgroup

  covergroup cg_readback with function sample (int unsigned array);
    cp_array: coverpoint array {
      bins entries[] = {[0 : 6]};
      bins root_header = {7};
      bins headers[] = {[8 : 13]};
      bins next_hop = {14};
      bins group = {15};
      bins bucket = {16};
    }
  endgroup

  // ===========================================================================
  // Lookup results
  // ===========================================================================

  // One covergroup per table family, because a cross of length and family
  // would hold IPv4 bins past level 32 that no lookup can reach, and Verilator
  // ignores the binsof that would exclude them
  covergroup cg_result_ipv4 with function sample (
      int unsigned action, int unsigned length, bit several
  );
    cp_action: coverpoint action {
      bins forward = {0};
      bins drop = {1};
      bins punt = {2};
      bins error = {3};
    }
    cp_length: coverpoint length {
      bins none = {0};
      bins level_16 = {[1 : 16]};
      bins level_24 = {[17 : 24]};
      bins level_32 = {[25 : 32]};
    }
    cp_versions: coverpoint several {bins one = {0}; bins several = {1};}
  endgroup

  covergroup cg_result_ipv6 with function sample (
      int unsigned action, int unsigned length, bit several
  );
    cp_action: coverpoint action {
      bins forward = {0};
      bins drop = {1};
      bins punt = {2};
      bins error = {3};
    }
    cp_length: coverpoint length {
      bins none = {0};
      bins level_16 = {[1 : 16]};
      bins level_24 = {[17 : 24]};
      bins level_32 = {[25 : 32]};
      bins level_40 = {[33 : 40]};
      bins level_48 = {[41 : 48]};
      bins level_56 = {[49 : 56]};
      bins level_64 = {[57 : 64]};
    }
    cp_versions: coverpoint several {bins one = {0}; bins several = {1};}
  endgroup

  // ===========================================================================
  // Register port and command window
  // ===========================================================================

  covergroup cg_register with function sample (int unsigned index, bit write, bit error);
    cp_register: coverpoint index {
      bins register[] = {[0 : NumRegs - 1]};
      bins unmapped = {RegUnmapped};
      bins telemetry_page = {RegPage};
    }
    cp_direction: coverpoint write {bins read = {0}; bins write = {1};}
    cp_response: coverpoint error {bins okay = {0}; bins slverr = {1};}
    x_register_direction: cross cp_register, cp_direction;
  endgroup

  covergroup cg_interrupt with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins cpl_avail = {0};
      bins errlog = {1};
      bins cmd_error = {2};
      bins init_done = {3};
      bins win_error = {4};
    }
  endgroup

  covergroup cg_window with function sample (
      int unsigned beats, bit error, bit stalled, bit read
  );
    cp_beats: coverpoint beats {
      bins one = {1};
      bins command = {4};
      bins short_burst = {[2 : 3], [5 : 16]};
      bins long_burst = {[17 : 256]};
    }
    cp_response: coverpoint error {bins okay = {0}; bins slverr = {1};}
    cp_stalled: coverpoint stalled {bins flowing = {0}; bins wready_low = {1};}
    cp_kind: coverpoint read {bins write = {0}; bins read = {1};}

    // A read burst is always answered with SLVERR, so the kind and response are
    // binned together without a read with OKAY
    cp_kind_response: coverpoint {read, error} {
      bins write_okay = {2'b00};
      bins write_slverr = {2'b01};
      bins read_slverr = {2'b11};
    }
  endgroup

  // ===========================================================================
  // Error log and reset
  // ===========================================================================

  covergroup cg_errlog with function sample (int unsigned source, int unsigned array, bit double);
    cp_source: coverpoint source {bins source[] = {[0 : 3]};}
    cp_array: coverpoint array {
      bins entries = {[0 : 6]};
      bins headers = {[7 : 13]};
      bins resolver = {[14 : 16]};
    }
    cp_double: coverpoint double {bins single = {0}; bins double = {1};}
    x_source_double: cross cp_source, cp_double;
  endgroup

  // ===========================================================================
  // Telemetry
  // ===========================================================================

  // One sample per table and snapshot, after the snapshot's page is read
  covergroup cg_telemetry with function sample (
      int signed routes, bit failed, bit latency, bit churn, bit retired
  );
    cp_routes: coverpoint routes {
      bins negative = {[$ : -1]};
      bins zero = {0};
      bins positive = {[1 : $]};
    }
    cp_failed: coverpoint failed {bins none = {0}; bins some = {1};}
    cp_latency: coverpoint latency {bins none = {0}; bins some = {1};}
    cp_churn: coverpoint churn {bins quiet = {0}; bins changes = {1};}
    cp_retired: coverpoint retired {bins none = {0}; bins some = {1};}
  endgroup

  covergroup cg_reset with function sample (bit in_init, bit commands_pending);
    cp_init: coverpoint in_init {bins after_init = {0}; bins in_init = {1};}
    cp_pending: coverpoint commands_pending {bins idle = {0}; bins mid_command = {1};}
  endgroup

  function new();
    cg_command = new();
    cg_route_ipv4 = new();
    cg_route_ipv6 = new();
    cg_route_table = new();
    cg_readback = new();
    cg_result_ipv4 = new();
    cg_result_ipv6 = new();
    cg_register = new();
    cg_interrupt = new();
    cg_window = new();
    cg_errlog = new();
    cg_telemetry = new();
    cg_reset = new();
  endfunction

  // ===========================================================================
  // Sampling from monitored transactions
  // ===========================================================================

  // A completion matched to its command
  function void command_done(hf_cmd cmd, int unsigned status, bit ipv6);
    int unsigned op = op_index(cmd.opcode);
    int unsigned code = status_index(status);
    cg_command.sample(op, code);
    if (op <= OpModify && (code == StOk || code == StBadArg)) begin
      if (ipv6) cg_route_ipv6.sample(op, cmd.length);
      else cg_route_ipv4.sample(op, cmd.length);
      if (code == StOk) cg_route_table.sample(op, cmd.table_id);
    end
    if (op == OpReadback && code == StOk) cg_readback.sample(array_index(cmd.array));
  endfunction

  function void result(int unsigned action, bit ipv6, int unsigned length, bit several);
    if (ipv6) cg_result_ipv6.sample(action_index(action), length, several);
    else cg_result_ipv4.sample(action_index(action), length, several);
  endfunction

  function void register_access(int unsigned addr, bit write, bit [1:0] resp, bit [31:0] data);
    cg_register.sample(reg_index(addr), write, resp != 0);
    if (write || resp != 0) return;
    if (addr == hf_regs::INT_STATUS) begin
      if (data & hf_regs::INT_CPL_AVAIL) cg_interrupt.sample(0);
      if (data & hf_regs::INT_ERRLOG) cg_interrupt.sample(1);
      if (data & hf_regs::INT_CMD_ERROR) cg_interrupt.sample(2);
      if (data & hf_regs::INT_INIT_DONE) cg_interrupt.sample(3);
      if (data & hf_regs::INT_WIN_ERROR) cg_interrupt.sample(4);
    end
    if (addr == hf_regs::ERRLOG_LO && (data & hf_regs::ERRLOG_VALID)) begin
      cg_errlog.sample(hf_dpi_errlog_source(data), array_index(hf_dpi_errlog_array(data)),
                       (data & hf_regs::ERRLOG_DOUBLE) != 0);
    end
  endfunction

  function void window_burst(int unsigned beats, bit error, bit stalled, bit read);
    cg_window.sample(beats, error, stalled, read);
  endfunction

  function void telemetry(int signed routes, bit failed, bit latency, bit churn, bit retired);
    cg_telemetry.sample(routes, failed, latency, churn, retired);
  endfunction

  function void reset(bit in_init, bit commands_pending);
    cg_reset.sample(in_init, commands_pending);
  endfunction

endclass
