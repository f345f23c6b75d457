// =============================================================================
// hf_top.sv : Henna-FIB longest-prefix-match engine
// =============================================================================

`include "hf_assert.svh"

module hf_top
  import hf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup port
    input logic               lookup_valid_i,
    input logic [TABLE_W-1:0] lookup_table_i,
    input logic [  KEY_W-1:0] lookup_key_i,
    input logic [ HASH_W-1:0] lookup_hash_i,
    input logic [  TAG_W-1:0] lookup_tag_i,

    // Result port
    output logic              result_valid_o,
    output logic [ TAG_W-1:0] result_tag_o,
    output logic [       1:0] result_action_o,
    output logic [ ADJ_W-1:0] result_adj_o,
    output logic [RLEN_W-1:0] result_length_o,

    // Command window, AXI4 subordinate
    input  logic [  AXI_ID_W-1:0] cmd_awid_i,
    input  logic [AXI_ADDR_W-1:0] cmd_awaddr_i,
    input  logic [           7:0] cmd_awlen_i,
    input  logic [           2:0] cmd_awsize_i,
    input  logic [           1:0] cmd_awburst_i,
    input  logic                  cmd_awvalid_i,
    output logic                  cmd_awready_o,
    input  logic [    BEAT_W-1:0] cmd_wdata_i,
    input  logic [  BEAT_W/8-1:0] cmd_wstrb_i,
    input  logic                  cmd_wlast_i,
    input  logic                  cmd_wvalid_i,
    output logic                  cmd_wready_o,
    output logic [  AXI_ID_W-1:0] cmd_bid_o,
    output logic [           1:0] cmd_bresp_o,
    output logic                  cmd_bvalid_o,
    input  logic                  cmd_bready_i,
    input  logic [  AXI_ID_W-1:0] cmd_arid_i,
    input  logic [AXI_ADDR_W-1:0] cmd_araddr_i,
    input  logic [           7:0] cmd_arlen_i,
    input  logic [           2:0] cmd_arsize_i,
    input  logic [           1:0] cmd_arburst_i,
    input  logic                  cmd_arvalid_i,
    output logic                  cmd_arready_o,
    output logic [  AXI_ID_W-1:0] cmd_rid_o,
    output logic [    BEAT_W-1:0] cmd_rdata_o,
    output logic [           1:0] cmd_rresp_o,
    output logic                  cmd_rlast_o,
    output logic                  cmd_rvalid_o,
    input  logic                  cmd_rready_i,

    // Register port, AXI4-Lite subordinate
    input  logic [CSR_ADDR_W-1:0] csr_awaddr_i,
    input  logic                  csr_awvalid_i,
    output logic                  csr_awready_o,
    input  logic [CSR_DATA_W-1:0] csr_wdata_i,
    input  logic [           3:0] csr_wstrb_i,
    input  logic                  csr_wvalid_i,
    output logic                  csr_wready_o,
    output logic [           1:0] csr_bresp_o,
    output logic                  csr_bvalid_o,
    input  logic                  csr_bready_i,
    input  logic [CSR_ADDR_W-1:0] csr_araddr_i,
    input  logic                  csr_arvalid_i,
    output logic                  csr_arready_o,
    output logic [CSR_DATA_W-1:0] csr_rdata_o,
    output logic [           1:0] csr_rresp_o,
    output logic                  csr_rvalid_o,
    input  logic                  csr_rready_i,

    output logic irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Shared arrays: next hops, ECMP groups and ECMP buckets
  localparam int unsigned NUM_SHARED = 3;

  // Reset branches, one second synchronizer stage each
  localparam int unsigned RST_COMMAND = 0;
  localparam int unsigned RST_REGISTERS = 1;
  localparam int unsigned RST_TELEMETRY = 2;
  localparam int unsigned RST_PLANNER = 3;
  localparam int unsigned RST_SEQUENCER = 4;
  localparam int unsigned RST_ROOT = 5;
  localparam int unsigned RST_FRONT_END = 6;
  localparam int unsigned RST_RESOLVER = 7;
  localparam int unsigned RST_ECMP = 8;
  localparam int unsigned RST_SCRUBBER = 9;
  localparam int unsigned RST_ALLOC = 10;
  localparam int unsigned RST_WQ = RST_ALLOC + NUM_LEVELS - 1;
  localparam int unsigned RST_STAGE = RST_WQ + NUM_WQ;
  localparam int unsigned RST_ENTRY = RST_STAGE + NUM_LEVELS;
  localparam int unsigned RST_HEADER = RST_ENTRY + NUM_LEVELS;
  localparam int unsigned RST_SHARED = RST_HEADER + NUM_LEVELS - 1;
  localparam int unsigned RST_BRANCHES = RST_SHARED + NUM_SHARED;

  logic [RST_BRANCHES-1:0] branch_rst_n;
  logic                    rst_n;

  hf_rst_sync #(
      .COPIES(RST_BRANCHES)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(branch_rst_n)
  );

  // Block-level checks follow the front end's branch
  assign rst_n = branch_rst_n[RST_FRONT_END];

  // ===========================================================================
  // Shared signals
  // ===========================================================================

  // Configuration and status
  hf_table_cfg_t [NUM_TABLES-1:0]                                   table_cfg;
  logic          [          15:0]                                   scrub_rate;
  logic                                                             init_done;
  logic          [ NUM_SCHED-1:0]                                   sched_init_done;
  logic          [NUM_LEVELS-1:0]                                   alloc_init_done;
  logic          [NUM_LEVELS-1:0][          15:0]                   pool_free;
  logic          [NUM_LEVELS-1:0][          15:0]                   pool_reclaiming;
  logic          [NUM_LEVELS-1:0][          15:0]                   pool_retired;
  logic          [NUM_LEVELS-1:0]                                   alloc_idle;
  logic                                                             lookup_accept;
  logic                                                             plan_restart;

  // Lookup chain: ctx[l] enters level l, ctx[NUM_LEVELS] enters the resolver
  hf_lk_ctx_t                                                       level_ctx       [NUM_LEVELS+1];
  hf_header_t    [NUM_TABLES-1:0]                                   root_hdr;
  hf_res_ctx_t                                                      ecmp_req;
  hf_res_ctx_t                                                      ecmp_rsp;
  hf_result_t                                                       result;

  // Lookup accesses and read data per array
  hf_bank_acc_t                                                     lk_acc          [   NUM_SCHED];
  logic          [    WORD_W-1:0]                                   ent_lk_rdata    [  NUM_LEVELS];
  logic          [     HDR_W-1:0]                                   hdr_lk_rdata    [  NUM_LEVELS];
  logic          [      NH_W-1:0]                                   nh_lk_rdata;
  logic          [  GROUPE_W-1:0]                                   group_lk_rdata;
  logic          [ BUCKETE_W-1:0]                                   bucket_lk_rdata;
  hf_bank_acc_t                                                     hdr_lk_acc      [  NUM_LEVELS];
  hf_err_rpt_t                                                      err_lk_hdr      [  NUM_LEVELS];

  // Error reports
  hf_err_rpt_t                                                      err_rpt         [     NUM_ERR];
  hf_err_rpt_t                                                      log_rec;
  logic                                                             log_push;
  logic                                                             err_single_inc;
  logic                                                             err_double_inc;
  logic          [    LOST_W-1:0]                                   err_lost;

  // Command path
  logic                                                             cmd_valid;
  hf_cmd_t                                                          cmd;
  logic                                                             cmd_ready;
  logic          [           9:0]                                   cmd_level;
  logic                                                             win_err;
  logic                                                             cpl_push;
  hf_cpl_t                                                          cpl;
  logic          [           8:0]                                   cpl_free;

  // Planner reads and hazards
  logic                                                             rd_valid;
  hf_rd_req_t                                                       rd_req;
  logic                                                             rd_next_valid;
  hf_rd_req_t                                                       rd_next_req;
  logic                                                             sweep_start;
  logic          [   TABLE_W-1:0]                                   sweep_tbl;
  logic                                                             sweep_pop;
  logic          [ NUM_SCHED-1:0]                                   sweep_busy;
  logic          [ NUM_SCHED-1:0]                                   sweep_valid;
  hf_rd_rsp_t                                                       sweep_rsp       [   NUM_SCHED];
  logic          [ ROOT_BITS-1:0]                                   sweep_index     [   NUM_SCHED];
  hf_err_rpt_t                                                      sweep_err       [   NUM_SCHED];
  logic          [ NUM_SCHED-1:0]                                   rd_gnt;
  logic          [ NUM_SCHED-1:0]                                   rd_rsp_valid;
  hf_rd_rsp_t                                                       rd_rsp          [   NUM_SCHED];
  hf_rd_req_t                                                       hz_req;
  logic          [    NUM_WQ-1:0]                                   hz_hit;

  // Write queues
  logic          [    NUM_WQ-1:0]                                   wq_push;
  hf_wq_op_t                                                        wq_op;
  logic          [    NUM_WQ-1:0]                                   wq_full;
  logic          [    NUM_WQ-1:0]                                   wq_head_valid;
  hf_wq_op_t                                                        wq_head         [      NUM_WQ];
  logic          [    NUM_WQ-1:0]                                   wq_next_valid;
  hf_wq_op_t                                                        wq_next         [      NUM_WQ];
  logic          [    NUM_WQ-1:0]                                   wq_eligible;
  logic          [    NUM_WQ-1:0]                                   head_eligible;
  logic          [    NUM_WQ-1:0]                                   wq_pop;
  logic          [ NUM_SCHED-1:0]                                   sched_done;
  logic                                                             root_done;

  // Command lifecycle
  logic                                                             seq_commit;
  logic                                                             seq_abort;
  logic          [     SEQ_W-1:0]                                   seq_id;
  logic                                                             cmd_end;
  logic          [     SEQ_W-1:0]                                   cmd_end_seq;
  hf_cpl_t                                                          cmd_end_cpl;
  logic          [           3:0]                                   inflight;
  logic                                                             done_valid;
  logic          [     SEQ_W-1:0]                                   done_seq;
  logic                                                             drained;
  logic                                                             take;
  logic          [     SEQ_W-1:0]                                   take_seq;
  hf_cmd_sum_t                                                      cmd_end_sum;
  logic                                                             planner_idle;

  // Telemetry
  hf_tel_rec_t                                                      tel_rec;
  logic          [     TEL_W-1:0]                                   tel_cycle;
  logic                                                             tel_clear;
  logic                                                             tel_snapshot;
  logic          [          15:0]                                   churn_interval;
  logic                                                             churn_write;
  logic          [CSR_ADDR_W-3:0]                                   tel_rd_index;
  logic          [CSR_DATA_W-1:0]                                   tel_rd_data;
  logic                                                             tel_rd_mapped;
  logic          [CSR_ADDR_W-3:0]                                   tel_wr_index;
  logic                                                             tel_wr_mapped;
  logic          [     TEL_W-1:0]                                   tel_cmd_done;
  logic          [     TEL_W-1:0]                                   tel_cmd_failed;
  logic                                                             tel_idle;
  // Only the block assertion reads the chunks held
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NUM_TABLES-1:0][NUM_LEVELS-1:0][POOL_COUNT_W-1:0] tel_held;
  /* verilator lint_on UNUSEDSIGNAL */

  // Chunk allocator, one slot per level. Slot 0 stands for the direct level,
  // which has no pool, so its requests are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NUM_LEVELS-1:0]                                   alloc_pop_req;
  logic          [NUM_LEVELS-1:0]                                   alloc_pop_valid;
  logic          [   CHUNK_W-1:0]                                   alloc_pop_id    [  NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]                                   alloc_pop_err;
  logic          [NUM_LEVELS-1:0]                                   alloc_push;
  logic          [   CHUNK_W-1:0]                                   alloc_push_id   [  NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]                                   meta_rd_req;
  logic          [   CHUNK_W-1:0]                                   meta_rd_id      [  NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]                                   meta_rd_valid;
  hf_meta_t                                                         meta_rd_data    [  NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]                                   meta_rd_double;
  logic          [NUM_LEVELS-1:0]                                   meta_wr;
  logic          [   CHUNK_W-1:0]                                   meta_wr_id      [  NUM_LEVELS];
  hf_meta_t                                                         meta_wr_data    [  NUM_LEVELS];
  logic          [NUM_LEVELS-1:0]                                   reclaim;
  logic          [   CHUNK_W-1:0]                                   reclaim_id      [  NUM_LEVELS];
  logic          [     SEQ_W-1:0]                                   reclaim_seq     [  NUM_LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Cleaning and scrub slots per scheduler
  hf_bank_acc_t                                                     clean_acc       [   NUM_SCHED];
  logic          [ NUM_SCHED-1:0]                                   clean_gnt;
  hf_bank_acc_t                                                     scrub_acc       [   NUM_SCHED];
  logic          [ NUM_SCHED-1:0]                                   scrub_gnt;

  // Scrub read-modify-writes in flight, and whether their chunk is free
  hf_bank_acc_t                                                     scrub_rmw       [   NUM_SCHED];
  logic          [ NUM_SCHED-1:0]                                   scrub_free;

  // ===========================================================================
  // Command and register interface
  // ===========================================================================

  hf_cmd_axi u_cmd_axi (
      .clk_i      (clk_i),
      .rst_ni     (branch_rst_n[RST_COMMAND]),
      .awid_i     (cmd_awid_i),
      .awaddr_i   (cmd_awaddr_i),
      .awlen_i    (cmd_awlen_i),
      .awsize_i   (cmd_awsize_i),
      .awburst_i  (cmd_awburst_i),
      .awvalid_i  (cmd_awvalid_i),
      .awready_o  (cmd_awready_o),
      .wdata_i    (cmd_wdata_i),
      .wstrb_i    (cmd_wstrb_i),
      .wlast_i    (cmd_wlast_i),
      .wvalid_i   (cmd_wvalid_i),
      .wready_o   (cmd_wready_o),
      .bid_o      (cmd_bid_o),
      .bresp_o    (cmd_bresp_o),
      .bvalid_o   (cmd_bvalid_o),
      .bready_i   (cmd_bready_i),
      .arid_i     (cmd_arid_i),
      .araddr_i   (cmd_araddr_i),
      .arlen_i    (cmd_arlen_i),
      .arsize_i   (cmd_arsize_i),
      .arburst_i  (cmd_arburst_i),
      .arvalid_i  (cmd_arvalid_i),
      .arready_o  (cmd_arready_o),
      .rid_o      (cmd_rid_o),
      .rdata_o    (cmd_rdata_o),
      .rresp_o    (cmd_rresp_o),
      .rlast_o    (cmd_rlast_o),
      .rvalid_o   (cmd_rvalid_o),
      .rready_i   (cmd_rready_i),
      .cmd_valid_o(cmd_valid),
      .cmd_o      (cmd),
      .cmd_ready_i(cmd_ready),
      .level_o    (cmd_level),
      .win_err_o  (win_err),
      .err_o      (err_rpt[ERR_CMD_FIFO])
  );

  hf_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (branch_rst_n[RST_REGISTERS]),
      .awaddr_i        (csr_awaddr_i),
      .awvalid_i       (csr_awvalid_i),
      .awready_o       (csr_awready_o),
      .wdata_i         (csr_wdata_i),
      .wstrb_i         (csr_wstrb_i),
      .wvalid_i        (csr_wvalid_i),
      .wready_o        (csr_wready_o),
      .bresp_o         (csr_bresp_o),
      .bvalid_o        (csr_bvalid_o),
      .bready_i        (csr_bready_i),
      .araddr_i        (csr_araddr_i),
      .arvalid_i       (csr_arvalid_i),
      .arready_o       (csr_arready_o),
      .rdata_o         (csr_rdata_o),
      .rresp_o         (csr_rresp_o),
      .rvalid_o        (csr_rvalid_o),
      .rready_i        (csr_rready_i),
      .irq_o           (irq_o),
      .init_done_i     (init_done),
      .cmd_level_i     (cmd_level),
      .win_err_i       (win_err),
      .cpl_push_i      (cpl_push),
      .cpl_i           (cpl),
      .cpl_free_o      (cpl_free),
      .log_push_i      (log_push),
      .log_i           (log_rec),
      .err_single_i    (err_single_inc),
      .err_double_i    (err_double_inc),
      .err_lost_i      (err_lost),
      .pool_free_i     (pool_free),
      .lookup_accept_i (lookup_accept),
      .plan_restart_i  (plan_restart),
      .table_cfg_o     (table_cfg),
      .scrub_rate_o    (scrub_rate),
      .err_o           (err_rpt[ERR_CPL_FIFO]),
      .tel_clear_o     (tel_clear),
      .tel_snapshot_o  (tel_snapshot),
      .churn_interval_o(churn_interval),
      .churn_write_o   (churn_write),
      .tel_rd_index_o  (tel_rd_index),
      .tel_rd_data_i   (tel_rd_data),
      .tel_rd_mapped_i (tel_rd_mapped),
      .tel_wr_index_o  (tel_wr_index),
      .tel_wr_mapped_i (tel_wr_mapped),
      .cmd_done_i      (tel_cmd_done),
      .cmd_failed_i    (tel_cmd_failed)
  );

  hf_telemetry u_telemetry (
      .clk_i           (clk_i),
      .rst_ni          (branch_rst_n[RST_TELEMETRY]),
      .init_done_i     (init_done),
      .cpl_push_i      (cpl_push),
      .cpl_i           (cpl),
      .rec_i           (tel_rec),
      .pool_free_i     (pool_free),
      .pool_awaiting_i (pool_reclaiming),
      .pool_retired_i  (pool_retired),
      .clear_i         (tel_clear),
      .snapshot_i      (tel_snapshot),
      .interval_i      (churn_interval),
      .interval_write_i(churn_write),
      .rd_index_i      (tel_rd_index),
      .rd_data_o       (tel_rd_data),
      .rd_mapped_o     (tel_rd_mapped),
      .wr_index_i      (tel_wr_index),
      .wr_mapped_o     (tel_wr_mapped),
      .cmd_done_o      (tel_cmd_done),
      .cmd_failed_o    (tel_cmd_failed),
      .cycle_o         (tel_cycle),
      .idle_o          (tel_idle),
      .held_o          (tel_held)
  );

  // ===========================================================================
  // Update planner and chunk allocators
  // ===========================================================================

  hf_planner u_planner (
      .clk_i            (clk_i),
      .rst_ni           (branch_rst_n[RST_PLANNER]),
      .init_done_i      (init_done),
      .table_cfg_i      (table_cfg),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .cmd_ready_o      (cmd_ready),
      .cpl_free_i       (cpl_free),
      .rd_valid_o       (rd_valid),
      .rd_req_o         (rd_req),
      .rd_next_valid_o  (rd_next_valid),
      .rd_next_req_o    (rd_next_req),
      .rd_gnt_i         (|rd_gnt),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .root_hdr_i       (root_hdr),
      .hz_req_o         (hz_req),
      .hz_hit_i         (|hz_hit),
      .sw_start_o       (sweep_start),
      .sw_tbl_o         (sweep_tbl),
      .sw_busy_i        (sweep_busy[0]),
      .sw_valid_i       (sweep_valid[0]),
      .sw_rsp_i         (sweep_rsp[0]),
      .sw_index_i       (sweep_index[0]),
      .sw_pop_o         (sweep_pop),
      .wq_push_o        (wq_push),
      .wq_op_o          (wq_op),
      .wq_full_i        (wq_full),
      .seq_commit_o     (seq_commit),
      .seq_abort_o      (seq_abort),
      .seq_id_o         (seq_id),
      .cmd_end_o        (cmd_end),
      .cmd_end_seq_o    (cmd_end_seq),
      .cmd_end_cpl_o    (cmd_end_cpl),
      .inflight_i       (inflight),
      .done_valid_i     (done_valid),
      .done_seq_i       (done_seq),
      .drained_i        (drained),
      .alloc_pop_req_o  (alloc_pop_req),
      .alloc_pop_valid_i(alloc_pop_valid),
      .alloc_pop_id_i   (alloc_pop_id),
      .alloc_pop_err_i  (alloc_pop_err),
      .alloc_push_o     (alloc_push),
      .alloc_push_id_o  (alloc_push_id),
      .pool_free_i      (pool_free),
      .pool_reclaiming_i(pool_reclaiming),
      .meta_rd_req_o    (meta_rd_req),
      .meta_rd_id_o     (meta_rd_id),
      .meta_rd_valid_i  (meta_rd_valid),
      .meta_rd_data_i   (meta_rd_data),
      .meta_rd_double_i (meta_rd_double),
      .meta_wr_o        (meta_wr),
      .meta_wr_id_o     (meta_wr_id),
      .meta_wr_data_o   (meta_wr_data),
      .reclaim_o        (reclaim),
      .reclaim_id_o     (reclaim_id),
      .reclaim_seq_o    (reclaim_seq),
      .err_o            (err_rpt[ERR_PLANNER]),
      .restart_o        (plan_restart),
      .take_o           (take),
      .take_seq_o       (take_seq),
      .cmd_end_sum_o    (cmd_end_sum),
      .idle_o           (planner_idle)
  );

  // Only the level-16 entry array sweeps, and it reports its failing words
  // to a holder of its own
  logic unused_sweep;

  always_comb begin
    unused_sweep = 1'b0;
    for (int s = 1; s < NUM_SCHED; s++) begin
      unused_sweep = unused_sweep ^ (^{sweep_busy[s], sweep_valid[s], sweep_rsp[s], sweep_index[s],
                                        sweep_err[s]});
    end
  end

  assign err_rpt[ERR_SWEEP] = sweep_err[0];

  assign alloc_pop_valid[0] = 1'b0;
  assign alloc_pop_id[0]    = '0;
  assign alloc_pop_err[0]   = 1'b0;
  assign meta_rd_valid[0]   = 1'b0;
  assign meta_rd_data[0]    = '0;
  assign meta_rd_double[0]  = 1'b0;
  assign pool_free[0]       = '0;
  assign pool_reclaiming[0] = '0;
  assign pool_retired[0]    = '0;
  assign alloc_idle[0]      = 1'b1;
  assign alloc_init_done[0] = 1'b1;

  for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_alloc
    hf_chunk_alloc #(
        .LEVEL(l)
    ) u_alloc (
        .clk_i           (clk_i),
        .rst_ni          (branch_rst_n[RST_ALLOC+l-1]),
        .pop_req_i       (alloc_pop_req[l]),
        .pop_valid_o     (alloc_pop_valid[l]),
        .pop_id_o        (alloc_pop_id[l]),
        .pop_err_o       (alloc_pop_err[l]),
        .push_i          (alloc_push[l]),
        .push_id_i       (alloc_push_id[l]),
        .free_count_o    (pool_free[l]),
        .reclaiming_o    (pool_reclaiming[l]),
        .retired_o       (pool_retired[l]),
        .idle_o          (alloc_idle[l]),
        .meta_rd_req_i   (meta_rd_req[l]),
        .meta_rd_id_i    (meta_rd_id[l]),
        .meta_rd_valid_o (meta_rd_valid[l]),
        .meta_rd_data_o  (meta_rd_data[l]),
        .meta_rd_double_o(meta_rd_double[l]),
        .meta_wr_i       (meta_wr[l]),
        .meta_wr_id_i    (meta_wr_id[l]),
        .meta_wr_data_i  (meta_wr_data[l]),
        .reclaim_i       (reclaim[l]),
        .reclaim_id_i    (reclaim_id[l]),
        .reclaim_seq_i   (reclaim_seq[l]),
        .done_valid_i    (done_valid),
        .done_seq_i      (done_seq),
        .drained_i       (drained),
        .clean_ent_o     (clean_acc[l]),
        .clean_ent_gnt_i (clean_gnt[l]),
        .clean_hdr_o     (clean_acc[NUM_LEVELS+l-1]),
        .clean_hdr_gnt_i (clean_gnt[NUM_LEVELS+l-1]),
        .scrub_ent_i     (scrub_rmw[l]),
        .scrub_ent_free_o(scrub_free[l]),
        .scrub_hdr_i     (scrub_rmw[NUM_LEVELS+l-1]),
        .scrub_hdr_free_o(scrub_free[NUM_LEVELS+l-1]),
        .init_done_o     (alloc_init_done[l]),
        .err_list_o      (err_rpt[ERR_ALLOC+2*(l-1)]),
        .err_meta_o      (err_rpt[ERR_ALLOC+2*(l-1)+1])
    );
  end

  // Level 16 and the resolver tables are never reclaimed
  assign clean_acc[0]             = '0;
  assign clean_acc[SCHED_NH]      = '0;
  assign clean_acc[SCHED_GROUP]   = '0;
  assign clean_acc[SCHED_BUCKET]  = '0;

  // Only chunk words are rewritten when free
  assign scrub_free[0]            = 1'b0;
  assign scrub_free[SCHED_NH]     = 1'b0;
  assign scrub_free[SCHED_GROUP]  = 1'b0;
  assign scrub_free[SCHED_BUCKET] = 1'b0;

  // ===========================================================================
  // Write queues and sequencer
  // ===========================================================================

  for (genvar q = 0; q < NUM_WQ; q++) begin : g_wq
    hf_write_queue #(
        .DEPTH(WQ_DEPTH)
    ) u_wq (
        .clk_i          (clk_i),
        .rst_ni         (branch_rst_n[RST_WQ+q]),
        .push_i         (wq_push[q]),
        .push_op_i      (wq_op),
        .full_o         (wq_full[q]),
        .abort_i        (seq_abort),
        .abort_seq_i    (seq_id),
        .head_valid_o   (wq_head_valid[q]),
        .head_o         (wq_head[q]),
        .pop_i          (wq_pop[q]),
        .next_valid_o   (wq_next_valid[q]),
        .next_o         (wq_next[q]),
        .eligible_i     (wq_eligible[q]),
        .head_eligible_o(head_eligible[q]),
        .hz_req_i       (hz_req),
        .hz_hit_o       (hz_hit[q])
    );
  end

  // A queue head is popped by whichever array performed it
  always_comb begin
    for (int q = 0; q < NUM_WQ; q++) begin
      wq_pop[q] = 1'b0;
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      wq_pop[l] = sched_done[l];
    end
    for (int l = 1; l < NUM_LEVELS; l++) begin
      wq_pop[l] = wq_pop[l] | sched_done[NUM_LEVELS+l-1];
    end
    wq_pop[0] = wq_pop[0] | root_done;
    wq_pop[WQ_SHARED] = sched_done[SCHED_NH] | sched_done[SCHED_GROUP] | sched_done[SCHED_BUCKET];
  end

  hf_sequencer u_sequencer (
      .clk_i          (clk_i),
      .rst_ni         (branch_rst_n[RST_SEQUENCER]),
      .wq_push_i      (wq_push),
      .wq_op_i        (wq_op),
      .head_valid_i   (wq_head_valid),
      .head_i         (wq_head),
      .head_eligible_o(wq_eligible),
      .head_pop_i     (wq_pop),
      .commit_i       (seq_commit),
      .abort_i        (seq_abort),
      .seq_i          (seq_id),
      .cmd_end_i      (cmd_end),
      .cmd_end_seq_i  (cmd_end_seq),
      .cmd_end_cpl_i  (cmd_end_cpl),
      .take_i         (take),
      .take_seq_i     (take_seq),
      .cmd_end_sum_i  (cmd_end_sum),
      .cycle_i        (tel_cycle),
      .tel_rec_o      (tel_rec),
      .cpl_push_o     (cpl_push),
      .cpl_o          (cpl),
      .inflight_o     (inflight),
      .done_valid_o   (done_valid),
      .done_seq_o     (done_seq),
      .drained_o      (drained)
  );

  hf_root_hdr u_root_hdr (
      .clk_i        (clk_i),
      .rst_ni       (branch_rst_n[RST_ROOT]),
      .op_valid_i   (wq_head_valid[0]),
      .op_i         (wq_head[0]),
      .op_eligible_i(head_eligible[0]),
      .op_done_o    (root_done),
      .root_hdr_o   (root_hdr)
  );

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  hf_lookup_fe u_lookup_fe (
      .clk_i      (clk_i),
      .rst_ni     (branch_rst_n[RST_FRONT_END]),
      .valid_i    (lookup_valid_i),
      .table_i    (lookup_table_i),
      .key_i      (lookup_key_i),
      .hash_i     (lookup_hash_i),
      .tag_i      (lookup_tag_i),
      .table_cfg_i(table_cfg),
      .init_done_i(init_done),
      .accept_o   (lookup_accept),
      .ctx_o      (level_ctx[0])
  );

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_level
    hf_level_stage #(
        .LEVEL(l)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (branch_rst_n[RST_STAGE+l]),
        .ctx_i      (level_ctx[l]),
        .ctx_o      (level_ctx[l+1]),
        .root_hdr_i (root_hdr),
        .ent_acc_o  (lk_acc[l]),
        .ent_rdata_i(ent_lk_rdata[l]),
        .hdr_acc_o  (hdr_lk_acc[l]),
        .hdr_rdata_i(hdr_lk_rdata[l]),
        .err_ent_o  (err_rpt[ERR_LK_ENT+l]),
        .err_hdr_o  (err_lk_hdr[l])
    );
  end

  // Level 16 takes its header from the root registers
  assign hdr_lk_rdata[0] = '0;
  for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_hdr_map
    assign lk_acc[NUM_LEVELS+l-1]  = hdr_lk_acc[l];
    assign err_rpt[ERR_LK_HDR+l-1] = err_lk_hdr[l];
  end

  // Delay of the missing levels
  hf_lk_ctx_t resolver_ctx;

  if (LEVEL_PAD > 0) begin : g_level_pad
    hf_lk_ctx_t pad_q[LEVEL_PAD];

    always_ff @(posedge clk_i or negedge branch_rst_n[RST_RESOLVER]) begin
      if (!branch_rst_n[RST_RESOLVER]) begin
        pad_q <= '{default: '0};
      end else begin
        pad_q[0] <= level_ctx[NUM_LEVELS];
        for (int stage = 1; stage < LEVEL_PAD; stage++) begin
          pad_q[stage] <= pad_q[stage-1];
        end
      end
    end

    assign resolver_ctx = pad_q[LEVEL_PAD-1];
  end else begin : g_no_level_pad
    assign resolver_ctx = level_ctx[NUM_LEVELS];
  end

  hf_resolver u_resolver (
      .clk_i     (clk_i),
      .rst_ni    (branch_rst_n[RST_RESOLVER]),
      .ctx_i     (resolver_ctx),
      .nh_acc_o  (lk_acc[SCHED_NH]),
      .nh_rdata_i(nh_lk_rdata),
      .ecmp_req_o(ecmp_req),
      .ecmp_rsp_i(ecmp_rsp),
      .result_o  (result),
      .err_o     (err_rpt[ERR_LK_NH])
  );

  hf_ecmp u_ecmp (
      .clk_i         (clk_i),
      .rst_ni        (branch_rst_n[RST_ECMP]),
      .ctx_i         (ecmp_req),
      .ctx_o         (ecmp_rsp),
      .group_acc_o   (lk_acc[SCHED_GROUP]),
      .group_rdata_i (group_lk_rdata),
      .bucket_acc_o  (lk_acc[SCHED_BUCKET]),
      .bucket_rdata_i(bucket_lk_rdata),
      .err_group_o   (err_rpt[ERR_LK_GROUP]),
      .err_bucket_o  (err_rpt[ERR_LK_BUCKET])
  );

  assign result_valid_o  = result.valid;
  assign result_tag_o    = result.tag;
  assign result_action_o = result.action;
  assign result_adj_o    = result.adj;
  assign result_length_o = result.length;

  // ===========================================================================
  // Banked arrays and their schedulers
  // ===========================================================================

  // Entry arrays, one per level
  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_ent
    hf_array #(
        .ARRAY     (entry_array(l)),
        .DATA_W    (WORD_DATA_W),
        .CODE_W    (WORD_W),
        .ROWS      (entry_rows(l)),
        .LANES     (LANES),
        .LK_OUT_REG(1'b1)
    ) u_array (
        .clk_i          (clk_i),
        .rst_ni         (branch_rst_n[RST_ENTRY+l]),
        .lk_acc_i       (lk_acc[l]),
        .lk_rdata_o     (ent_lk_rdata[l]),
        .op_valid_i     (wq_head_valid[l]),
        .op_i           (wq_head[l]),
        .op_eligible_i  (head_eligible[l]),
        .op_done_o      (sched_done[l]),
        .op_next_valid_i(wq_next_valid[l]),
        .op_next_i      (wq_next[l]),
        .rd_valid_i     (rd_valid),
        .rd_req_i       (rd_req),
        .rd_next_valid_i(rd_next_valid),
        .rd_next_req_i  (rd_next_req),
        .rd_gnt_o       (rd_gnt[l]),
        .rd_rsp_valid_o (rd_rsp_valid[l]),
        .rd_rsp_o       (rd_rsp[l]),
        .sw_start_i     (sweep_start),
        .sw_tbl_i       (sweep_tbl),
        .sw_busy_o      (sweep_busy[l]),
        .sw_valid_o     (sweep_valid[l]),
        .sw_rsp_o       (sweep_rsp[l]),
        .sw_index_o     (sweep_index[l]),
        .sw_pop_i       (sweep_pop),
        .sw_err_o       (sweep_err[l]),
        .clean_i        (clean_acc[l]),
        .clean_gnt_o    (clean_gnt[l]),
        .scrub_i        (scrub_acc[l]),
        .scrub_gnt_o    (scrub_gnt[l]),
        .scrub_rmw_o    (scrub_rmw[l]),
        .scrub_free_i   (scrub_free[l]),
        .init_done_o    (sched_init_done[l]),
        .err_o          (err_rpt[ERR_SCHED+l])
    );
  end

  // Header arrays, levels 24 to 64
  for (genvar l = 1; l < NUM_LEVELS; l++) begin : g_hdr
    localparam int unsigned S = NUM_LEVELS + l - 1;

    hf_array #(
        .ARRAY     (header_array(l)),
        .DATA_W    (HDR_DATA_W),
        .CODE_W    (HDR_W),
        .ROWS      (header_rows(l)),
        .LANES     (1),
        .LK_OUT_REG(1'b1)
    ) u_array (
        .clk_i          (clk_i),
        .rst_ni         (branch_rst_n[RST_HEADER+l-1]),
        .lk_acc_i       (lk_acc[S]),
        .lk_rdata_o     (hdr_lk_rdata[l]),
        .op_valid_i     (wq_head_valid[l]),
        .op_i           (wq_head[l]),
        .op_eligible_i  (head_eligible[l]),
        .op_done_o      (sched_done[S]),
        .op_next_valid_i(wq_next_valid[l]),
        .op_next_i      (wq_next[l]),
        .rd_valid_i     (rd_valid),
        .rd_req_i       (rd_req),
        .rd_next_valid_i(rd_next_valid),
        .rd_next_req_i  (rd_next_req),
        .rd_gnt_o       (rd_gnt[S]),
        .rd_rsp_valid_o (rd_rsp_valid[S]),
        .rd_rsp_o       (rd_rsp[S]),
        .sw_start_i     (sweep_start),
        .sw_tbl_i       (sweep_tbl),
        .sw_busy_o      (sweep_busy[S]),
        .sw_valid_o     (sweep_valid[S]),
        .sw_rsp_o       (sweep_rsp[S]),
        .sw_index_o     (sweep_index[S]),
        .sw_pop_i       (sweep_pop),
        .sw_err_o       (sweep_err[S]),
        .clean_i        (clean_acc[S]),
        .clean_gnt_o    (clean_gnt[S]),
        .scrub_i        (scrub_acc[S]),
        .scrub_gnt_o    (scrub_gnt[S]),
        .scrub_rmw_o    (scrub_rmw[S]),
        .scrub_free_i   (scrub_free[S]),
        .init_done_o    (sched_init_done[S]),
        .err_o          (err_rpt[ERR_SCHED+S])
    );
  end

  // Next-hop, ECMP group and bucket tables, on the shared queue. The resolver
  // corrects the next-hop and group words in the cycle after the access, so
  // only the bucket table registers its lookup output.
  localparam int unsigned SHARED_CODE_W = (NH_W > GROUPE_W) ?
      ((NH_W > BUCKETE_W) ? NH_W : BUCKETE_W) : ((GROUPE_W > BUCKETE_W) ? GROUPE_W : BUCKETE_W);

  logic [SHARED_CODE_W-1:0] shared_lk_rdata[NUM_SHARED];

  for (genvar i = 0; i < NUM_SHARED; i++) begin : g_shared
    localparam int unsigned S = SCHED_NH + i;
    localparam hf_array_e ARRAY = (i == 0) ? ARR_NH : (i == 1) ? ARR_GROUP : ARR_BUCKET;
    localparam int unsigned DATA_W = (i == 0) ? NH_DATA_W : (i == 1) ? GROUPE_DATA_W : BUCKETE_DATA_W;
    localparam int unsigned CODE_W = (i == 0) ? NH_W : (i == 1) ? GROUPE_W : BUCKETE_W;
    localparam int unsigned ROWS = (i == 0) ? NH_ROWS : (i == 1) ? GROUP_ROWS : BUCKET_ROWS;

    logic [CODE_W-1:0] lk_rdata;

    hf_array #(
        .ARRAY     (ARRAY),
        .DATA_W    (DATA_W),
        .CODE_W    (CODE_W),
        .ROWS      (ROWS),
        .LANES     (1),
        .LK_OUT_REG(i == 2)
    ) u_array (
        .clk_i          (clk_i),
        .rst_ni         (branch_rst_n[RST_SHARED+i]),
        .lk_acc_i       (lk_acc[S]),
        .lk_rdata_o     (lk_rdata),
        .op_valid_i     (wq_head_valid[WQ_SHARED]),
        .op_i           (wq_head[WQ_SHARED]),
        .op_eligible_i  (head_eligible[WQ_SHARED]),
        .op_done_o      (sched_done[S]),
        .op_next_valid_i(wq_next_valid[WQ_SHARED]),
        .op_next_i      (wq_next[WQ_SHARED]),
        .rd_valid_i     (rd_valid),
        .rd_req_i       (rd_req),
        .rd_next_valid_i(rd_next_valid),
        .rd_next_req_i  (rd_next_req),
        .rd_gnt_o       (rd_gnt[S]),
        .rd_rsp_valid_o (rd_rsp_valid[S]),
        .rd_rsp_o       (rd_rsp[S]),
        .sw_start_i     (sweep_start),
        .sw_tbl_i       (sweep_tbl),
        .sw_busy_o      (sweep_busy[S]),
        .sw_valid_o     (sweep_valid[S]),
        .sw_rsp_o       (sweep_rsp[S]),
        .sw_index_o     (sweep_index[S]),
        .sw_pop_i       (sweep_pop),
        .sw_err_o       (sweep_err[S]),
        .clean_i        (clean_acc[S]),
        .clean_gnt_o    (clean_gnt[S]),
        .scrub_i        (scrub_acc[S]),
        .scrub_gnt_o    (scrub_gnt[S]),
        .scrub_rmw_o    (scrub_rmw[S]),
        .scrub_free_i   (scrub_free[S]),
        .init_done_o    (sched_init_done[S]),
        .err_o          (err_rpt[ERR_SCHED+S])
    );

    assign shared_lk_rdata[i] = SHARED_CODE_W'(lk_rdata);
  end

  assign nh_lk_rdata     = shared_lk_rdata[0][NH_W-1:0];
  assign group_lk_rdata  = shared_lk_rdata[1][GROUPE_W-1:0];
  assign bucket_lk_rdata = shared_lk_rdata[2][BUCKETE_W-1:0];

  assign init_done       = (&sched_init_done) & (&alloc_init_done);

  // ===========================================================================
  // ECC reports and scrubber
  // ===========================================================================

  hf_scrubber u_scrubber (
      .clk_i       (clk_i),
      .rst_ni      (branch_rst_n[RST_SCRUBBER]),
      .init_done_i (init_done),
      .scrub_rate_i(scrub_rate),
      .err_i       (err_rpt),
      .scrub_o     (scrub_acc),
      .scrub_gnt_i (scrub_gnt),
      .scrub_rmw_i (scrub_rmw),
      .scrub_free_i(scrub_free),
      .op_done_i   (sched_done),
      .op_i        (wq_head),
      .clean_i     (clean_acc),
      .clean_gnt_i (clean_gnt),
      .log_push_o  (log_push),
      .log_o       (log_rec),
      .single_inc_o(err_single_inc),
      .double_inc_o(err_double_inc),
      .lost_count_o(err_lost)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HF_ASSERT_KNOWN(a_result_known, result_valid_o, clk_i, rst_n)
  `HF_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_n)
  // Counted from the front-end register, because lookups at the two edges
  // of the reset release are not taken
  `HF_ASSERT(a_latency, level_ctx[0].valid |-> ##(LOOKUP_LATENCY-1) result_valid_o, clk_i, rst_n)

`ifndef SYNTHESIS
  // Lookups in flight, one bit per stage after the front end
  logic [LOOKUP_LATENCY-2:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[LOOKUP_LATENCY-3:0], level_ctx[0].valid};
    end
  end

  `HF_ASSERT(a_no_stray_result, result_valid_o |-> flight_q[LOOKUP_LATENCY-2], clk_i, rst_n)

  // Pool identity, checked only while no command, completion, pop or
  // cleaning is between two of the counts
  logic                  block_idle;
  logic [NUM_LEVELS-1:0] pool_balanced;

  assign block_idle = init_done && planner_idle && (inflight == '0) && !cpl_push && tel_idle &&
      (&alloc_idle);

  always_comb begin
    pool_balanced = '1;
    for (int l = 1; l < NUM_LEVELS; l++) begin
      int unsigned total;
      total = int'(pool_free[l]) + int'(pool_reclaiming[l]) + int'(pool_retired[l]);
      for (int t = 0; t < NUM_TABLES; t++) begin
        total += int'(tel_held[t][l]);
      end
      pool_balanced[l] = (total == pool_chunks(l));
    end
  end

  `HF_ASSERT(a_pool_identity, block_idle |-> (&pool_balanced), clk_i, rst_n)
`endif

endmodule
