// =============================================================================
// hf_planner_decode.sv : command decode and argument checks
// =============================================================================

`include "hf_assert.svh"

module hf_planner_decode
  import hf_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input hf_table_cfg_t [NUM_TABLES-1:0] table_cfg_i,
    input hf_cmd_t                        cmd_i,
    input logic          [     SEQ_W-1:0] seq_i,
    input logic                           load_i,

    // Decisions in the decode cycle
    output logic             bad_opcode_o,
    output logic             bad_arg_o,
    output logic             root_route_o,
    output logic             root_level_o,
    output logic             single_word_o,
    output hf_rd_req_t       walk_req_o,
    output hf_rd_req_t       rb_req_o,
    output logic       [1:0] rb_lane_o,
    output hf_wq_op_t        shared_op_o,

    // Fields held for the rest of the command
    output logic       [       LEVEL_W-1:0] target_o,
    output logic       [        ELEN_W-1:0] level_length_o,
    output logic       [              63:0] prefix_o,
    output hf_header_t                      new_header_o,
    output logic                            repl_own_o,
    output logic       [        ELEN_W-1:0] repl_length_o,
    output logic       [     ROOT_BITS-1:0] range_base_o,
    output logic       [ROOT_BITS-LANE_W:0] range_words_o,
    output logic       [         LANES-1:0] range_lanes_o
);

  localparam int unsigned IDX_W = ROOT_BITS;
  localparam int unsigned WORDS_W = ROOT_BITS - LANE_W + 1;

  logic                     is_delete;
  logic                     ipv6;
  logic       [ PLEN_W-1:0] max_length;
  logic       [ PLEN_W-1:0] length;
  logic       [LEVEL_W-1:0] target;
  logic       [ ELEN_W-1:0] level_length;
  logic       [       63:0] prefix_masked;
  hf_header_t               new_header;
  logic                     repl_own;
  logic       [ ELEN_W-1:0] repl_level_length;
  logic       [  IDX_W-1:0] range_base;
  logic       [WORDS_W-1:0] range_words;
  logic       [  LANES-1:0] range_lanes;
  logic                     rb_valid;

  assign is_delete  = (cmd_i.opcode == 8'(OP_DELETE));
  assign ipv6       = table_cfg_i[cmd_i.tbl].ipv6;
  assign max_length = ipv6 ? PLEN_W'(IPV6_DEPTH) : PLEN_W'(IPV4_DEPTH);
  assign length     = cmd_i.length;

  // ===========================================================================
  // Prefix fields
  // ===========================================================================

  always_comb begin
    logic [PLEN_W-1:0] span;
    logic [PLEN_W-1:0] words_log;
    logic [ IDX_W-1:0] index;

    // Target level and length within it
    if (length <= PLEN_W'(ROOT_BITS)) begin
      target = '0;
    end else begin
      target = LEVEL_W'((length - PLEN_W'(ROOT_BITS) + PLEN_W'(STRIDE - 1)) >> $clog2(STRIDE));
    end
    level_length = ELEN_W'(length - level_base(target));
    prefix_masked = cmd_i.prefix & ~(64'hffff_ffff_ffff_ffff >> length);

    // Entry range of the prefix at its level. The masked prefix already
    // clears the index bits below the length, so the base needs only its
    // lane bits cleared, which keeps the range size off this path.
    index = key_index(prefix_masked, target);
    if (target == '0) begin
      span = PLEN_W'(ROOT_BITS) - length;
    end else begin
      span = PLEN_W'(STRIDE) - PLEN_W'(level_length);
    end
    range_base  = index;
    words_log   = (span > PLEN_W'(LANE_W)) ? span - PLEN_W'(LANE_W) : '0;
    range_words = WORDS_W'(1) << words_log;
    case (span)
      7'd0:    range_lanes = LANES'(1) << index[LANE_W-1:0];
      7'd1:    range_lanes = 4'b0011 << {index[1], 1'b0};
      default: range_lanes = '1;
    endcase

    // Replacement route of a delete
    repl_own          = cmd_i.repl_valid && (cmd_i.repl_length > level_base(target));
    repl_level_length = ELEN_W'(cmd_i.repl_length - level_base(target));

    // Header value that children and the root receive
    new_header.valid  = 1'b1;
    new_header.length = length;
    new_header.nh     = cmd_i.nh;
    if (is_delete) begin
      new_header.valid  = cmd_i.repl_valid;
      new_header.length = cmd_i.repl_valid ? cmd_i.repl_length : '0;
      new_header.nh     = cmd_i.repl_valid ? cmd_i.nh : '0;
    end
  end

  assign root_route_o  = (length == '0);
  assign root_level_o  = (target == '0);
  assign single_word_o = (range_words == WORDS_W'(1));
  assign walk_req_o    = entry_addr('0, cmd_i.tbl, '0, key_index(prefix_masked, '0));

  // ===========================================================================
  // Readback address
  // ===========================================================================

  always_comb begin
    logic [5:0] array;
    logic [2:0] level;
    array     = cmd_i.array;
    level     = array[2:0];
    rb_valid  = 1'b0;
    rb_req_o  = '0;
    rb_lane_o = '0;
    if (array == 6'(ARR_ENT_L16)) begin
      rb_valid  = (cmd_i.index < 24'(1 << ROOT_BITS));
      rb_req_o  = entry_addr('0, cmd_i.tbl, '0, cmd_i.index[IDX_W-1:0]);
      rb_lane_o = cmd_i.index[LANE_W-1:0];
    end else if (array < 6'(NUM_LEVELS)) begin
      rb_valid = (cmd_i.index[23:STRIDE] < 16'(pool_chunks(int'(level))));
      rb_req_o = entry_addr(level, cmd_i.tbl, cmd_i.index[STRIDE+:CHUNK_W],
                            IDX_W'(cmd_i.index[STRIDE-1:0]));
      rb_lane_o = cmd_i.index[LANE_W-1:0];
    end else if (array == 6'(ARR_HDR_ROOT)) begin
      rb_valid       = 1'b1;
      rb_req_o.array = ARR_HDR_ROOT;
      rb_req_o.row   = ROW_W'(cmd_i.tbl);
    end else if (array > 6'(ARR_HDR_ROOT) && array < 6'(8 + NUM_LEVELS)) begin
      rb_valid = (cmd_i.index < 24'(pool_chunks(int'(level))));
      rb_req_o = header_addr(level, cmd_i.index[CHUNK_W-1:0]);
    end else if (array == 6'(ARR_NH)) begin
      rb_valid = (cmd_i.index < 24'(NUM_NH));
    end else if (array == 6'(ARR_GROUP)) begin
      rb_valid = (cmd_i.index < 24'(NUM_GROUPS));
    end else if (array == 6'(ARR_BUCKET)) begin
      rb_valid = (cmd_i.index < 24'(NUM_BUCKETS));
    end
    if (array >= 6'(ARR_NH)) begin
      rb_req_o.array = hf_array_e'(array);
      rb_req_o.bank  = cmd_i.index[BANK_W-1:0];
      rb_req_o.row   = ROW_W'(cmd_i.index >> BANK_W);
    end
  end

  // ===========================================================================
  // Argument checks
  // ===========================================================================

  always_comb begin
    logic [10:0] count;
    logic [17:0] base;
    count = cmd_i.data[28:18];
    base = cmd_i.data[17:0];
    bad_opcode_o = !(cmd_i.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY),
                                          8'(OP_NH_WRITE), 8'(OP_GROUP_WRITE),
                                          8'(OP_BUCKET_WRITE), 8'(OP_READBACK), 8'(OP_BARRIER)});
    bad_arg_o = 1'b0;
    unique case (cmd_i.opcode)
      8'(OP_ADD), 8'(OP_MODIFY): begin
        bad_arg_o = (length > max_length) || (32'(cmd_i.nh) >= NUM_NH);
      end
      8'(OP_DELETE): begin
        bad_arg_o = (length > max_length) ||
            (cmd_i.repl_valid && ((cmd_i.repl_length >= length) || (32'(cmd_i.nh) >= NUM_NH)));
      end
      8'(OP_NH_WRITE): begin
        bad_arg_o = (32'(cmd_i.index) >= NUM_NH) ||
            ((cmd_i.data[19:18] == 2'(NH_ECMP)) && (32'(cmd_i.data[17:0]) >= NUM_GROUPS));
      end
      8'(OP_GROUP_WRITE): begin
        bad_arg_o = (32'(cmd_i.index) >= NUM_GROUPS) ||
            ((count != '0) && ((count < 11'd16) || (count > 11'd1024))) ||
            ((32'(base) + 32'(count)) > NUM_BUCKETS);
      end
      8'(OP_BUCKET_WRITE): begin
        bad_arg_o = (32'(cmd_i.index) >= NUM_BUCKETS);
      end
      8'(OP_READBACK): begin
        bad_arg_o = !rb_valid;
      end
      default: bad_arg_o = 1'b0;
    endcase
  end

  // ===========================================================================
  // Next hop, group and bucket writes
  // ===========================================================================

  always_comb begin
    hf_rd_req_t addr;
    logic [WORD_DATA_W-1:0] data;
    addr.bank = cmd_i.index[BANK_W-1:0];
    addr.row  = ROW_W'(cmd_i.index >> BANK_W);
    data      = '0;
    unique case (cmd_i.opcode)
      8'(OP_NH_WRITE): begin
        addr.array = ARR_NH;
        data       = WORD_DATA_W'(cmd_i.data[NH_DATA_W-1:0]);
      end
      8'(OP_GROUP_WRITE): begin
        addr.array = ARR_GROUP;
        data       = WORD_DATA_W'(cmd_i.data[GROUPE_DATA_W-1:0]);
      end
      default: begin
        addr.array = ARR_BUCKET;
        data       = WORD_DATA_W'(cmd_i.data[BUCKETE_DATA_W-1:0]);
      end
    endcase
    shared_op_o = make_op(seq_i, WQ_LIVE, addr, '1, data);
  end

  // ===========================================================================
  // Held fields
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_o       <= '0;
      level_length_o <= '0;
      prefix_o       <= '0;
      new_header_o   <= '0;
      repl_own_o     <= 1'b0;
      repl_length_o  <= '0;
      range_base_o   <= '0;
      range_words_o  <= '0;
      range_lanes_o  <= '0;
    end else if (load_i) begin
      target_o       <= target;
      level_length_o <= level_length;
      prefix_o       <= prefix_masked;
      new_header_o   <= new_header;
      repl_own_o     <= repl_own;
      repl_length_o  <= repl_level_length;
      range_base_o   <= range_base & ~IDX_W'(LANES - 1);
      range_words_o  <= range_words;
      range_lanes_o  <= range_lanes;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic route_cmd;
  assign route_cmd = load_i && !bad_arg_o &&
      (cmd_i.opcode inside {8'(OP_ADD), 8'(OP_DELETE), 8'(OP_MODIFY)});

  `HF_ASSERT(a_target_in_range, route_cmd |-> (32'(target) < NUM_LEVELS))
  `HF_ASSERT(a_range_in_chunk, route_cmd |-> (32'(range_words) <= (1 << (ROOT_BITS - LANE_W))))
  `HF_ASSERT(a_lanes_present, route_cmd |-> (range_lanes != '0))
  `HF_ASSERT(
      a_base_aligned,
      route_cmd |-> (range_base & IDX_W'(range_words * WORDS_W'(LANES) - 1'b1) & ~IDX_W'(LANES - 1)) == '0)
  `HF_ASSERT_KNOWN(a_known_held, {target_o, range_words_o, range_lanes_o})

  // Reserved fields and the tag are not decoded
  logic unused;
  assign unused = ^{cmd_i.rsvd3, cmd_i.rsvd2, cmd_i.rsvd0_hi, cmd_i.rsvd0_mid, cmd_i.rsvd0_lo,
                    cmd_i.tag};

endmodule
