// =============================================================================
// hf_chunk_alloc.sv : chunk free list, metadata and reclamation
// =============================================================================

`include "hf_assert.svh"

module hf_chunk_alloc
  import hf_pkg::*;
#(
    parameter int unsigned LEVEL = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  logic               pop_req_i,
    output logic               pop_valid_o,
    output logic [CHUNK_W-1:0] pop_id_o,
    output logic               pop_err_o,
    input  logic               push_i,
    input  logic [CHUNK_W-1:0] push_id_i,
    output logic [       15:0] free_count_o,
    output logic [       15:0] reclaiming_o,

    // Accounting
    output logic [POOL_COUNT_W-1:0] retired_o,
    output logic                    idle_o,

    // Metadata
    input  logic                   meta_rd_req_i,
    input  logic     [CHUNK_W-1:0] meta_rd_id_i,
    output logic                   meta_rd_valid_o,
    output hf_meta_t               meta_rd_data_o,
    output logic                   meta_rd_double_o,
    input  logic                   meta_wr_i,
    input  logic     [CHUNK_W-1:0] meta_wr_id_i,
    input  hf_meta_t               meta_wr_data_i,

    // Reclamation
    input  logic                       reclaim_i,
    input  logic         [CHUNK_W-1:0] reclaim_id_i,
    input  logic         [  SEQ_W-1:0] reclaim_seq_i,
    input  logic                       done_valid_i,
    input  logic         [  SEQ_W-1:0] done_seq_i,
    input  logic                       drained_i,
    output hf_bank_acc_t               clean_ent_o,
    input  logic                       clean_ent_gnt_i,
    output hf_bank_acc_t               clean_hdr_o,
    input  logic                       clean_hdr_gnt_i,

    // Scrub read-modify-writes in flight on this level's entries and headers
    input  hf_bank_acc_t scrub_ent_i,
    output logic         scrub_ent_free_o,
    input  hf_bank_acc_t scrub_hdr_i,
    output logic         scrub_hdr_free_o,

    output logic        init_done_o,
    output hf_err_rpt_t err_list_o,
    output hf_err_rpt_t err_meta_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned ID_W = (POOL > 1) ? $clog2(POOL) : 1;
  localparam int unsigned OCC_W = ID_W + 1;
  localparam int unsigned LIST_CODE_W = ID_W + secded_check_w(ID_W);
  localparam int unsigned WORD_IDX_W = (CHUNK_WORDS > 1) ? $clog2(CHUNK_WORDS) : 1;
  localparam int unsigned WAIT_SLOTS = 8;

  localparam hf_array_e LIST_ARRAY = hf_array_e'(6'(int'(ARR_FREE_L24) + LEVEL - 1));

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    LIST_NONE,
    LIST_INIT,
    LIST_PUSH,
    LIST_POP,
    LIST_APPEND,
    LIST_FETCH
  } list_op_e;

  typedef enum logic [2:0] {
    POP_IDLE,
    POP_WAIT,
    POP_LIST,
    POP_CHECK,
    POP_META
  } pop_state_e;

  typedef enum logic [2:0] {
    CLEAN_IDLE,
    CLEAN_FETCH,
    CLEAN_META_RD,
    CLEAN_META_WAIT,
    CLEAN_WRITE,
    CLEAN_FREE,
    CLEAN_SKIP
  } clean_state_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Initialization
  logic                           init_busy_q;
  logic                           init_done_q;
  logic         [       ID_W-1:0] init_idx_q;
  logic                           init_last;

  // Free list and reclaim region pointers
  logic         [       ID_W-1:0] head_q;
  logic         [       ID_W-1:0] head_prev_q;
  logic         [       ID_W-1:0] tail_q;
  logic         [       ID_W-1:0] rtail_q;
  logic         [      OCC_W-1:0] free_count_q;
  logic         [      OCC_W-1:0] ready_count_q;
  logic                           ready_any_q;
  logic                           ready_any_d;
  logic         [      OCC_W-1:0] allocated_q;
  logic         [      OCC_W-1:0] reclaiming_q;
  logic         [      OCC_W-1:0] retired_q;
  logic         [            1:0] free_step;
  logic         [            1:0] ready_step;
  logic         [            1:0] allocated_step;
  logic         [            1:0] reclaiming_step;

  // List port
  list_op_e                       list_op;
  list_op_e                       list_rd_op_q;
  logic         [       ID_W-1:0] list_rd_slot_q;
  logic                           list_req;
  logic                           list_we;
  logic         [       ID_W-1:0] list_addr;
  logic         [LIST_CODE_W-1:0] init_code;
  logic         [LIST_CODE_W-1:0] push_code;
  logic         [LIST_CODE_W-1:0] append_code;
  logic         [LIST_CODE_W-1:0] list_wcode;
  logic         [LIST_CODE_W-1:0] list_rcode;
  logic         [       ID_W-1:0] list_rid;
  logic         [     SYND_W-1:0] list_syndrome;
  logic                           list_single;
  logic                           list_double;

  // Metadata port
  logic                           meta_pop_gnt;
  logic                           meta_clean_rd_gnt;
  logic                           meta_clean_wr_gnt;
  // Only the allocated flag and the dirty mask are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hf_meta_t                       meta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           meta_double;

  // Pop
  pop_state_e                     pop_state_q;
  logic         [       ID_W-1:0] pop_id_q;
  logic                           pop_valid_q;
  logic                           pop_err_q;
  logic                           pop_want;

  // Chunks waiting for completion and drain
  logic                           wait_ready_any;
  logic         [       ID_W-1:0] wait_ready_id;
  logic                           wait_full;

  // Cleaning
  clean_state_e                   clean_state_q;
  logic         [       ID_W-1:0] clean_id_q;
  logic         [CHUNK_WORDS-1:0] clean_mask_q;
  logic                           clean_ent_req_q;
  logic         [ WORD_IDX_W-1:0] clean_word_q;
  logic         [WORD_ADDR_W-1:0] clean_addr;
  logic                           clean_hdr_req_q;
  logic         [ WORD_IDX_W-1:0] clean_next_word;
  logic         [CHUNK_WORDS-1:0] clean_lowest;
  logic         [CHUNK_WORDS-1:0] clean_pick_q;
  logic                           clean_pick_fresh_q;
  logic                           clean_take;
  logic                           release_chunk;

  // Free map and scrub fence
  logic         [       POOL-1:0] free_map_q;
  logic                           free_wr_d;
  logic         [       ID_W-1:0] free_wr_id_d;
  logic                           free_wr_set_d;
  logic                           free_wr_q;
  logic         [       ID_W-1:0] free_wr_id_q;
  logic                           free_wr_set_q;
  logic         [       ID_W-1:0] scrub_ent_id;
  logic         [       ID_W-1:0] scrub_hdr_id;
  logic                           ent_req_q;
  logic                           hdr_req_q;
  logic         [       ID_W-1:0] hdr_id_q;
  logic                           hdr_late_d;
  logic                           hdr_late_q;
  logic                           free_rd_hdr_q;
  logic                           free_rd_hdr;
  logic         [       ID_W-1:0] free_rd_id;
  logic                           free_rd_bit;
  logic                           pop_fenced;
  logic                           popped_free_q;

  // Error report
  hf_err_rpt_t                    err_list_q;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  assign init_last = init_busy_q && (init_idx_q == ID_W'(POOL - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_done_q <= 1'b0;
      init_idx_q  <= '0;
    end else if (init_busy_q) begin
      init_idx_q  <= init_idx_q + ID_W'(1);
      init_busy_q <= !init_last;
      init_done_q <= init_last;
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Free list port
  // ===========================================================================

  // The list is one circular buffer. Slots [head, tail) hold free IDs and
  // slots [tail, rtail) hold drained chunks in cleaning order, so a cleaned
  // chunk joins the free list by moving tail, without a second write. A
  // returned ID goes back in front of head.
  assign pop_want = (pop_state_q == POP_WAIT) || (pop_state_q == POP_IDLE && pop_req_i);

  always_comb begin
    if (init_busy_q) begin
      list_op = LIST_INIT;
    end else if (push_i) begin
      list_op = LIST_PUSH;
    end else if (pop_want) begin
      list_op = LIST_POP;
    end else if (wait_ready_any) begin
      list_op = LIST_APPEND;
    end else if (clean_state_q == CLEAN_IDLE && ready_any_q) begin
      list_op = LIST_FETCH;
    end else begin
      list_op = LIST_NONE;
    end
  end

  // Each source is encoded before the choice, so the requests of this cycle
  // only steer a multiplexer in front of the RAM
  always_comb begin
    list_req   = (list_op != LIST_NONE);
    list_we    = 1'b0;
    list_addr  = head_q;
    list_wcode = init_code;
    case (list_op)
      LIST_INIT: begin
        list_we   = 1'b1;
        list_addr = init_idx_q;
      end
      LIST_PUSH: begin
        list_we    = 1'b1;
        list_addr  = head_prev_q;
        list_wcode = push_code;
      end
      LIST_APPEND: begin
        list_we    = 1'b1;
        list_addr  = rtail_q;
        list_wcode = append_code;
      end
      LIST_FETCH: begin
        list_addr = tail_q;
      end
      default: begin
      end
    endcase
  end

  hf_secded_enc #(
      .DATA_W(ID_W)
  ) u_init_enc (
      .data_i(init_idx_q),
      .code_o(init_code)
  );

  hf_secded_enc #(
      .DATA_W(ID_W)
  ) u_push_enc (
      .data_i(ID_W'(push_id_i)),
      .code_o(push_code)
  );

  hf_secded_enc #(
      .DATA_W(ID_W)
  ) u_append_enc (
      .data_i(wait_ready_id),
      .code_o(append_code)
  );

  hf_ram_sp #(
      .ARRAY(LIST_ARRAY),
      .BANK (0),
      .WIDTH(LIST_CODE_W),
      .DEPTH(POOL)
  ) u_list_ram (
      .clk_i  (clk_i),
      .req_i  (list_req),
      .we_i   (list_we),
      .addr_i (list_addr),
      .wdata_i(list_wcode),
      .rdata_o(list_rcode)
  );

  hf_secded_dec #(
      .DATA_W(ID_W)
  ) u_list_dec (
      .code_i    (list_rcode),
      .data_o    (list_rid),
      .syndrome_o(list_syndrome),
      .single_o  (list_single),
      .double_o  (list_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_rd_op_q   <= LIST_NONE;
      list_rd_slot_q <= '0;
    end else begin
      list_rd_op_q   <= (list_op == LIST_POP || list_op == LIST_FETCH) ? list_op : LIST_NONE;
      list_rd_slot_q <= list_addr;
    end
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  // Each count is formed for every step from its register alone, and this
  // cycle's list operation and release only pick one. The release can follow
  // from the list word read in the same cycle, and the append from the drain
  // wait's flags.
  function automatic logic [OCC_W-1:0] count_step(logic [OCC_W-1:0] count, logic [1:0] step,
                                                  logic [1:0] low);
    logic [3:0][OCC_W-1:0] choice;
    for (int k = 0; k < 4; k++) begin
      choice[k] = count + OCC_W'(k) - OCC_W'(low);
    end
    return choice[step];
  endfunction

  assign free_step = 2'(list_op == LIST_PUSH) + 2'(release_chunk) + 2'(list_op != LIST_POP);
  assign ready_step = 2'(list_op == LIST_APPEND) + 2'(!release_chunk);
  assign allocated_step = 2'(list_op == LIST_POP) + 2'(list_op != LIST_PUSH) + 2'(!release_chunk);
  assign reclaiming_step = 2'(reclaim_i) + 2'(!release_chunk);

  // The fetch starts from a flag, because the compare of the count for zero
  // in front of the list operation put it on the count's own path. The count
  // never reaches its top value, so a rise always leaves it above zero.
  always_comb begin
    case (ready_step)
      2'd0:    ready_any_d = ready_count_q != OCC_W'(1);
      2'd1:    ready_any_d = ready_count_q != '0;
      default: ready_any_d = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      head_prev_q   <= '1;
      tail_q        <= '0;
      rtail_q       <= '0;
      free_count_q  <= '0;
      ready_count_q <= '0;
      ready_any_q   <= 1'b0;
      allocated_q   <= '0;
      reclaiming_q  <= '0;
    end else begin
      // The slot in front of head is kept ready for a push
      if (list_op == LIST_PUSH) begin
        head_q      <= head_prev_q;
        head_prev_q <= head_prev_q - ID_W'(1);
      end
      if (list_op == LIST_POP) begin
        head_q      <= head_q + ID_W'(1);
        head_prev_q <= head_q;
      end
      if (release_chunk) begin
        tail_q <= tail_q + ID_W'(1);
      end
      if (list_op == LIST_APPEND) begin
        rtail_q <= rtail_q + ID_W'(1);
      end

      if (init_last) begin
        free_count_q <= OCC_W'(POOL);
      end else begin
        free_count_q <= count_step(free_count_q, free_step, 2'd1);
      end
      ready_count_q <= count_step(ready_count_q, ready_step, 2'd1);
      ready_any_q   <= ready_any_d;
      allocated_q   <= count_step(allocated_q, allocated_step, 2'd2);
      reclaiming_q  <= count_step(reclaiming_q, reclaiming_step, 2'd1);
    end
  end

  assign free_count_o = 16'(free_count_q);
  assign reclaiming_o = 16'(reclaiming_q);

  // ===========================================================================
  // Retired chunks and idle
  // ===========================================================================

  // The planner never returns a chunk whose pop failed, so the chunk stays out
  // of the pool until reset. It is counted from the registered answer, a
  // cycle after the answer, which keeps the list RAM's read data off the
  // count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= '0;
    end else if (pop_valid_q && pop_err_q) begin
      retired_q <= retired_q + OCC_W'(1);
    end
  end

  assign retired_o = POOL_COUNT_W'(retired_q);

  // A popped chunk is in no count from the list pop to the cycle after its
  // answer, and the counts are zero while the list is filled
  assign idle_o = init_done_q && (pop_state_q == POP_IDLE) && !pop_valid_q &&
      (clean_state_q == CLEAN_IDLE);

  // ===========================================================================
  // Metadata records
  // ===========================================================================

  hf_chunk_meta #(
      .LEVEL(LEVEL),
      .ID_W (ID_W)
  ) u_meta (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_busy_i   (init_busy_q),
      .init_idx_i    (init_idx_q),
      .rd_req_i      (meta_rd_req_i),
      .rd_id_i       (ID_W'(meta_rd_id_i)),
      .rd_valid_o    (meta_rd_valid_o),
      .rd_data_o     (meta_rd_data_o),
      .rd_double_o   (meta_rd_double_o),
      .wr_i          (meta_wr_i),
      .wr_id_i       (ID_W'(meta_wr_id_i)),
      .wr_data_i     (meta_wr_data_i),
      .pop_req_i     (pop_state_q == POP_CHECK && !pop_fenced && !push_i),
      .pop_id_i      (pop_id_q),
      .pop_gnt_o     (meta_pop_gnt),
      .clean_rd_req_i(clean_state_q == CLEAN_META_RD),
      .clean_wr_req_i(clean_state_q == CLEAN_FREE && !push_i),
      .clean_id_i    (clean_id_q),
      .clean_rd_gnt_o(meta_clean_rd_gnt),
      .clean_wr_gnt_o(meta_clean_wr_gnt),
      .rdata_o       (meta_rdata),
      .rdata_double_o(meta_double),
      .err_o         (err_meta_o)
  );

  // ===========================================================================
  // Pop
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_state_q <= POP_IDLE;
      pop_id_q    <= '0;
      pop_valid_q <= 1'b0;
      pop_err_q   <= 1'b0;
    end else begin
      pop_valid_q <= 1'b0;
      pop_err_q   <= 1'b0;
      case (pop_state_q)
        POP_IDLE, POP_WAIT: begin
          if (list_op == LIST_POP) begin
            pop_state_q <= POP_LIST;
          end else if (pop_req_i) begin
            pop_state_q <= POP_WAIT;
          end
        end
        POP_LIST: begin
          pop_id_q <= list_rid;
          if (list_double) begin
            pop_valid_q <= 1'b1;
            pop_err_q   <= 1'b1;
            pop_state_q <= POP_IDLE;
          end else begin
            pop_state_q <= POP_CHECK;
          end
        end
        POP_CHECK: begin
          if (meta_pop_gnt) begin
            pop_state_q <= POP_META;
          end
        end
        POP_META: begin
          pop_valid_q <= 1'b1;
          pop_err_q   <= meta_double || meta_rdata.allocated;
          pop_state_q <= POP_IDLE;
        end
        default: begin
          pop_state_q <= POP_IDLE;
        end
      endcase
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign pop_id_o = CHUNK_W'(pop_id_q);
  assign pop_err_o = pop_err_q;

  // ===========================================================================
  // Free map
  // ===========================================================================

  // One bit per chunk, set while the chunk sits in the free list. A pop leaves
  // the map when its metadata check starts, and that check waits while a scrub
  // read-modify-write is in flight on the chunk. The scheduler samples the bit
  // after its scrub grant, so a word the scrub finds free stays free until its
  // clean pattern is written.
  assign scrub_ent_id = ID_W'(word_chunk(scrub_ent_i.bank, scrub_ent_i.row));
  assign scrub_hdr_id = ID_W'({scrub_hdr_i.row, scrub_hdr_i.bank});

  assign pop_fenced = (scrub_ent_i.req && scrub_ent_id == pop_id_q) ||
      (scrub_hdr_i.req && scrub_hdr_id == pop_id_q);

  // Free bit with the change that is still on its way to the map
  function automatic logic free_bit(logic [POOL-1:0] map, logic wr, logic [ID_W-1:0] wr_id,
                                    logic wr_set, logic [ID_W-1:0] id);
    return (wr && wr_id == id) ? wr_set : map[id];
  endfunction

  // Write port, one change per cycle from a register. Pushes and the metadata
  // grants that free or take a chunk never meet, because the pop check and
  // the release wait out a push cycle.
  always_comb begin
    free_wr_d     = 1'b1;
    free_wr_id_d  = init_idx_q;
    free_wr_set_d = 1'b1;
    if (init_busy_q) begin
      free_wr_id_d = init_idx_q;
    end else if (list_op == LIST_PUSH) begin
      free_wr_id_d = ID_W'(push_id_i);
    end else if (meta_clean_wr_gnt) begin
      free_wr_id_d = clean_id_q;
    end else if (meta_pop_gnt) begin
      free_wr_id_d  = pop_id_q;
      free_wr_set_d = 1'b0;
    end else begin
      free_wr_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_wr_q     <= 1'b0;
      free_wr_id_q  <= '0;
      free_wr_set_q <= 1'b0;
      free_map_q    <= '0;
    end else begin
      free_wr_q     <= free_wr_d;
      free_wr_id_q  <= free_wr_id_d;
      free_wr_set_q <= free_wr_set_d;
      if (free_wr_q) begin
        free_map_q[free_wr_id_q] <= free_wr_set_q;
      end
    end
  end

  // One read port serves both arrays, chosen from registers only. The entry
  // scrub reads it from the cycle after it appears, except in the cycle after
  // a header scrub that appeared while an entry scrub was in flight. Each
  // answer is then read at most one cycle after its scrub appears, in time for
  // the sample two cycles after, and the fence keeps pops of the chunk out of
  // that window.
  assign hdr_late_d = scrub_hdr_i.req && ent_req_q && !hdr_late_q &&
      !(hdr_req_q && hdr_id_q == scrub_hdr_id);

  // The select is hdr_late_q || !ent_req_q, formed a cycle ahead so that the
  // map's read address starts at a register
  assign free_rd_hdr = free_rd_hdr_q;
  assign free_rd_id = free_rd_hdr ? scrub_hdr_id : scrub_ent_id;
  assign free_rd_bit = free_bit(free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, free_rd_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_req_q        <= 1'b0;
      hdr_req_q        <= 1'b0;
      hdr_id_q         <= '0;
      hdr_late_q       <= 1'b0;
      free_rd_hdr_q    <= 1'b1;
      scrub_ent_free_o <= 1'b0;
      scrub_hdr_free_o <= 1'b0;
    end else begin
      ent_req_q     <= scrub_ent_i.req;
      hdr_req_q     <= scrub_hdr_i.req;
      hdr_id_q      <= scrub_hdr_id;
      hdr_late_q    <= hdr_late_d;
      free_rd_hdr_q <= hdr_late_d || !scrub_ent_i.req;
      if (!free_rd_hdr && scrub_ent_i.req) begin
        scrub_ent_free_o <= free_rd_bit;
      end
      if (free_rd_hdr && scrub_hdr_i.req) begin
        scrub_hdr_free_o <= free_rd_bit;
      end
    end
  end

  // Free bit of a popped chunk as its check starts, for the assertions only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_free_q <= 1'b0;
    end else if (meta_pop_gnt) begin
      popped_free_q <= free_bit(free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, pop_id_q);
    end
  end

  // ===========================================================================
  // Drain wait
  // ===========================================================================

  hf_reclaim_wait #(
      .ID_W (ID_W),
      .SLOTS(WAIT_SLOTS)
  ) u_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reclaim_i   (reclaim_i),
      .reclaim_id_i(ID_W'(reclaim_id_i)),
      .seq_i       (reclaim_seq_i),
      .done_valid_i(done_valid_i),
      .done_seq_i  (done_seq_i),
      .ready_o     (wait_ready_any),
      .ready_id_o  (wait_ready_id),
      .take_i      (list_op == LIST_APPEND),
      .full_o      (wait_full)
  );

  // ===========================================================================
  // Cleaning
  // ===========================================================================

  // The lowest dirty word is picked into a register from the mask alone, and
  // a word is taken only while that pick is fresh, so the search and the clear
  // fall in different cycles. The bank scheduler grants a request two cycles
  // after it rises at the earliest, by when the next pick is fresh again. A
  // grant in a stale cycle only drops the request.
  always_comb begin
    clean_lowest = '0;
    for (int i = CHUNK_WORDS - 1; i >= 0; i--) begin
      if (clean_mask_q[i]) begin
        clean_lowest = CHUNK_WORDS'(1) << i;
      end
    end
    clean_next_word = '0;
    for (int i = 0; i < CHUNK_WORDS; i++) begin
      if (clean_pick_q[i]) begin
        clean_next_word = clean_next_word | WORD_IDX_W'(i);
      end
    end
  end

  assign clean_take = clean_state_q == CLEAN_WRITE && clean_pick_fresh_q &&
      (!clean_ent_req_q || clean_ent_gnt_i);

  // A drained chunk whose list word is uncorrectable cannot be named, so its
  // slot is released uncleaned; the bad word then fails its pop. The release
  // waits a cycle in a state of its own, so the list RAM's read data does not
  // reach the counts.
  assign release_chunk = (clean_state_q == CLEAN_SKIP) || meta_clean_wr_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_state_q      <= CLEAN_IDLE;
      clean_id_q         <= '0;
      clean_mask_q       <= '0;
      clean_ent_req_q    <= 1'b0;
      clean_word_q       <= '0;
      clean_hdr_req_q    <= 1'b0;
      clean_pick_q       <= '0;
      clean_pick_fresh_q <= 1'b0;
    end else begin
      clean_pick_q       <= clean_lowest;
      clean_pick_fresh_q <= clean_state_q != CLEAN_META_WAIT && !clean_take;

      case (clean_state_q)
        CLEAN_IDLE: begin
          if (list_op == LIST_FETCH) begin
            clean_state_q <= CLEAN_FETCH;
          end
        end
        CLEAN_FETCH: begin
          clean_id_q    <= list_rid;
          clean_state_q <= list_double ? CLEAN_SKIP : CLEAN_META_RD;
        end
        CLEAN_SKIP: begin
          clean_state_q <= CLEAN_IDLE;
        end
        CLEAN_META_RD: begin
          if (meta_clean_rd_gnt) begin
            clean_state_q <= CLEAN_META_WAIT;
          end
        end
        CLEAN_META_WAIT: begin
          clean_state_q <= CLEAN_WRITE;
        end
        CLEAN_WRITE: begin
          if (!clean_ent_req_q && clean_mask_q == '0 && !clean_hdr_req_q) begin
            clean_state_q <= CLEAN_FREE;
          end
        end
        CLEAN_FREE: begin
          if (meta_clean_wr_gnt) begin
            clean_state_q <= CLEAN_IDLE;
          end
        end
        default: begin
          clean_state_q <= CLEAN_IDLE;
        end
      endcase

      // Dirty words and header of the chunk being cleaned. An unreadable
      // dirty mask means every word is cleaned.
      if (clean_state_q == CLEAN_META_WAIT) begin
        clean_mask_q    <= meta_double ? '1 : meta_rdata.dirty_mask;
        clean_hdr_req_q <= 1'b1;
      end
      if (clean_take) begin
        clean_ent_req_q <= |clean_mask_q;
        clean_word_q    <= clean_next_word;
        clean_mask_q    <= clean_mask_q & ~clean_pick_q;
      end else if (clean_state_q == CLEAN_WRITE && clean_ent_gnt_i) begin
        clean_ent_req_q <= 1'b0;
      end
      if (clean_state_q == CLEAN_WRITE && clean_hdr_gnt_i) begin
        clean_hdr_req_q <= 1'b0;
      end
    end
  end

  // Banks and rows as the package maps them
  assign clean_addr       = chunk_word(CHUNK_W'(clean_id_q), WORD_ADDR_W'(clean_word_q));
  assign clean_ent_o.req  = clean_ent_req_q;
  assign clean_ent_o.bank = word_bank(clean_addr);
  assign clean_ent_o.row  = word_row(clean_addr);

  assign clean_hdr_o.req  = clean_hdr_req_q;
  assign clean_hdr_o.bank = BANK_W'(clean_id_q);
  assign clean_hdr_o.row  = ROW_W'(clean_id_q) >> BANK_W;

  // ===========================================================================
  // Error reports
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_list_q <= '0;
    end else begin
      err_list_q.valid <= (list_rd_op_q != LIST_NONE) && (list_single || list_double);
      err_list_q.source <= SRC_UPDATE;
      err_list_q.double <= list_double;
      err_list_q.array <= LIST_ARRAY;
      err_list_q.bank <= '0;
      err_list_q.row <= ROW_W'(list_rd_slot_q);
      err_list_q.syndrome <= list_syndrome;
    end
  end

  assign err_list_o = err_list_q;

  // The timer from completion already covers the drain
  logic unused_drained;
  assign unused_drained = drained_i;

  // Every bank of an entry row belongs to one chunk
  logic unused_scrub_bank;
  assign unused_scrub_bank = ^scrub_ent_i.bank;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_pool_power_of_two, POOL >= 2 && (POOL & (POOL - 1)) == 0)
  `HF_ASSERT_STATIC(a_pool_fits_id, POOL <= (1 << CHUNK_W))

  // Free bits of the chunks that the checks below name, sampled as wires
  logic push_map_free;
  logic release_map_free;
  logic ent_map_free;
  logic hdr_map_free;

  assign push_map_free = free_bit(
      free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, ID_W'(push_id_i)
  );
  assign release_map_free = free_bit(
      free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, clean_id_q
  );
  assign ent_map_free = free_bit(free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, scrub_ent_id);
  assign hdr_map_free = free_bit(free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, scrub_hdr_id);

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // Requests
  `HF_ASSERT(a_pop_after_init, pop_req_i |-> init_done_q)
  `HF_ASSERT(a_pop_one_outstanding, pop_req_i |-> pop_state_q == POP_IDLE)
  `HF_ASSERT(a_pop_not_empty, pop_req_i |-> free_count_q != '0 || push_i)
  `HF_ASSERT(a_push_after_init, push_i |-> init_done_q)
  `HF_ASSERT(a_push_range, push_i |-> 32'(push_id_i) < POOL)
  `HF_ASSERT(a_push_held, push_i |-> allocated_q > reclaiming_q)
  `HF_ASSERT(a_meta_rd_after_init, meta_rd_req_i |-> init_done_q)
  `HF_ASSERT(a_meta_rd_range, meta_rd_req_i |-> 32'(meta_rd_id_i) < POOL)
  `HF_ASSERT(a_meta_wr_after_init, meta_wr_i |-> init_done_q)
  `HF_ASSERT(a_meta_wr_range, meta_wr_i |-> 32'(meta_wr_id_i) < POOL)
  `HF_ASSERT(a_reclaim_range, reclaim_i |-> 32'(reclaim_id_i) < POOL)
  `HF_ASSERT(a_reclaim_held, reclaim_i |-> allocated_q > reclaiming_q)
  `HF_ASSERT(a_reclaim_slot, reclaim_i |-> !wait_full)

  // Responses
  `HF_ASSERT(a_pop_answer, pop_valid_o |-> $past(pop_state_q) inside {POP_LIST, POP_META})
  `HF_ASSERT_KNOWN(a_pop_valid_known, pop_valid_o)
  `HF_ASSERT_KNOWN(a_meta_rd_valid_known, meta_rd_valid_o)
  `HF_ASSERT_KNOWN(a_counts_known, {free_count_o, reclaiming_o})

  // Free list and write buffer
  `HF_ASSERT(a_list_no_underflow, list_op == LIST_POP |-> free_count_q != '0)
  `HF_ASSERT(
      a_list_no_overflow,
      list_op inside {LIST_PUSH, LIST_APPEND} |-> 32'(free_count_q) + 32'(ready_count_q) < POOL)
  `HF_ASSERT(a_fetch_not_empty, list_op == LIST_FETCH |-> ready_count_q != '0)
  `HF_ASSERT(a_ready_any, ready_any_q == (ready_count_q != '0))
  `HF_ASSERT(a_head_prev, head_prev_q == head_q - ID_W'(1))

  // Pool accounting
  `HF_ASSERT(a_pool_invariant, init_done_q |-> 32'(free_count_q) + 32'(allocated_q) == POOL)
  `HF_ASSERT(a_retired_held, 32'(retired_q) + 32'(reclaiming_q) <= 32'(allocated_q))
  `HF_ASSERT(a_retired_fits, 32'(retired_q) < (1 << POOL_COUNT_W))
  `HF_ASSERT(a_reclaiming_held, reclaiming_q <= allocated_q)
  `HF_ASSERT(a_region_bounded, ready_count_q <= reclaiming_q)

  // Cleaning handshakes
  `HF_ASSERT(a_ent_gnt_req, clean_ent_gnt_i |-> clean_ent_o.req)
  `HF_ASSERT(a_hdr_gnt_req, clean_hdr_gnt_i |-> clean_hdr_o.req)
  `HF_ASSERT(a_ent_hold, clean_ent_o.req && !clean_ent_gnt_i |=> clean_ent_o.req && $stable
                         (clean_ent_o))
  `HF_ASSERT(a_hdr_hold, clean_hdr_o.req && !clean_hdr_gnt_i |=> clean_hdr_o.req && $stable
                         (clean_hdr_o))
  `HF_ASSERT_KNOWN(a_clean_known, {clean_ent_o.req, clean_hdr_o.req})
  `HF_ASSERT(a_clean_pick, clean_pick_fresh_q |-> clean_pick_q == (clean_mask_q & -clean_mask_q))

  // Free map and scrub fence
  `HF_ASSERT(a_pop_not_fenced, meta_pop_gnt |-> !pop_fenced)
  `HF_ASSERT(a_map_one_change, $onehot0({init_busy_q, list_op == LIST_PUSH, meta_clean_wr_gnt,
                                         meta_pop_gnt}))
  `HF_ASSERT(a_push_was_taken, list_op == LIST_PUSH |-> !push_map_free)
  `HF_ASSERT(a_release_was_taken, meta_clean_wr_gnt |-> !release_map_free)
  `HF_ASSERT(a_pop_from_map, pop_valid_o && !pop_err_o |-> popped_free_q)
  `HF_ASSERT(a_hdr_scrub_held, hdr_late_q && scrub_hdr_i.req |-> scrub_hdr_id == hdr_id_q)
  `HF_ASSERT(a_read_select, free_rd_hdr_q == (hdr_late_q || !ent_req_q))
  `HF_ASSERT(a_ent_answer_safe, scrub_ent_i.req && $past(scrub_ent_i.req) && $past
                                (scrub_ent_i.req, 2) && $stable(scrub_ent_id) && $past(scrub_ent_id)
                                == $past(scrub_ent_id, 2) && scrub_ent_free_o |-> ent_map_free)
  `HF_ASSERT(a_hdr_answer_safe, scrub_hdr_i.req && $past(scrub_hdr_i.req) && $past
                                (scrub_hdr_i.req, 2) && $stable(scrub_hdr_id) && $past(scrub_hdr_id)
                                == $past(scrub_hdr_id, 2) && scrub_hdr_free_o |-> hdr_map_free)
  `HF_ASSERT(a_scrub_ent_range, scrub_ent_i.req |-> 32'(word_chunk(
                                scrub_ent_i.bank, scrub_ent_i.row)) < POOL)
  `HF_ASSERT(a_scrub_hdr_range, scrub_hdr_i.req |-> 32'({scrub_hdr_i.row, scrub_hdr_i.bank}) < POOL)
  `HF_ASSERT(
      a_fence_held,
      scrub_ent_i.req && scrub_ent_id == pop_id_q && pop_state_q == POP_CHECK |=> pop_state_q == POP_CHECK)

`ifndef SYNTHESIS
  // Chunks the planner holds, from the answers, returns and reclaims. Every
  // chunk is then in exactly one count at idle.
  logic [31:0] owned_q;
  logic        pop_in_transit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_q + 32'(pop_valid_q && !pop_err_q) - 32'(push_i) - 32'(reclaim_i);
    end
  end

  assign pop_in_transit = (pop_state_q inside {POP_LIST, POP_CHECK, POP_META}) || pop_valid_q;

  `HF_ASSERT(a_owned_returned, (push_i || reclaim_i) |-> owned_q >= 32'(push_i) + 32'(reclaim_i))
  `HF_ASSERT(
      a_allocated_split,
      init_done_q |-> 32'(allocated_q) == owned_q + 32'(reclaiming_q) + 32'(retired_q) + 32'(pop_in_transit))
  `HF_ASSERT(a_idle_identity,
             idle_o |-> 32'(free_count_q) + 32'(reclaiming_q) + 32'(retired_q) + owned_q == POOL)
  `HF_ASSERT(a_idle_not_init, idle_o |-> !init_busy_q)
`endif
  /* verilator lint_on SYNCASYNCNET */

endmodule
