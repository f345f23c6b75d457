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
  localparam int unsigned META_W = $bits(hf_meta_t);
  localparam int unsigned META_CODE_W = META_W + secded_check_w(META_W);
  localparam int unsigned WORD_IDX_W = (CHUNK_WORDS > 1) ? $clog2(CHUNK_WORDS) : 1;
  localparam int unsigned WAIT_SLOTS = 8;
  localparam int unsigned WBUF_SLOTS = 4;
  localparam int unsigned WBUF_IDX_W = $clog2(WBUF_SLOTS);

  localparam hf_array_e LIST_ARRAY = hf_array_e'(6'(int'(ARR_FREE_L24) + LEVEL - 1));
  localparam hf_array_e META_ARRAY = hf_array_e'(6'(int'(ARR_META_L24) + LEVEL - 1));
  localparam hf_meta_t FREE_META = '0;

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
    META_NONE,
    META_INIT,
    META_READ,
    META_DRAIN,
    META_POP,
    META_CLEAN_RD,
    META_CLEAN_WR
  } meta_op_e;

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
    CLEAN_FREE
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
  logic         [       ID_W-1:0] tail_q;
  logic         [       ID_W-1:0] rtail_q;
  logic         [      OCC_W-1:0] free_count_q;
  logic         [      OCC_W-1:0] ready_count_q;
  logic         [      OCC_W-1:0] allocated_q;
  logic         [      OCC_W-1:0] reclaiming_q;

  // List port
  list_op_e                       list_op;
  list_op_e                       list_rd_op_q;
  logic         [       ID_W-1:0] list_rd_slot_q;
  logic                           list_req;
  logic                           list_we;
  logic         [       ID_W-1:0] list_addr;
  logic         [       ID_W-1:0] list_wid;
  logic         [LIST_CODE_W-1:0] list_wcode;
  logic         [LIST_CODE_W-1:0] list_rcode;
  logic         [       ID_W-1:0] list_rid;
  logic         [     SYND_W-1:0] list_syndrome;
  logic                           list_single;
  logic                           list_double;

  // Metadata port
  meta_op_e                       meta_op;
  meta_op_e                       meta_rd_op_q;
  logic         [       ID_W-1:0] meta_rd_row_q;
  logic                           meta_req;
  logic                           meta_we;
  logic         [       ID_W-1:0] meta_addr;
  hf_meta_t                       meta_wdata;
  logic         [META_CODE_W-1:0] meta_wcode;
  logic         [META_CODE_W-1:0] meta_rcode;
  hf_meta_t                       meta_rdata;
  logic         [     SYND_W-1:0] meta_syndrome;
  logic                           meta_single;
  logic                           meta_double;
  logic                           fwd_hit_q;
  hf_meta_t                       fwd_data_q;

  // Metadata write buffer
  logic         [ WBUF_SLOTS-1:0] wbuf_valid_q;
  logic         [       ID_W-1:0] wbuf_id_q       [WBUF_SLOTS];
  hf_meta_t                       wbuf_data_q     [WBUF_SLOTS];
  logic                           wbuf_any;
  logic         [ WBUF_IDX_W-1:0] wbuf_head;
  logic                           wbuf_drain;
  logic                           wbuf_direct;
  logic         [ WBUF_SLOTS-1:0] wbuf_wr_match;
  logic         [ WBUF_SLOTS-1:0] wbuf_rd_match;
  logic                           wbuf_free_any;
  logic         [ WBUF_IDX_W-1:0] wbuf_free;
  logic                           fwd_hit;
  hf_meta_t                       fwd_data;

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
  logic                           release_chunk;

  // Free map and scrub fence
  logic         [       POOL-1:0] free_map_q;
  logic         [       ID_W-1:0] scrub_ent_id;
  logic         [       ID_W-1:0] scrub_hdr_id;
  logic                           pop_fenced;
  logic                           popped_free_q;

  // Error reports
  hf_err_rpt_t                    err_list_q;
  hf_err_rpt_t                    err_meta_q;
  logic                           pop_taken;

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
    end else if (clean_state_q == CLEAN_IDLE && ready_count_q != '0) begin
      list_op = LIST_FETCH;
    end else begin
      list_op = LIST_NONE;
    end
  end

  always_comb begin
    list_req  = (list_op != LIST_NONE);
    list_we   = 1'b0;
    list_addr = head_q;
    list_wid  = init_idx_q;
    unique case (list_op)
      LIST_INIT: begin
        list_we   = 1'b1;
        list_addr = init_idx_q;
      end
      LIST_PUSH: begin
        list_we   = 1'b1;
        list_addr = head_q - ID_W'(1);
        list_wid  = ID_W'(push_id_i);
      end
      LIST_APPEND: begin
        list_we   = 1'b1;
        list_addr = rtail_q;
        list_wid  = wait_ready_id;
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
  ) u_list_enc (
      .data_i(list_wid),
      .code_o(list_wcode)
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      rtail_q       <= '0;
      free_count_q  <= '0;
      ready_count_q <= '0;
      allocated_q   <= '0;
      reclaiming_q  <= '0;
    end else begin
      if (list_op == LIST_PUSH) begin
        head_q <= head_q - ID_W'(1);
      end else if (list_op == LIST_POP) begin
        head_q <= head_q + ID_W'(1);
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
        free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) + OCC_W'(release_chunk) -
            OCC_W'(list_op == LIST_POP);
      end
      ready_count_q <= ready_count_q + OCC_W'(list_op == LIST_APPEND) - OCC_W'(release_chunk);
      allocated_q <= allocated_q + OCC_W'(list_op == LIST_POP) - OCC_W'(list_op == LIST_PUSH) -
          OCC_W'(release_chunk);
      reclaiming_q <= reclaiming_q + OCC_W'(reclaim_i) - OCC_W'(release_chunk);
    end
  end

  assign free_count_o = 16'(free_count_q);
  assign reclaiming_o = 16'(reclaiming_q);

  // ===========================================================================
  // Metadata write buffer
  // ===========================================================================

  // Planner reads always win the metadata port, so their latency is fixed.
  // A planner write that meets a read waits here, one slot per chunk, and a
  // later write to a waiting chunk replaces its data.
  always_comb begin
    wbuf_any      = |wbuf_valid_q;
    wbuf_head     = '0;
    wbuf_free_any = 1'b0;
    wbuf_free     = '0;
    for (int i = WBUF_SLOTS - 1; i >= 0; i--) begin
      if (wbuf_valid_q[i]) begin
        wbuf_head = WBUF_IDX_W'(i);
      end else begin
        wbuf_free_any = 1'b1;
        wbuf_free     = WBUF_IDX_W'(i);
      end
    end
    for (int i = 0; i < WBUF_SLOTS; i++) begin
      wbuf_wr_match[i] = wbuf_valid_q[i] && (wbuf_id_q[i] == ID_W'(meta_wr_id_i));
      wbuf_rd_match[i] = wbuf_valid_q[i] && (wbuf_id_q[i] == ID_W'(meta_rd_id_i));
    end
    fwd_hit  = |wbuf_rd_match;
    fwd_data = '0;
    for (int i = 0; i < WBUF_SLOTS; i++) begin
      if (wbuf_rd_match[i]) begin
        fwd_data = fwd_data | wbuf_data_q[i];
      end
    end
  end

  assign wbuf_drain  = (meta_op == META_DRAIN) && wbuf_any;
  assign wbuf_direct = (meta_op == META_DRAIN) && !wbuf_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_valid_q <= '0;
      for (int i = 0; i < WBUF_SLOTS; i++) begin
        wbuf_id_q[i]   <= '0;
        wbuf_data_q[i] <= '0;
      end
    end else begin
      if (wbuf_drain) begin
        wbuf_valid_q[wbuf_head] <= 1'b0;
      end
      if (meta_wr_i && !wbuf_direct) begin
        if (|(wbuf_wr_match & ~(WBUF_SLOTS'(wbuf_drain) << wbuf_head))) begin
          for (int i = 0; i < WBUF_SLOTS; i++) begin
            if (wbuf_wr_match[i]) begin
              wbuf_data_q[i] <= meta_wr_data_i;
            end
          end
        end else if (wbuf_free_any) begin
          wbuf_valid_q[wbuf_free] <= 1'b1;
          wbuf_id_q[wbuf_free]    <= ID_W'(meta_wr_id_i);
          wbuf_data_q[wbuf_free]  <= meta_wr_data_i;
        end
      end
    end
  end

  // ===========================================================================
  // Metadata port
  // ===========================================================================

  always_comb begin
    if (init_busy_q) begin
      meta_op = META_INIT;
    end else if (meta_rd_req_i) begin
      meta_op = META_READ;
    end else if (wbuf_any || meta_wr_i) begin
      meta_op = META_DRAIN;
    end else if (pop_state_q == POP_CHECK && !pop_fenced) begin
      meta_op = META_POP;
    end else if (clean_state_q == CLEAN_META_RD) begin
      meta_op = META_CLEAN_RD;
    end else if (clean_state_q == CLEAN_FREE) begin
      meta_op = META_CLEAN_WR;
    end else begin
      meta_op = META_NONE;
    end
  end

  always_comb begin
    meta_req   = (meta_op != META_NONE);
    meta_we    = 1'b0;
    meta_addr  = init_idx_q;
    meta_wdata = FREE_META;
    unique case (meta_op)
      META_INIT: begin
        meta_we = 1'b1;
      end
      META_READ: begin
        meta_addr = ID_W'(meta_rd_id_i);
      end
      META_DRAIN: begin
        meta_we = 1'b1;
        if (wbuf_any) begin
          meta_addr  = wbuf_id_q[wbuf_head];
          meta_wdata = wbuf_data_q[wbuf_head];
        end else begin
          meta_addr  = ID_W'(meta_wr_id_i);
          meta_wdata = meta_wr_data_i;
        end
      end
      META_POP: begin
        meta_addr = pop_id_q;
      end
      META_CLEAN_RD: begin
        meta_addr = clean_id_q;
      end
      META_CLEAN_WR: begin
        meta_we   = 1'b1;
        meta_addr = clean_id_q;
      end
      default: begin
      end
    endcase
  end

  hf_secded_enc #(
      .DATA_W(META_W)
  ) u_meta_enc (
      .data_i(meta_wdata),
      .code_o(meta_wcode)
  );

  hf_ram_sp #(
      .ARRAY(META_ARRAY),
      .BANK (0),
      .WIDTH(META_CODE_W),
      .DEPTH(POOL)
  ) u_meta_ram (
      .clk_i  (clk_i),
      .req_i  (meta_req),
      .we_i   (meta_we),
      .addr_i (meta_addr),
      .wdata_i(meta_wcode),
      .rdata_o(meta_rcode)
  );

  hf_secded_dec #(
      .DATA_W(META_W)
  ) u_meta_dec (
      .code_i    (meta_rcode),
      .data_o    (meta_rdata),
      .syndrome_o(meta_syndrome),
      .single_o  (meta_single),
      .double_o  (meta_double)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_rd_op_q  <= META_NONE;
      meta_rd_row_q <= '0;
      fwd_hit_q     <= 1'b0;
      fwd_data_q    <= '0;
    end else begin
      meta_rd_op_q  <= meta_we ? META_NONE : meta_op;
      meta_rd_row_q <= meta_addr;
      fwd_hit_q     <= (meta_op == META_READ) && fwd_hit;
      fwd_data_q    <= fwd_data;
    end
  end

  // Planner reads: request in cycle t, data in cycle t+2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_rd_valid_o  <= 1'b0;
      meta_rd_data_o   <= '0;
      meta_rd_double_o <= 1'b0;
    end else begin
      meta_rd_valid_o <= (meta_rd_op_q == META_READ);
      if (meta_rd_op_q == META_READ) begin
        meta_rd_data_o   <= fwd_hit_q ? fwd_data_q : meta_rdata;
        meta_rd_double_o <= !fwd_hit_q && meta_double;
      end
    end
  end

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
      unique case (pop_state_q)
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
          if (meta_op == META_POP) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_map_q       <= '0;
      popped_free_q    <= 1'b0;
      scrub_ent_free_o <= 1'b0;
      scrub_hdr_free_o <= 1'b0;
    end else begin
      if (init_last) begin
        free_map_q <= '1;
      end
      if (list_op == LIST_PUSH) begin
        free_map_q[ID_W'(push_id_i)] <= 1'b1;
      end
      if (meta_op == META_CLEAN_WR) begin
        free_map_q[clean_id_q] <= 1'b1;
      end
      if (meta_op == META_POP) begin
        free_map_q[pop_id_q] <= 1'b0;
        popped_free_q        <= free_map_q[pop_id_q];
      end
      scrub_ent_free_o <= free_map_q[scrub_ent_id];
      scrub_hdr_free_o <= free_map_q[scrub_hdr_id];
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

  always_comb begin
    clean_next_word = '0;
    for (int i = CHUNK_WORDS - 1; i >= 0; i--) begin
      if (clean_mask_q[i]) begin
        clean_next_word = WORD_IDX_W'(i);
      end
    end
  end

  // A drained chunk whose list word is uncorrectable cannot be named, so its
  // slot is released uncleaned; the bad word then fails its pop.
  assign release_chunk = (clean_state_q == CLEAN_FETCH && list_double) ||
      (meta_op == META_CLEAN_WR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_state_q   <= CLEAN_IDLE;
      clean_id_q      <= '0;
      clean_mask_q    <= '0;
      clean_ent_req_q <= 1'b0;
      clean_word_q    <= '0;
      clean_hdr_req_q <= 1'b0;
    end else begin
      unique case (clean_state_q)
        CLEAN_IDLE: begin
          if (list_op == LIST_FETCH) begin
            clean_state_q <= CLEAN_FETCH;
          end
        end
        CLEAN_FETCH: begin
          clean_id_q    <= list_rid;
          clean_state_q <= list_double ? CLEAN_IDLE : CLEAN_META_RD;
        end
        CLEAN_META_RD: begin
          if (meta_op == META_CLEAN_RD) begin
            clean_state_q <= CLEAN_META_WAIT;
          end
        end
        CLEAN_META_WAIT: begin
          // An unreadable dirty mask means every word is cleaned
          clean_mask_q    <= meta_double ? '1 : meta_rdata.dirty_mask;
          clean_hdr_req_q <= 1'b1;
          clean_state_q   <= CLEAN_WRITE;
        end
        CLEAN_WRITE: begin
          if (!clean_ent_req_q || clean_ent_gnt_i) begin
            clean_ent_req_q <= |clean_mask_q;
            clean_word_q    <= clean_next_word;
            clean_mask_q    <= clean_mask_q & ~(CHUNK_WORDS'(1) << clean_next_word);
          end
          if (clean_hdr_gnt_i) begin
            clean_hdr_req_q <= 1'b0;
          end
          if (!clean_ent_req_q && clean_mask_q == '0 && !clean_hdr_req_q) begin
            clean_state_q <= CLEAN_FREE;
          end
        end
        CLEAN_FREE: begin
          if (meta_op == META_CLEAN_WR) begin
            clean_state_q <= CLEAN_IDLE;
          end
        end
        default: begin
          clean_state_q <= CLEAN_IDLE;
        end
      endcase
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
      err_meta_q <= '0;
    end else begin
      err_list_q.valid <= (list_rd_op_q != LIST_NONE) && (list_single || list_double);
      err_list_q.source <= SRC_UPDATE;
      err_list_q.double <= list_double;
      err_list_q.array <= LIST_ARRAY;
      err_list_q.bank <= '0;
      err_list_q.row <= ROW_W'(list_rd_slot_q);
      err_list_q.syndrome <= list_syndrome;

      // A popped chunk already marked allocated is logged as an uncorrectable
      // metadata word, because the list that named it is corrupt
      err_meta_q.valid <= (meta_rd_op_q != META_NONE) && !fwd_hit_q &&
          (meta_single || meta_double || pop_taken);
      err_meta_q.source <= (meta_rd_op_q == META_READ) ? SRC_PLANNER : SRC_UPDATE;
      err_meta_q.double <= meta_double || pop_taken;
      err_meta_q.array <= META_ARRAY;
      err_meta_q.bank <= '0;
      err_meta_q.row <= ROW_W'(meta_rd_row_q);
      err_meta_q.syndrome <= meta_syndrome;
    end
  end

  assign pop_taken  = (meta_rd_op_q == META_POP) && meta_rdata.allocated;

  assign err_list_o = err_list_q;
  assign err_meta_o = err_meta_q;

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
  `HF_ASSERT(a_meta_rd_latency, meta_rd_req_i |-> ##2 meta_rd_valid_o)
  `HF_ASSERT(a_meta_rd_only, meta_rd_valid_o |-> $past(meta_rd_req_i, 2))
  `HF_ASSERT_KNOWN(a_pop_valid_known, pop_valid_o)
  `HF_ASSERT_KNOWN(a_meta_rd_valid_known, meta_rd_valid_o)
  `HF_ASSERT_KNOWN(a_counts_known, {free_count_o, reclaiming_o})

  // Free list and write buffer
  `HF_ASSERT(a_list_no_underflow, list_op == LIST_POP |-> free_count_q != '0)
  `HF_ASSERT(
      a_list_no_overflow,
      list_op inside {LIST_PUSH, LIST_APPEND} |-> 32'(free_count_q) + 32'(ready_count_q) < POOL)
  `HF_ASSERT(a_fetch_not_empty, list_op == LIST_FETCH |-> ready_count_q != '0)
  `HF_ASSERT(a_wbuf_no_overflow, meta_wr_i && !wbuf_direct |-> wbuf_free_any || (|wbuf_wr_match))
  `HF_ASSERT(a_internal_read_clean, meta_op inside {META_POP, META_CLEAN_RD} |-> !wbuf_any)

  // Pool accounting
  `HF_ASSERT(a_pool_invariant, init_done_q |-> 32'(free_count_q) + 32'(allocated_q) == POOL)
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

  // Free map and scrub fence
  `HF_ASSERT(a_pop_not_fenced, meta_op == META_POP |-> !pop_fenced)
  `HF_ASSERT(a_push_was_taken, list_op == LIST_PUSH |-> !free_map_q[ID_W'(push_id_i)])
  `HF_ASSERT(a_release_was_taken, meta_op == META_CLEAN_WR |-> !free_map_q[clean_id_q])
  `HF_ASSERT(a_pop_from_map, pop_valid_o && !pop_err_o |-> popped_free_q)
  `HF_ASSERT(a_scrub_ent_range, scrub_ent_i.req |-> 32'(word_chunk(
                                scrub_ent_i.bank, scrub_ent_i.row)) < POOL)
  `HF_ASSERT(a_scrub_hdr_range, scrub_hdr_i.req |-> 32'({scrub_hdr_i.row, scrub_hdr_i.bank}) < POOL)
  `HF_ASSERT(
      a_fence_held,
      scrub_ent_i.req && scrub_ent_id == pop_id_q && pop_state_q == POP_CHECK |=> pop_state_q == POP_CHECK)
  /* verilator lint_on SYNCASYNCNET */

endmodule
