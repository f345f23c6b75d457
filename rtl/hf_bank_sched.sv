// =============================================================================
// hf_bank_sched.sv : update access scheduler for one banked array
// =============================================================================

`include "hf_assert.svh"

module hf_bank_sched
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY  = ARR_ENT_L16,
    parameter int unsigned DATA_W = WORD_DATA_W,
    parameter int unsigned CODE_W = WORD_W,
    parameter int unsigned ROWS   = 1024,
    // The top sets the lanes per array, shadowing the package word shape
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LANES  = 4
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup bank in this cycle
    input logic              lk_req_i,
    input logic [BANK_W-1:0] lk_bank_i,

    // Write queue head; its sequence number and class are the sequencer's
    input  logic                   op_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_wq_op_t              op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   op_eligible_i,
    input  logic      [CODE_W-1:0] op_code_i,
    output logic                   op_done_o,

    // Entry behind the head, when it shares the head's command, class and array
    input logic                   op_next_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_wq_op_t              op_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [CODE_W-1:0] op_next_code_i,

    // Planner reads
    input  logic       rd_valid_i,
    input  hf_rd_req_t rd_req_i,
    input  logic       rd_next_valid_i,
    input  hf_rd_req_t rd_next_req_i,
    output logic       rd_gnt_o,
    output logic       rd_rsp_valid_o,
    output hf_rd_rsp_t rd_rsp_o,

    // Cleaning and scrub
    input  hf_bank_acc_t              clean_i,
    input  logic         [CODE_W-1:0] clean_code_i,
    output logic                      clean_gnt_o,
    input  hf_bank_acc_t              scrub_i,
    output logic                      scrub_gnt_o,

    // Level-16 sweep in progress, which the scrub gives way to
    input logic sweep_busy_i,

    // Word under a scrub read-modify-write, and whether its chunk is free
    output hf_bank_acc_t scrub_rmw_o,
    input  logic         scrub_free_i,

    // Update port of the banked RAM
    output hf_bank_acc_t                 up_acc_o,
    output logic                         up_we_o,
    output logic                         up_all_o,
    output logic         [   CODE_W-1:0] up_wdata_o,
    output logic         [NUM_BANKS-1:0] up_hit_o,

    // Decoded update read data, two cycles after the read
    input logic [DATA_W-1:0] up_data_i,
    input logic [SYND_W-1:0] up_syndrome_i,
    input logic              up_single_i,
    input logic              up_double_i,

    // Read-modify-write merge, encoded by the array
    output logic [DATA_W-1:0] merge_data_o,
    input  logic [CODE_W-1:0] merge_code_i,

    output logic        init_done_o,
    output hf_err_rpt_t err_o
);

  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned INIT_W = ROW_BITS;
  localparam int unsigned LANE_DATA_W = DATA_W / LANES;
  localparam int unsigned NUM_REQ = 5;

  // Two check bits flipped on purpose keep an uncorrectable word failing
  localparam logic [CODE_W-1:0] POISON = CODE_W'(2'b11) << DATA_W;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Update requests in priority order
  typedef enum logic [2:0] {
    REQ_RMW_WRITE = 3'd0,
    REQ_READ      = 3'd1,
    REQ_OP        = 3'd2,
    REQ_CLEAN     = 3'd3,
    REQ_SCRUB     = 3'd4
  } req_e;

  // Request tables cover every code of req_e, so a source never reads past their end
  localparam int unsigned REQ_CODES = 1 << $bits(req_e);

  typedef enum logic [1:0] {
    KIND_READ  = 2'd0,
    KIND_OP    = 2'd1,
    KIND_SCRUB = 2'd2
  } read_kind_e;

  // The source is kept encoded and one-hot, so that next cycle's choice
  // starts from single bits. A speculative read was taken from the port's next
  // offer while the head belonged to another array, and is granted only once
  // the port offers it as its head.
  typedef struct packed {
    logic               valid;
    req_e               src;
    logic [NUM_REQ-1:0] hot;
    logic               spec;
    logic               rmw_read;
    logic [BANK_W-1:0]  bank;
    logic [ROW_W-1:0]   row;
    logic               we;
    logic [CODE_W-1:0]  wdata;
  } cand_t;

  typedef struct packed {
    logic              valid;
    read_kind_e        kind;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } read_tag_t;

  typedef struct packed {
    logic              busy;
    logic              ready;
    logic              is_op;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [CODE_W-1:0] wdata;
  } rmw_t;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  // Lookups make no access before init done, so every bank takes the same
  // row in one cycle
  logic [INIT_W-1:0] init_q;
  logic              init_done_q;
  logic              init_fire;
  logic              init_last;
  logic [ ROW_W-1:0] init_row;

  assign init_row  = ROW_W'(init_q);
  assign init_last = (init_row == ROW_W'(ROWS - 1));
  assign init_fire = !init_done_q && !lk_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= '0;
      init_done_q <= 1'b0;
    end else if (init_fire) begin
      init_q <= init_q + 1'b1;
      if (init_last) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Candidates were chosen last cycle. The second one shares a bank with the
  // first only behind a speculative read, so one compare against the lookup
  // bank each is enough. The head's array comes from a register of the port.
  cand_t                   cand_q         [2];
  logic  [1:0]             cand_live;
  logic  [1:0]             cand_free;
  logic                    rd_mine;
  logic                    head_first;
  logic                    use0;
  logic                    use1;
  cand_t                   grant;
  logic  [1:0]             lk_last_q;
  logic  [1:0][BANK_W-1:0] lk_last_bank_q;

  assign rd_mine = rd_valid_i && (rd_req_i.array == ARRAY);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      cand_live[k] = cand_q[k].valid && (!cand_q[k].spec || rd_mine);
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      cand_free[k] = !(lk_req_i && (lk_bank_i == cand_q[k].bank));
    end
  end

  // A queue head in second place is granted ahead of the first candidate
  // when the last two lookups took the head's bank and not the other. Under
  // hammering the first candidate's bank is free in every cycle, so without
  // this the head could lose each idle slot of its bank to it. One lookup
  // alone is not enough, because under random lookups the rule would then
  // hold back a planner read in one cycle of eight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_last_q      <= '0;
      lk_last_bank_q <= '0;
    end else begin
      lk_last_q      <= {lk_last_q[0], lk_req_i};
      lk_last_bank_q <= {lk_last_bank_q[0], lk_bank_i};
    end
  end

  assign head_first = cand_q[1].hot[REQ_OP] && (&lk_last_q) &&
      (lk_last_bank_q[0] == cand_q[1].bank) && (lk_last_bank_q[1] == cand_q[1].bank) &&
      (cand_q[0].bank != cand_q[1].bank);

  assign use0 = cand_live[0] && cand_free[0] && !(head_first && cand_live[1] && cand_free[1]);
  assign use1 = !use0 && cand_live[1] && cand_free[1];

  always_comb begin
    grant       = use0 ? cand_q[0] : cand_q[1];
    grant.valid = use0 || use1;
  end

  rmw_t rmw_q;

  always_comb begin
    up_acc_o   = '0;
    up_we_o    = 1'b0;
    up_all_o   = 1'b0;
    up_wdata_o = grant.wdata;
    if (!init_done_q) begin
      up_acc_o.req = init_fire;
      up_acc_o.row = init_row;
      up_we_o      = init_fire;
      up_all_o     = init_fire;
      up_wdata_o   = clean_code_i;
    end else begin
      up_acc_o.req  = grant.valid;
      up_acc_o.bank = grant.bank;
      up_acc_o.row  = grant.row;
      up_we_o       = grant.valid && grant.we;
    end
  end

  // Bank hits per candidate, so that the grant only selects between
  // compares made from registers
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      up_hit_o[b] = init_done_q ?
          ((use0 && (cand_q[0].bank == BANK_W'(b))) || (use1 && (cand_q[1].bank == BANK_W'(b)))) :
          init_fire;
    end
  end

  assign op_done_o = grant.valid &&
      ((grant.hot[REQ_OP] && grant.we) || (grant.hot[REQ_RMW_WRITE] && rmw_q.is_op));
  assign rd_gnt_o = grant.valid && grant.hot[REQ_READ];
  assign clean_gnt_o = grant.valid && grant.hot[REQ_CLEAN];
  assign scrub_gnt_o = grant.valid && grant.hot[REQ_SCRUB];

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  read_tag_t              tag1_q;
  read_tag_t              tag2_q;
  read_tag_t              tag3_q;
  logic      [DATA_W-1:0] data3_q;
  logic      [SYND_W-1:0] syndrome3_q;
  logic                   single3_q;
  logic                   double3_q;
  read_tag_t              tag0;

  always_comb begin
    tag0       = '0;
    tag0.valid = grant.valid && !grant.we;
    tag0.bank  = grant.bank;
    tag0.row   = grant.row;
    case (grant.src)
      REQ_OP:    tag0.kind = KIND_OP;
      REQ_SCRUB: tag0.kind = KIND_SCRUB;
      default:   tag0.kind = KIND_READ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag1_q <= '0;
      tag2_q <= '0;
      tag3_q <= '0;
    end else begin
      tag1_q <= tag0;
      tag2_q <= tag1_q;
      tag3_q <= tag2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag2_q.valid) begin
      data3_q     <= up_data_i;
      syndrome3_q <= up_syndrome_i;
      single3_q   <= up_single_i;
      double3_q   <= up_double_i;
    end
  end

  // Planner response
  always_comb begin
    rd_rsp_valid_o  = tag3_q.valid && (tag3_q.kind == KIND_READ);
    rd_rsp_o        = '0;
    rd_rsp_o.data   = WORD_DATA_W'(data3_q);
    rd_rsp_o.single = single3_q;
    rd_rsp_o.double = double3_q;
  end

  // Error report
  always_comb begin
    err_o          = '0;
    err_o.valid    = tag3_q.valid && (single3_q || double3_q);
    err_o.double   = double3_q;
    err_o.array    = ARRAY;
    err_o.bank     = tag3_q.bank;
    err_o.row      = tag3_q.row;
    err_o.syndrome = syndrome3_q;
    case (tag3_q.kind)
      KIND_OP:    err_o.source = SRC_UPDATE;
      KIND_SCRUB: err_o.source = SRC_SCRUB;
      default:    err_o.source = SRC_PLANNER;
    endcase
  end

  // ===========================================================================
  // Read-modify-write
  // ===========================================================================

  // The head stays in its queue until the write half, so its lanes and data
  // are taken from the queue rather than copied.
  logic rmw_read_done;
  logic scrub_clean;
  logic scrub_rewrite;

  // A scrub read that finds a double-bit error in a free chunk writes the
  // clean pattern back. The allocator holds pops of that chunk while the
  // scrub is in flight, so the free state cannot change under it.
  assign rmw_read_done = tag3_q.valid && (tag3_q.kind != KIND_READ);
  assign scrub_rewrite = rmw_read_done && (tag3_q.kind == KIND_SCRUB) && double3_q && scrub_free_i;
  assign scrub_clean = rmw_read_done && (tag3_q.kind == KIND_SCRUB) && !single3_q && !scrub_rewrite;

  always_comb begin
    merge_data_o = data3_q;
    if (tag3_q.kind == KIND_OP) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (op_i.lanes[lane]) begin
          merge_data_o[lane*LANE_DATA_W+:LANE_DATA_W] = op_i.data[lane*LANE_DATA_W+:LANE_DATA_W];
        end
      end
    end
  end

  // The read half starts only with no read-modify-write busy, and the write
  // half ends one whose read has returned, so neither meets a read return.
  // The grant outcomes are applied last, from flags the candidates carry,
  // so the lookup bank drives only the final select of each field.
  logic rmw_start;
  logic rmw_finish;
  rmw_t rmw_read;

  assign rmw_start = (use0 && cand_q[0].rmw_read) || (use1 && cand_q[1].rmw_read);
  assign rmw_finish = (use0 && cand_q[0].hot[REQ_RMW_WRITE]) ||
      (use1 && cand_q[1].hot[REQ_RMW_WRITE]);

  always_comb begin
    rmw_read = rmw_q;
    if (scrub_clean) begin
      rmw_read.busy = 1'b0;
    end else if (scrub_rewrite) begin
      rmw_read.ready = 1'b1;
      rmw_read.wdata = clean_code_i;
    end else if (rmw_read_done) begin
      rmw_read.ready = 1'b1;
      rmw_read.wdata = double3_q ? (merge_code_i ^ POISON) : merge_code_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q <= '0;
    end else begin
      rmw_q <= rmw_read;
      if (rmw_finish) begin
        rmw_q.busy  <= 1'b0;
        rmw_q.ready <= 1'b0;
        rmw_q.is_op <= 1'b0;
      end
      if (rmw_start) begin
        rmw_q.busy  <= 1'b1;
        rmw_q.ready <= 1'b0;
        rmw_q.is_op <= (grant.src == REQ_OP);
        rmw_q.bank  <= grant.bank;
        rmw_q.row   <= grant.row;
      end
    end
  end

  assign scrub_rmw_o = '{req: rmw_q.busy && !rmw_q.is_op, bank: rmw_q.bank, row: rmw_q.row};

  // ===========================================================================
  // Candidate choice
  // ===========================================================================

  logic                             op_mine;
  logic                             op_full;
  logic                             op_next_mine;
  logic                             op_next_full;
  logic [REQ_CODES-1:0]             req_base;
  logic [REQ_CODES-1:0][BANK_W-1:0] req_bank;
  logic [REQ_CODES-1:0][ ROW_W-1:0] req_row;
  logic [REQ_CODES-1:0]             req_we;
  logic [REQ_CODES-1:0][CODE_W-1:0] req_wdata;

  assign op_mine = op_valid_i && op_eligible_i && (op_i.array == ARRAY);
  assign op_full = (LANES == 1) || (&op_i.lanes);
  assign op_next_mine = op_mine && op_next_valid_i;
  assign op_next_full = (LANES == 1) || (&op_next_i.lanes);

  // A head that loses a cycle in which its bank is free to a planner read
  // ranks above planner reads until it is performed. Without this, reads of
  // a later command in the head's own bank would take every idle slot of a
  // hammered bank for as long as the planner offers them. The age is taken
  // from the register alone, so the lookup bank stays off the candidates and
  // the head can lose one more slot in the cycle after.
  logic head_aged_q;
  logic head_bank_free;

  assign head_bank_free = !(lk_req_i && (lk_bank_i == op_i.bank));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_aged_q <= 1'b0;
    end else begin
      head_aged_q <= op_mine && !op_done_o && (head_aged_q || (rd_gnt_o && head_bank_free));
    end
  end

  // The level-16 sweep reads a bank only in cycles that no update access
  // takes. In a hammered bank the scrub walk would take every idle slot and
  // the sweep would never end, so the scrub waits while the sweep runs.
  //
  // No scrub is started while an eligible head of this array waits. A scrub
  // granted behind a lookup in the head's bank holds the read-modify-write
  // slot, and its write half outranks the head, so a scrub stream could
  // otherwise hold the head back for ever.
  always_comb begin
    req_base                 = '0;
    req_bank                 = '0;
    req_row                  = '0;
    req_we                   = '0;
    req_wdata                = '0;

    req_base[REQ_RMW_WRITE]  = rmw_q.busy && rmw_q.ready;
    req_base[REQ_READ]       = rd_mine;
    req_base[REQ_OP]         = op_mine && !(rmw_q.busy && rmw_q.is_op);
    req_base[REQ_CLEAN]      = clean_i.req;
    req_base[REQ_SCRUB]      = scrub_i.req && !sweep_busy_i && !op_mine;
    req_base                 = init_done_q ? req_base : '0;

    req_bank[REQ_RMW_WRITE]  = rmw_q.bank;
    req_row[REQ_RMW_WRITE]   = rmw_q.row;
    req_we[REQ_RMW_WRITE]    = 1'b1;
    req_wdata[REQ_RMW_WRITE] = rmw_q.wdata;

    req_bank[REQ_READ]       = rd_req_i.bank;
    req_row[REQ_READ]        = rd_req_i.row;
    req_we[REQ_READ]         = 1'b0;
    req_wdata[REQ_READ]      = '0;

    req_bank[REQ_OP]         = op_i.bank;
    req_row[REQ_OP]          = op_i.row;
    req_we[REQ_OP]           = op_full;
    req_wdata[REQ_OP]        = op_code_i;

    req_bank[REQ_CLEAN]      = clean_i.bank;
    req_row[REQ_CLEAN]       = clean_i.row;
    req_we[REQ_CLEAN]        = 1'b1;
    req_wdata[REQ_CLEAN]     = clean_code_i;

    req_bank[REQ_SCRUB]      = scrub_i.bank;
    req_row[REQ_SCRUB]       = scrub_i.row;
    req_we[REQ_SCRUB]        = 1'b0;
    req_wdata[REQ_SCRUB]     = '0;
  end

  // Next cycle's candidates are worked out for each grant outcome of this
  // cycle (none, first, second) and the outcome selects one set at the end,
  // so the late lookup bank only drives the final mux. An outcome that grants
  // the planner read offers the planner's next read in its place, so reads
  // can be granted on consecutive cycles. The read valids and the queue
  // head's eligibility come from registers of their units.
  //
  // While the head belongs to another array, every outcome takes the next
  // read as a speculative candidate, because this scheduler cannot see that
  // array's grant in time. The speculative read waits on the port's head in
  // the cycle it is used, and the second candidate is then the best other
  // request in any bank, so a head that stays put costs no other request its
  // cycle.
  //
  // Each outcome is also worked out for both values of the allocator's free
  // flag (scrub_free_i), which decides whether a scrub read returning this
  // cycle ends its read-modify-write. The flag arrives late, so it drives
  // only the last select.
  localparam int unsigned NUM_HYP = 3;

  logic                                      next_mine;
  logic                                      next_spec;
  logic [NUM_HYP-1:0][1:0][1:0][NUM_REQ-1:0] hyp_pick;
  logic [NUM_HYP-1:0]                        hyp_read_next;
  logic [NUM_HYP-1:0]                        hyp_op_next;
  logic [NUM_HYP-1:0][1:0][1:0]              hyp_rmw_read;
  logic [        1:0]                        ends_if_free;

  logic                                      head_at_rmw;
  logic                                      next_at_rmw;
  logic                                      clean_at_slot;

  // Word compares against the read-modify-write slot as it stands
  assign head_at_rmw = (op_i.bank == rmw_q.bank) && (op_i.row == rmw_q.row);
  assign next_at_rmw = (op_next_i.bank == rmw_q.bank) && (op_next_i.row == rmw_q.row);
  assign clean_at_slot = (clean_i.bank == rmw_q.bank) && (clean_i.row == rmw_q.row);

  // Scrub end for each value of the free flag, as scrub_clean forms it
  assign ends_if_free[0] = rmw_read_done && (tag3_q.kind == KIND_SCRUB) && !single3_q;
  assign ends_if_free[1] = ends_if_free[0] && !double3_q;

  assign next_mine = init_done_q && rd_next_valid_i && (rd_next_req_i.array == ARRAY);
  assign next_spec = next_mine && rd_valid_i && !rd_mine;

  for (genvar h = 0; h < NUM_HYP; h++) begin : g_hyp
    logic                              taken_valid;
    logic [  NUM_REQ-1:0]              taken_hot;
    logic                              taken_we;
    logic [   BANK_W-1:0]              taken_bank;
    logic [    ROW_W-1:0]              taken_row;
    logic [          1:0]              rmw_busy;
    logic                              rmw_taken;
    logic                              op_whole;
    logic                              op_at_rmw;
    logic                              clean_at_rmw;
    logic [  NUM_REQ-1:0]              avail;
    logic [          1:0][NUM_REQ-1:0] held;
    logic [          1:0][NUM_REQ-1:0] first_avail;
    logic                              head_aged;
    logic [REQ_CODES-1:0][ BANK_W-1:0] bank;
    logic [          1:0][ BANK_W-1:0] first_bank;
    logic [          1:0]              first_spec;
    logic [          1:0][NUM_REQ-1:0] second;
    logic [  NUM_REQ-1:0]              ahead;
    logic [  NUM_REQ-1:0]              pick_we;

    always_comb begin
      taken_valid = 1'b0;
      taken_hot   = '0;
      taken_we    = 1'b0;
      taken_bank  = '0;
      taken_row   = '0;
      if (h > 0) begin
        taken_valid = cand_q[(h>0)?h-1:0].valid;
        taken_hot   = cand_q[(h>0)?h-1:0].hot;
        taken_we    = cand_q[(h>0)?h-1:0].we;
        taken_bank  = cand_q[(h>0)?h-1:0].bank;
        taken_row   = cand_q[(h>0)?h-1:0].row;
      end

      // Read-modify-write slot after this cycle. The word compares are made
      // against both possible slots and selected afterwards, so that the
      // taken candidate does not reach the compares.
      rmw_taken = taken_valid && !taken_we && !taken_hot[REQ_READ];

      // A granted request still shows on its inputs this cycle. A head
      // performed in this cycle leaves its queue, and the entry behind it
      // takes its place.
      avail = req_base[NUM_REQ-1:0];
      bank = req_bank;
      hyp_read_next[h] = 1'b0;
      hyp_op_next[h] = taken_valid &&
          ((taken_hot[REQ_OP] && taken_we) || (taken_hot[REQ_RMW_WRITE] && rmw_q.is_op));
      if (taken_valid) begin
        avail = avail & ~taken_hot;
        if (taken_hot[REQ_READ]) begin
          avail[REQ_READ]  = next_mine;
          bank[REQ_READ]   = rd_next_req_i.bank;
          hyp_read_next[h] = 1'b1;
        end
      end

      op_whole  = op_full;
      op_at_rmw = rmw_taken ? ((op_i.bank == taken_bank) && (op_i.row == taken_row)) : head_at_rmw;
      if (hyp_op_next[h]) begin
        avail[REQ_OP] = op_next_mine;
        bank[REQ_OP] = op_next_i.bank;
        op_whole = op_next_full;
        op_at_rmw     = rmw_taken ? ((op_next_i.bank == taken_bank) && (op_next_i.row == taken_row)) :
            next_at_rmw;
      end
      clean_at_rmw = rmw_taken ?
          ((req_bank[REQ_CLEAN] == taken_bank) && (req_row[REQ_CLEAN] == taken_row)) :
          clean_at_slot;
      if (next_spec) begin
        avail[REQ_READ]  = 1'b1;
        bank[REQ_READ]   = rd_next_req_i.bank;
        hyp_read_next[h] = 1'b1;
      end

      head_aged = op_mine && !hyp_op_next[h] && head_aged_q;
      pick_we = req_we[NUM_REQ-1:0];
      pick_we[REQ_OP] = op_whole;

      for (int f = 0; f < 2; f++) begin
        rmw_busy[f] = rmw_taken ||
            (rmw_q.busy && !ends_if_free[f] && !(taken_valid && taken_hot[REQ_RMW_WRITE]));

        // Hold writes to the word under read-modify-write, and further RMW reads
        held[f] = avail;
        if (rmw_busy[f]) begin
          if (!op_whole || op_at_rmw) begin
            held[f][REQ_OP] = 1'b0;
          end
          if (clean_at_rmw) begin
            held[f][REQ_CLEAN] = 1'b0;
          end
          held[f][REQ_SCRUB] = 1'b0;
        end

        // An aged head passes the read for the first pick only
        first_avail[f] = held[f];
        if (head_aged && held[f][REQ_OP]) begin
          first_avail[f][REQ_READ] = 1'b0;
        end

        // First: highest priority. Second: highest priority in another bank,
        // or in any bank behind a speculative read. Both are one-hot picks, so
        // no request table is read by index. The first pick is left out of the
        // second by its bank, or as the read, to keep the first pick off this
        // path.
        hyp_pick[h][f] = '0;
        first_bank[f] = '0;
        ahead = '0;
        for (int r = 0; r < NUM_REQ; r++) begin
          hyp_pick[h][f][0][r] = first_avail[f][r] && (ahead == '0);
          ahead[r] = first_avail[f][r];
          if (hyp_pick[h][f][0][r]) begin
            first_bank[f] = bank[r];
          end
        end
        first_spec[f] = next_spec && hyp_pick[h][f][0][REQ_READ];
        ahead = '0;
        for (int r = 0; r < NUM_REQ; r++) begin
          second[f][r] = held[f][r] &&
              ((first_spec[f] && (r != int'(REQ_READ))) || (bank[r] != first_bank[f]));
          hyp_pick[h][f][1][r] = second[f][r] && (ahead == '0);
          ahead[r] = second[f][r];
        end

        // Whether each pick starts a read-modify-write, worked out here so that
        // the outcome select drives only the final mux of the flag
        for (int k = 0; k < 2; k++) begin
          hyp_rmw_read[h][f][k] = (hyp_pick[h][f][k] != '0) && !hyp_pick[h][f][k][REQ_READ] &&
              ((hyp_pick[h][f][k] & pick_we) == '0);
        end
      end
    end
  end

  cand_t cand_d[2];

  // The outcome picks its set last, and each candidate is an AND-OR of the
  // requests under its one-hot pick
  always_comb begin
    logic [1:0][        1:0][NUM_REQ-1:0] pick_free;
    logic [1:0][        1:0]              starts_free;
    logic [1:0][NUM_REQ-1:0]              pick;
    logic                                 read_next;
    logic                                 op_next;
    logic [1:0]                           starts_rmw;
    pick_free   = hyp_pick[0];
    read_next   = hyp_read_next[0];
    op_next     = hyp_op_next[0];
    starts_free = hyp_rmw_read[0];
    if (use0) begin
      pick_free   = hyp_pick[1];
      read_next   = hyp_read_next[1];
      op_next     = hyp_op_next[1];
      starts_free = hyp_rmw_read[1];
    end else if (use1) begin
      pick_free   = hyp_pick[2];
      read_next   = hyp_read_next[2];
      op_next     = hyp_op_next[2];
      starts_free = hyp_rmw_read[2];
    end
    pick       = pick_free[scrub_free_i];
    starts_rmw = starts_free[scrub_free_i];
    for (int k = 0; k < 2; k++) begin
      logic [       2:0] src;
      logic [BANK_W-1:0] bank;
      logic [ ROW_W-1:0] row;
      logic              we;
      logic [CODE_W-1:0] wdata;
      src = '0;
      bank = '0;
      row = '0;
      we = 1'b0;
      wdata = '0;
      for (int r = 0; r < NUM_REQ; r++) begin
        src   = src | (pick[k][r] ? 3'(r) : '0);
        bank  = bank | (pick[k][r] ? req_bank[r] : '0);
        row   = row | (pick[k][r] ? req_row[r] : '0);
        we    = we | (pick[k][r] && req_we[r]);
        wdata = wdata | (pick[k][r] ? req_wdata[r] : '0);
      end
      if (pick[k][REQ_READ] && read_next) begin
        bank = rd_next_req_i.bank;
        row  = rd_next_req_i.row;
      end
      if (pick[k][REQ_OP] && op_next) begin
        bank  = op_next_i.bank;
        row   = op_next_i.row;
        we    = op_next_full;
        wdata = op_next_code_i;
      end
      cand_d[k].valid    = (pick[k] != '0);
      cand_d[k].src      = req_e'(src);
      cand_d[k].hot      = pick[k];
      cand_d[k].spec     = pick[k][REQ_READ] && next_spec;
      cand_d[k].rmw_read = starts_rmw[k];
      cand_d[k].bank     = bank;
      cand_d[k].row      = row;
      cand_d[k].we       = we;
      cand_d[k].wdata    = wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q[0] <= '0;
      cand_q[1] <= '0;
    end else begin
      cand_q[0] <= cand_d[0];
      cand_q[1] <= cand_d[1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_lane_split, LANE_DATA_W * LANES == DATA_W)
  `HF_ASSERT_STATIC(a_rows_fit, ROW_BITS <= ROW_W)

  `HF_ASSERT(a_bank_free, (up_acc_o.req && lk_req_i) |-> (up_acc_o.bank != lk_bank_i))
  `HF_ASSERT(a_hit_matches,
             up_hit_o == (up_acc_o.req ? (up_all_o ? '1 : (NUM_BANKS'(1) << up_acc_o.bank)) : '0))
  `HF_ASSERT(
      a_cands_apart,
      (cand_q[0].valid && cand_q[1].valid && !cand_q[0].spec) |-> (cand_q[0].bank != cand_q[1].bank))
  `HF_ASSERT(a_spec_read0, cand_q[0].spec |-> cand_q[0].hot[REQ_READ] && !cand_q[1].spec)
  `HF_ASSERT(a_spec_read1, cand_q[1].spec |-> cand_q[1].hot[REQ_READ])
  `HF_ASSERT(a_spec_behind, ((cand_q[0].spec || cand_q[1].spec) && !rd_mine) |-> !rd_gnt_o)
  `HF_ASSERT(a_spec_granted, (grant.valid && grant.spec) |-> rd_mine)
  `HF_ASSERT(
      a_rmw_flags,
      grant.valid |-> ((rmw_start == grant.rmw_read) && (grant.rmw_read == (!grant.we && grant.src != REQ_READ)) && (rmw_finish == (grant.src == REQ_RMW_WRITE))))
  for (genvar k = 0; k < 2; k++) begin : g_cand_sva
    `HF_ASSERT(a_spec_is_head,
               (cand_q[k].valid && cand_q[k].spec && rd_mine) |-> (rd_req_i.bank == cand_q[k].bank && rd_req_i.row == cand_q[k].row))
  end
  `HF_ASSERT(a_rd_latency, rd_gnt_o |-> ##3 rd_rsp_valid_o)
  `HF_ASSERT(a_rd_held,
             (rd_valid_i && rd_req_i.array == ARRAY && !rd_gnt_o) |=> (rd_valid_i && $stable
             (rd_req_i)))
  `HF_ASSERT(
      a_rd_gnt_valid,
      rd_gnt_o |-> rd_valid_i && rd_req_i.array == ARRAY && rd_req_i.bank == up_acc_o.bank && rd_req_i.row == up_acc_o.row)
  `HF_ASSERT(a_clean_held, (clean_i.req && !clean_gnt_o) |=> (clean_i.req && $stable(clean_i)))
  `HF_ASSERT(a_scrub_held, (scrub_i.req && !scrub_gnt_o) |=> (scrub_i.req && $stable(scrub_i)))
  `HF_ASSERT(
      a_done_eligible,
      op_done_o |-> op_valid_i && op_i.array == ARRAY && op_i.bank == up_acc_o.bank && op_i.row == up_acc_o.row)
  `HF_ASSERT(
      a_head_held,
      (rmw_q.busy && rmw_q.is_op) |-> op_valid_i && op_i.array == ARRAY && op_i.bank == rmw_q.bank && op_i.row == rmw_q.row)
  `HF_ASSERT(a_one_rmw, (grant.valid && !grant.we && grant.src != REQ_READ) |-> !rmw_q.busy)
  `HF_ASSERT(
      a_rmw_word_held,
      (rmw_q.busy && up_we_o && grant.src != REQ_RMW_WRITE) |-> !(up_acc_o.bank == rmw_q.bank && up_acc_o.row == rmw_q.row))
  for (genvar h = 0; h < NUM_HYP; h++) begin : g_pick_sva
    for (genvar f = 0; f < 2; f++) begin : g_free
      `HF_ASSERT(a_picks_onehot, $onehot0(hyp_pick[h][f][0]) && $onehot0(hyp_pick[h][f][1]))
    end
  end
  `HF_ASSERT(a_hot0_src, cand_q[0].valid |-> (cand_q[0].hot == (NUM_REQ'(1) << cand_q[0].src)))
  `HF_ASSERT(a_hot1_src, cand_q[1].valid |-> (cand_q[1].hot == (NUM_REQ'(1) << cand_q[1].src)))
  `HF_ASSERT(a_src0_range, cand_q[0].valid |-> cand_q[0].src <= REQ_SCRUB)
  `HF_ASSERT(a_src1_range, cand_q[1].valid |-> cand_q[1].src <= REQ_SCRUB)
  `HF_ASSERT(a_ends_if_free, ends_if_free[scrub_free_i] == scrub_clean)
  `HF_ASSERT(a_rewrite_scrub, scrub_rewrite |-> scrub_rmw_o.req && !rmw_q.ready)
  `HF_ASSERT(a_rewrite_free, scrub_rewrite |=> rmw_q.wdata == clean_code_i)
  `HF_ASSERT(
      a_scrub_rmw_held,
      scrub_rmw_o.req && !(grant.valid && grant.src == REQ_RMW_WRITE) && !scrub_clean |=> scrub_rmw_o.req && $stable
      (scrub_rmw_o))
  `HF_ASSERT(a_scrub_yields,
             sweep_busy_i |-> !(cand_d[0].hot[REQ_SCRUB] || cand_d[1].hot[REQ_SCRUB]))
  `HF_ASSERT(a_scrub_waits_head,
             op_mine |-> !(cand_d[0].hot[REQ_SCRUB] || cand_d[1].hot[REQ_SCRUB]))
  `HF_ASSERT(a_init_stays, init_done_q |=> init_done_q)
  `HF_ASSERT(a_row_range, up_acc_o.req |-> (32'(up_acc_o.row) < ROWS))
  `HF_ASSERT_KNOWN(a_up_req_known, up_acc_o.req)
  `HF_ASSERT_KNOWN(a_done_known, op_done_o)

endmodule
