// =============================================================================
// hf_ag_planner_stimulus.svh : random commands and words for planner benches
// =============================================================================

// Included inside the bench module, which sets POOL and the odds, one in N,
// of a raw command (RAW_CMD_ODDS) and of single and double read errors
// (SINGLE_ODDS, DOUBLE_ODDS).

  // Route commands of one table, mostly well formed, over the short keys
  function automatic hf_cmd_t random_cmd();
    hf_cmd_t cmd;
    cmd = '0;
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: cmd.opcode = 8'(OP_ADD);
      4, 5, 6:    cmd.opcode = 8'(OP_DELETE);
      7:          cmd.opcode = 8'(OP_MODIFY);
      default:    cmd.opcode = 8'($urandom_range(8, 4));
    endcase
    cmd.tbl = TABLE_W'($urandom_range(3) == 0);
    cmd.tag = SWTAG_W'($urandom);
    cmd.length = PLEN_W'(($urandom_range(1) == 0) ? $urandom_range(MAX_DEPTH, ROOT_BITS + 1) :
                         $urandom_range(MAX_DEPTH + 1));
    cmd.prefix = {KEY_W'($urandom_range(3)), {(64 - KEY_W) {1'b0}}};
    cmd.nh = NH_IDX_W'($urandom_range(NUM_NH - 1));
    cmd.repl_valid = $urandom_range(1);
    cmd.repl_length = PLEN_W'($urandom_range(MAX_DEPTH));
    cmd.index = 24'($urandom_range(NUM_NH - 1));
    cmd.data = $urandom;
    if ($urandom_range(RAW_CMD_ODDS - 1) == 0) begin
      cmd = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    return cmd;
  endfunction

  // Entry words hold pivots only into the pool, and none at the last level
  function automatic hf_rd_rsp_t random_rsp(bit last_level);
    hf_rd_rsp_t rsp;
    hf_word_t   word;
    rsp  = '0;
    word = hf_word_t'({$urandom, $urandom, $urandom, $urandom});
    for (int lane = 0; lane < LANES; lane++) begin
      if (word[lane].child) begin
        word[lane].child   = !last_level;
        word[lane].payload = PAYLOAD_W'($urandom_range(POOL - 1));
      end
    end
    rsp.data   = WORD_DATA_W'(word);
    rsp.single = ($urandom_range(SINGLE_ODDS - 1) == 0);
    rsp.double = ($urandom_range(DOUBLE_ODDS - 1) == 0);
    return rsp;
  endfunction

  // A pop answers with the lowest free chunk, as the proof assumes
  function automatic logic [CHUNK_W-1:0] free_chunk();
    for (int c = 0; c < POOL; c++) begin
      if (u_harness.chunk_q[c] == u_harness.CHUNK_FREE) begin
        return CHUNK_W'(c);
      end
    end
    return '0;
  endfunction
