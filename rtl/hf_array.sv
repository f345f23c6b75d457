// =============================================================================
// hf_array.sv : banked lookup array with its update scheduler
// =============================================================================

`include "hf_assert.svh"

module hf_array
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY      = ARR_ENT_L16,
    parameter int unsigned DATA_W     = WORD_DATA_W,
    parameter int unsigned CODE_W     = WORD_W,
    parameter int unsigned ROWS       = 1024,
    // The top sets the lanes per array, shadowing the package word shape
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LANES      = 4,
    /* verilator lint_on VARHIDDEN */
    parameter bit          LK_OUT_REG = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup path
    input  hf_bank_acc_t              lk_acc_i,
    output logic         [CODE_W-1:0] lk_rdata_o,

    // Write queue head
    input  logic      op_valid_i,
    input  hf_wq_op_t op_i,
    input  logic      op_eligible_i,
    output logic      op_done_o,
    input  logic      op_next_valid_i,
    input  hf_wq_op_t op_next_i,

    // Planner reads
    input  logic       rd_valid_i,
    input  hf_rd_req_t rd_req_i,
    input  logic       rd_next_valid_i,
    input  hf_rd_req_t rd_next_req_i,
    output logic       rd_gnt_o,
    output logic       rd_rsp_valid_o,
    output hf_rd_rsp_t rd_rsp_o,

    // Cleaning and scrub
    input  hf_bank_acc_t clean_i,
    output logic         clean_gnt_o,
    input  hf_bank_acc_t scrub_i,
    output logic         scrub_gnt_o,
    output hf_bank_acc_t scrub_rmw_o,
    input  logic         scrub_free_i,

    // Level-16 sweep for the default-route scan
    input  logic                        sw_start_i,
    input  logic        [  TABLE_W-1:0] sw_tbl_i,
    output logic                        sw_busy_o,
    output logic                        sw_valid_o,
    output hf_rd_rsp_t                  sw_rsp_o,
    output logic        [ROOT_BITS-1:0] sw_index_o,
    input  logic                        sw_pop_i,
    output hf_err_rpt_t                 sw_err_o,

    output logic        init_done_o,
    output hf_err_rpt_t err_o
);

  localparam bit IS_ENTRY = (ARRAY < ARR_HDR_ROOT);
  localparam bit SWEEP = (ARRAY == ARR_ENT_L16) && (ROWS >= entry_rows(0));

  // Entries clean to inherited, every other array to zero
  localparam logic [DATA_W-1:0] CLEAN_DATA = IS_ENTRY ? DATA_W'(CLEAN_WORD) : '0;

  // ===========================================================================
  // SECDED
  // ===========================================================================

  logic [CODE_W-1:0] op_code;
  logic [CODE_W-1:0] op_next_code;
  logic [CODE_W-1:0] clean_code;
  logic [DATA_W-1:0] merge_data;
  logic [CODE_W-1:0] merge_code;
  logic [CODE_W-1:0] up_rdata;
  logic [DATA_W-1:0] up_data;
  logic [SYND_W-1:0] up_syndrome;
  logic              up_single;
  logic              up_double;

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_op_enc (
      .data_i(op_i.data[DATA_W-1:0]),
      .code_o(op_code)
  );

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_op_next_enc (
      .data_i(op_next_i.data[DATA_W-1:0]),
      .code_o(op_next_code)
  );

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_clean_enc (
      .data_i(CLEAN_DATA),
      .code_o(clean_code)
  );

  hf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_merge_enc (
      .data_i(merge_data),
      .code_o(merge_code)
  );

  hf_secded_dec #(
      .DATA_W(DATA_W)
  ) u_up_dec (
      .code_i    (up_rdata),
      .data_o    (up_data),
      .syndrome_o(up_syndrome),
      .single_o  (up_single),
      .double_o  (up_double)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  hf_bank_acc_t                 up_acc;
  hf_err_rpt_t                  sched_err;
  logic                         up_we;
  logic                         up_all;
  logic         [NUM_BANKS-1:0] up_hit;
  logic         [   CODE_W-1:0] up_wdata;

  hf_bank_sched #(
      .ARRAY (ARRAY),
      .DATA_W(DATA_W),
      .CODE_W(CODE_W),
      .ROWS  (ROWS),
      .LANES (LANES)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_req_i       (lk_acc_i.req),
      .lk_bank_i      (lk_acc_i.bank),
      .op_valid_i     (op_valid_i),
      .op_i           (op_i),
      .op_eligible_i  (op_eligible_i),
      .op_code_i      (op_code),
      .op_done_o      (op_done_o),
      .op_next_valid_i(op_next_valid_i),
      .op_next_i      (op_next_i),
      .op_next_code_i (op_next_code),
      .rd_valid_i     (rd_valid_i),
      .rd_req_i       (rd_req_i),
      .rd_next_valid_i(rd_next_valid_i),
      .rd_next_req_i  (rd_next_req_i),
      .rd_gnt_o       (rd_gnt_o),
      .rd_rsp_valid_o (rd_rsp_valid_o),
      .rd_rsp_o       (rd_rsp_o),
      .clean_i        (clean_i),
      .clean_code_i   (clean_code),
      .clean_gnt_o    (clean_gnt_o),
      .scrub_i        (scrub_i),
      .scrub_gnt_o    (scrub_gnt_o),
      .sweep_busy_i   (sw_busy_o),
      .scrub_rmw_o    (scrub_rmw_o),
      .scrub_free_i   (scrub_free_i),
      .up_acc_o       (up_acc),
      .up_we_o        (up_we),
      .up_all_o       (up_all),
      .up_wdata_o     (up_wdata),
      .up_hit_o       (up_hit),
      .up_data_i      (up_data),
      .up_syndrome_i  (up_syndrome),
      .up_single_i    (up_single),
      .up_double_i    (up_double),
      .merge_data_o   (merge_data),
      .merge_code_i   (merge_code),
      .init_done_o    (init_done_o),
      .err_o          (sched_err)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NUM_BANKS-1:0]             sw_req;
  logic [NUM_BANKS-1:0][ ROW_W-1:0] sw_row;
  logic [NUM_BANKS-1:0]             sw_gnt;
  logic [NUM_BANKS-1:0][CODE_W-1:0] sw_rdata;

  hf_banked_ram #(
      .ARRAY     (ARRAY),
      .WIDTH     (CODE_W),
      .ROWS      (ROWS),
      .LK_OUT_REG(LK_OUT_REG),
      .SWEEP     (SWEEP)
  ) u_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lk_acc_i  (lk_acc_i),
      .lk_rdata_o(lk_rdata_o),
      .up_acc_i  (up_acc),
      .up_hit_i  (up_hit),
      .up_we_i   (up_we),
      .up_all_i  (up_all),
      .up_wdata_i(up_wdata),
      .up_rdata_o(up_rdata),
      .sw_req_i  (sw_req),
      .sw_row_i  (sw_row),
      .sw_gnt_o  (sw_gnt),
      .sw_rdata_o(sw_rdata)
  );

  // ===========================================================================
  // Level-16 sweep
  // ===========================================================================

  // Every bank walks the table's rows on its own whenever neither the lookup
  // nor the update access uses it, so the pass takes about 2,048 cycles per
  // table. Only words that hold an inheriting pivot are kept for the planner.
  // The planner starts a sweep only once the write queues have drained, so
  // no queued write can be missed.
  if (SWEEP) begin : g_sweep
    localparam int unsigned TABLE_WORDS = entry_words(0) / NUM_TABLES;
    localparam int unsigned TABLE_WORD_BITS = $clog2(TABLE_WORDS);
    localparam int unsigned TABLE_ROWS = bank_rows(TABLE_WORDS);
    localparam logic [WORD_ADDR_W-1:0] TABLE_WORD_MASK = WORD_ADDR_W'(TABLE_WORDS - 1);
    localparam int unsigned PTR_W = (TABLE_ROWS > 1) ? $clog2(TABLE_ROWS) : 1;
    localparam int unsigned FIFO_DEPTH = 4;
    localparam int unsigned FILL_W = $clog2(FIFO_DEPTH + 1);
    localparam int unsigned FPTR_W = $clog2(FIFO_DEPTH);

    // The scrubber's arbiter serves the sweep's holder within one round of
    // its holders, so reports leave at least that far apart and none is lost
    localparam int unsigned REPORT_GAP = NUM_ERR;
    localparam int unsigned GAP_W = $clog2(REPORT_GAP + 1);

    typedef struct packed {
      logic [DATA_W-1:0] data;
      logic [PTR_W-1:0]  ptr;
    } kept_t;

    typedef struct packed {
      logic                 valid;
      logic [DATA_W-1:0]    data;
      logic [ROOT_BITS-1:0] index;
    } offer_t;

    logic                                    active_q;
    logic        [  TABLE_W-1:0]             tbl_q;
    logic        [NUM_BANKS-1:0]             done_q;
    logic        [NUM_BANKS-1:0]             retry_q;
    logic        [NUM_BANKS-1:0]             quiet_q;
    logic        [NUM_BANKS-1:0]             stage1_q;
    logic        [NUM_BANKS-1:0]             stage2_q;
    logic        [NUM_BANKS-1:0][ PTR_W-1:0] ptr_q;
    logic        [NUM_BANKS-1:0][ PTR_W-1:0] ptr1_q;
    logic        [NUM_BANKS-1:0][ PTR_W-1:0] ptr2_q;
    logic        [NUM_BANKS-1:0][FILL_W-1:0] cnt_q;
    logic        [NUM_BANKS-1:0]             bank_pop;
    kept_t                                   kept          [NUM_BANKS];
    kept_t                                   head          [NUM_BANKS];
    logic        [NUM_BANKS-1:0]             word_error;
    logic        [NUM_BANKS-1:0]             uncorrectable;
    logic        [NUM_BANKS-1:0][SYND_W-1:0] syndrome;
    logic        [NUM_BANKS-1:0]             rewind;
    logic        [NUM_BANKS-1:0][ ROW_W-1:0] read_row;
    logic                                    report_any;
    logic        [NUM_BANKS-1:0]             report_hot;
    logic                                    report_open;
    logic                                    report_load;
    logic        [    GAP_W-1:0]             gap_q;
    hf_err_rpt_t                             report_q;
    logic                                    pick_double;
    logic        [   BANK_W-1:0]             pick_bank;
    logic        [    ROW_W-1:0]             pick_row;
    logic        [   SYND_W-1:0]             pick_syndrome;
    logic                                    any;
    logic        [   BANK_W-1:0]             sel;
    logic                                    fill;
    logic                                    move;
    offer_t                                  fill_word;
    offer_t                                  offer_q;
    offer_t                                  spare_q;
    logic                                    finished;
    logic        [NUM_BANKS-1:0]             unused_banks;

    // A table of fewer words than banks has one row in some banks only
    function automatic logic [WORD_ADDR_W-1:0] sweep_word(
        logic [TABLE_W-1:0] tbl, logic [PTR_W-1:0] ptr, logic [BANK_W-1:0] bank);
      logic [WORD_ADDR_W-1:0] row;
      row = ((WORD_ADDR_W'(tbl) << TABLE_WORD_BITS) >> BANK_W) + WORD_ADDR_W'(ptr);
      return (row << BANK_W) | WORD_ADDR_W'(bank);
    endfunction

    function automatic logic [ROW_W-1:0] sweep_row(logic [TABLE_W-1:0] tbl, logic [PTR_W-1:0] ptr,
                                                   logic [BANK_W-1:0] bank);
      return word_row(sweep_word(tbl, ptr, bank));
    endfunction

    // Index of a word's first entry within its table
    function automatic logic [ROOT_BITS-1:0] sweep_index(
        logic [TABLE_W-1:0] tbl, logic [PTR_W-1:0] ptr, logic [BANK_W-1:0] bank);
      return ROOT_BITS'((sweep_word(tbl, ptr, bank) & TABLE_WORD_MASK) << LANE_W);
    endfunction

    // Banks
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lane_bank
      hf_word_t              word;
      logic     [ LANES-1:0] pass_on;
      logic                  single;
      kept_t                 fifo_q     [FIFO_DEPTH];
      logic     [FPTR_W-1:0] wr_q;
      logic     [FPTR_W-1:0] rd_q;
      logic                  push;
      logic     [FILL_W-1:0] count_keep;
      logic     [FILL_W-1:0] count_push;

      // A scrub repair still in flight when the sweep starts would write its
      // word back after a sweep read of it, and the sweep would report the
      // upset again, so the bank waits for the repair's write. A bank that
      // must read a failing word again waits for the report to be free,
      // unless its report has already been taken.
      assign sw_req[b] = active_q && !done_q[b] && !(retry_q[b] && !quiet_q[b] && !report_open) &&
          !(scrub_rmw_o.req && (scrub_rmw_o.bank == BANK_W'(b))) &&
          (32'(cnt_q[b]) + 32'(stage1_q[b]) + 32'(stage2_q[b]) < FIFO_DEPTH);
      assign sw_row[b] = sweep_row(tbl_q, ptr_q[b], BANK_W'(b));
      assign unused_banks[b] = (sweep_word(
          sw_tbl_i, '0, BANK_W'(b)
      ) >> TABLE_WORD_BITS != WORD_ADDR_W'(sw_tbl_i));

      hf_secded_dec #(
          .DATA_W(DATA_W)
      ) u_sweep_dec (
          .code_i    (sw_rdata[b]),
          .data_o    (kept[b].data),
          .syndrome_o(syndrome[b]),
          .single_o  (single),
          .double_o  (uncorrectable[b])
      );

      assign kept[b].ptr = ptr2_q[b];
      assign read_row[b] = sweep_row(tbl_q, ptr2_q[b], BANK_W'(b));
      assign word = hf_word_t'(WORD_DATA_W'(kept[b].data));

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          pass_on[lane] = word[lane].child && word[lane].inherited;
        end
      end

      // Failing words are dropped and read again. The read after the report
      // keeps a corrected word and skips an uncorrectable one. The word
      // fails when its syndrome is not zero, which is known well before the
      // decoder's single and double flags.
      assign word_error[b] = stage2_q[b] && !quiet_q[b] && (syndrome[b] != '0);
      assign push = stage2_q[b] && !rewind[b] && !uncorrectable[b] && (pass_on != '0);
      assign head[b] = fifo_q[rd_q];

      // Every returning word is written to the free entry at the write
      // pointer, and only a push moves the pointer, so the late push decision
      // does not reach the entries' enables. The request rule keeps that
      // entry free.
      always_ff @(posedge clk_i) begin
        if (stage2_q[b]) begin
          fifo_q[wr_q] <= kept[b];
        end
      end

      assign count_keep = cnt_q[b] - FILL_W'(bank_pop[b]);
      assign count_push = count_keep + 1'b1;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_q     <= '0;
          rd_q     <= '0;
          cnt_q[b] <= '0;
        end else begin
          if (push) begin
            wr_q <= wr_q + 1'b1;
          end
          if (bank_pop[b]) begin
            rd_q <= rd_q + 1'b1;
          end
          cnt_q[b] <= push ? count_push : count_keep;
        end
      end

      `HF_ASSERT(a_sweep_fifo_room, stage2_q[b] |-> (cnt_q[b] < FILL_W'(FIFO_DEPTH)))
      `HF_ASSERT(a_sweep_error_flags,
                 stage2_q[b] |-> ((syndrome[b] != '0) == (single || uncorrectable[b])))
    end

    // Row walk
    assign finished = active_q && (&done_q) && (stage1_q == '0) && (stage2_q == '0) &&
        (cnt_q == '0) && !spare_q.valid && !offer_q.valid && !report_q.valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= 1'b0;
        tbl_q    <= '0;
        done_q   <= '0;
        retry_q  <= '0;
        quiet_q  <= '0;
        stage1_q <= '0;
        stage2_q <= '0;
        ptr_q    <= '0;
        ptr1_q   <= '0;
        ptr2_q   <= '0;
      end else begin
        stage1_q <= sw_gnt & ~rewind;
        stage2_q <= stage1_q & ~rewind;
        ptr1_q   <= ptr_q;
        ptr2_q   <= ptr1_q;
        quiet_q  <= report_hot | (quiet_q & ~stage2_q);
        if (sw_start_i) begin
          active_q <= 1'b1;
          tbl_q    <= sw_tbl_i;
          done_q   <= unused_banks;
          retry_q  <= '0;
          quiet_q  <= '0;
          ptr_q    <= '0;
        end else begin
          if (finished) begin
            active_q <= 1'b0;
          end
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (rewind[b]) begin
              ptr_q[b]   <= ptr2_q[b];
              done_q[b]  <= 1'b0;
              retry_q[b] <= 1'b1;
            end else if (sw_gnt[b]) begin
              ptr_q[b]   <= ptr_q[b] + 1'b1;
              retry_q[b] <= 1'b0;
              if (ptr_q[b] == PTR_W'(TABLE_ROWS - 1)) begin
                done_q[b] <= 1'b1;
              end
            end
          end
        end
      end
    end

    // A failing word is reported three cycles after its read, like an update
    // port read, so that the scrubber's write and repair windows place the
    // read correctly. The lowest failing bank takes a free report. Every
    // failing bank drops the words it has read since and reads its failing
    // word again, so the choice of the reporting bank reaches only the report
    // and the quiet flag that marks its next read, and no report is lost.
    assign report_open = (gap_q == '0);
    assign report_any  = (word_error != '0);
    assign report_load = report_any && report_open;
    assign rewind      = word_error;

    always_comb begin
      logic [NUM_BANKS-1:0] lower;
      lower = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        report_hot[b] = report_open && word_error[b] && (lower == '0);
        lower[b]      = word_error[b];
      end
    end

    // One-hot AND-OR, so the late choice only gates each bank's fields
    always_comb begin
      pick_double   = 1'b0;
      pick_bank     = '0;
      pick_row      = '0;
      pick_syndrome = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        pick_double   = pick_double | (report_hot[b] && uncorrectable[b]);
        pick_bank     = pick_bank | (report_hot[b] ? BANK_W'(b) : '0);
        pick_row      = pick_row | (report_hot[b] ? read_row[b] : '0);
        pick_syndrome = pick_syndrome | (report_hot[b] ? syndrome[b] : '0);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        report_q <= '0;
        gap_q    <= '0;
      end else begin
        report_q <= '0;
        if (report_load) begin
          report_q.valid    <= 1'b1;
          report_q.source   <= SRC_PLANNER;
          report_q.array    <= ARRAY;
          report_q.double   <= pick_double;
          report_q.bank     <= pick_bank;
          report_q.row      <= pick_row;
          report_q.syndrome <= pick_syndrome;
          gap_q             <= GAP_W'(REPORT_GAP - 1);
        end else if (gap_q != '0) begin
          gap_q <= gap_q - 1'b1;
        end
      end
    end

    assign sw_err_o = report_q;
    assign err_o    = sched_err;

    // Kept words, lowest bank first
    always_comb begin
      any = 1'b0;
      sel = '0;
      for (int b = NUM_BANKS - 1; b >= 0; b--) begin
        if (cnt_q[b] != '0) begin
          any = 1'b1;
          sel = BANK_W'(b);
        end
      end
    end

    // Two-entry output stage. The FIFOs refill the stage from its registered
    // state alone, so the planner's pop, which arrives late in its cycle,
    // only moves words between the two entries and never reaches a count.
    assign fill = any && !spare_q.valid;
    assign move = !offer_q.valid || sw_pop_i;
    assign fill_word = '{
            valid: 1'b1,
            data: head[sel].data,
            index: sweep_index(tbl_q, head[sel].ptr, sel)
        };

    always_comb begin
      bank_pop      = '0;
      bank_pop[sel] = fill;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offer_q <= '0;
        spare_q <= '0;
      end else if (move) begin
        if (spare_q.valid) begin
          offer_q <= spare_q;
        end else begin
          offer_q <= fill ? fill_word : '0;
        end
        spare_q <= '0;
      end else if (fill) begin
        spare_q <= fill_word;
      end
    end

    // The error of a kept word was reported at its read
    always_comb begin
      sw_rsp_o      = '0;
      sw_rsp_o.data = WORD_DATA_W'(offer_q.data);
    end

    assign sw_busy_o  = active_q;
    assign sw_valid_o = offer_q.valid;
    assign sw_index_o = offer_q.index;

    // Lint counts the reset in disable iff as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    `HF_ASSERT(a_sweep_pop_valid, sw_pop_i |-> sw_valid_o)
    `HF_ASSERT(a_sweep_start_idle, sw_start_i |-> !active_q)
    `HF_ASSERT(a_sweep_spare_behind, spare_q.valid |-> offer_q.valid)
    `HF_ASSERT(a_sweep_report_gap, report_q.valid |-> (gap_q == GAP_W'(REPORT_GAP - 1)))
    `HF_ASSERT(a_sweep_report_busy, report_q.valid |-> active_q)
    `HF_ASSERT(a_sweep_retry_done, (retry_q & done_q) == '0)
    `HF_ASSERT(a_sweep_report_onehot, $onehot0(report_hot))
    `HF_ASSERT_STATIC(a_sweep_rows, TABLE_ROWS * NUM_BANKS >= TABLE_WORDS)
    `HF_ASSERT_STATIC(a_sweep_table_pow2, (1 << TABLE_WORD_BITS) == TABLE_WORDS)
    `HF_ASSERT_STATIC(a_sweep_gap_fits, REPORT_GAP < (1 << GAP_W))
    `HF_ASSERT_STATIC(a_sweep_syndrome_whole, CODE_W - DATA_W <= SYND_W)
  end else begin : g_no_sweep
    // Sweep controls are unused outside the level-16 entry array
    logic unused_sweep;

    assign unused_sweep = ^{sw_start_i, sw_tbl_i, sw_pop_i, sw_gnt, sw_rdata};
    assign sw_req       = '0;
    assign sw_row       = '0;
    assign sw_busy_o    = 1'b0;
    assign sw_valid_o   = 1'b0;
    assign sw_rsp_o     = '0;
    assign sw_index_o   = '0;
    assign sw_err_o     = '0;
    assign err_o        = sched_err;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_STATIC(a_code_width, CODE_W == DATA_W + secded_check_w(DATA_W))
  `HF_ASSERT_STATIC(a_data_fits, DATA_W <= WORD_DATA_W)
  `HF_ASSERT(a_lookup_row, lk_acc_i.req |-> (32'(lk_acc_i.row) < ROWS))

endmodule
