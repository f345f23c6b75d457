// =============================================================================
// hf_ag_planner_formal_tb.sv : random stimulus for the planner harness
// =============================================================================

module hf_ag_planner_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_AT = 31000;
  localparam int unsigned POOL = pool_chunks(1);

  // Stimulus odds, one in N
  localparam int unsigned RAW_CMD_ODDS = 16;
  localparam int unsigned SINGLE_ODDS = 32;
  localparam int unsigned DOUBLE_ODDS = 64;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           init_step;
  hf_table_cfg_t [NUM_TABLES-1:0] table_cfg;
  logic                           cmd_new_valid;
  hf_cmd_t                        cmd_new;
  logic          [           8:0] cpl_free_pick;
  logic          [           3:0] inflight_pick;
  logic                           cpl_now;
  logic                           cpl_pop;
  logic                           drained;
  logic                           rd_gnt;
  hf_rd_rsp_t                     rd_rsp         [NUM_SCHED];
  hf_header_t    [NUM_TABLES-1:0] root_hdr;
  logic                           hz_hit;
  logic                           sw_valid_pick;
  logic                           sw_end;
  hf_rd_rsp_t                     sw_rsp;
  logic          [ ROOT_BITS-1:0] sw_index;
  logic          [    NUM_WQ-1:0] wq_full;
  logic                           pop_valid_pick;
  logic          [   CHUNK_W-1:0] pop_id;
  logic                           pop_err;
  hf_meta_t                       meta_rd_data;
  logic                           meta_rd_double;
  logic                           release_pick;
  logic          [   CHUNK_W-1:0] release_id;
  int unsigned                    ends = 0;
  int unsigned                    failed = 0;
  int unsigned                    pushes = 0;
  int unsigned                    reclaims = 0;
  int unsigned                    status_count   [       16];

  always #5 clk = !clk;

  hf_ag_planner_formal u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_step_i     (init_step),
      .table_cfg_i     (table_cfg),
      .cmd_new_valid_i (cmd_new_valid),
      .cmd_new_i       (cmd_new),
      .cpl_free_pick_i (cpl_free_pick),
      .inflight_pick_i (inflight_pick),
      .cpl_now_i       (cpl_now),
      .cpl_pop_i       (cpl_pop),
      .drained_i       (drained),
      .rd_gnt_i        (rd_gnt),
      .rd_rsp_valid_i  ('1),
      .rd_rsp_i        (rd_rsp),
      .root_hdr_i      (root_hdr),
      .hz_hit_i        (hz_hit),
      .sw_valid_pick_i (sw_valid_pick),
      .sw_end_i        (sw_end),
      .sw_rsp_i        (sw_rsp),
      .sw_index_i      (sw_index),
      .wq_full_i       (wq_full),
      .pop_valid_pick_i(pop_valid_pick),
      .pop_id_i        (pop_id),
      .pop_err_i       (pop_err),
      .meta_rd_data_i  (meta_rd_data),
      .meta_rd_double_i(meta_rd_double),
      .release_pick_i  (release_pick),
      .release_id_i    (release_id)
  );

  `include "hf_ag_planner_stimulus.svh"

  initial begin
    rst_n          = 1'b0;
    init_step      = 1'b0;
    table_cfg      = '0;
    cmd_new_valid  = 1'b0;
    cmd_new        = '0;
    cpl_free_pick  = '0;
    inflight_pick  = '0;
    cpl_now        = 1'b0;
    cpl_pop        = 1'b0;
    drained        = 1'b0;
    rd_gnt         = 1'b0;
    root_hdr       = '0;
    hz_hit         = 1'b0;
    sw_valid_pick  = 1'b0;
    sw_end         = 1'b0;
    sw_rsp         = '0;
    sw_index       = '0;
    wq_full        = '0;
    pop_valid_pick = 1'b0;
    pop_id         = '0;
    pop_err        = 1'b0;
    meta_rd_data   = '0;
    meta_rd_double = 1'b0;
    release_pick   = 1'b0;
    release_id     = '0;
    for (int t = 0; t < NUM_TABLES; t++) begin
      table_cfg[t] = hf_table_cfg_t'($urandom);
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      rd_rsp[s] = '0;
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      ends += int'(u_harness.cmd_end);
      failed += int'(u_harness.cmd_end && (u_harness.cmd_end_cpl.status != ST_OK));
      pushes += int'(u_harness.wq_push != '0);
      reclaims += int'(u_harness.reclaim[1]);
      if (u_harness.cmd_end) begin
        status_count[u_harness.cmd_end_cpl.status]++;
      end
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      init_step = ($urandom_range(7) == 0);
      if (!u_harness.cmd_held_q) begin
        cmd_new_valid = ($urandom_range(3) != 0);
        cmd_new       = random_cmd();
      end
      cpl_free_pick = 9'($urandom_range(CPL_FIFO_DEPTH));
      inflight_pick = 4'($urandom_range(9));
      cpl_now       = ($urandom_range(3) != 0);
      cpl_pop       = ($urandom_range(1) == 0);
      drained       = ($urandom_range(3) != 0);
      rd_gnt        = ($urandom_range(3) != 0);
      for (int s = 0; s < NUM_SCHED; s++) begin
        rd_rsp[s] = random_rsp(s == NUM_LEVELS - 1);
      end
      for (int t = 0; t < NUM_TABLES; t++) begin
        root_hdr[t] = hf_header_t'($urandom);
      end
      hz_hit         = ($urandom_range(7) == 0);
      sw_valid_pick  = ($urandom_range(1) == 0);
      sw_end         = ($urandom_range(15) == 0);
      sw_rsp         = random_rsp(1'b0);
      sw_index       = ROOT_BITS'($urandom);
      wq_full        = NUM_WQ'($urandom_range(7) == 0 ? $urandom : 0);
      pop_valid_pick = ($urandom_range(1) == 0);
      pop_id         = free_chunk();
      pop_err        = ($urandom_range(31) == 0);
      meta_rd_data   = hf_meta_t'({$urandom, $urandom, $urandom});
      meta_rd_double = ($urandom_range(63) == 0);
      release_pick   = ($urandom_range(7) == 0);
      release_id     = CHUNK_W'($urandom_range(POOL - 1));
    end

    $display("planner harness: %0d ends, %0d failed, %0d pushes, %0d reclaims", ends, failed,
             pushes, reclaims);
    for (int s = 0; s < 8; s++) begin
      $display("  status %0d: %0d ends", s, status_count[s]);
    end
    if ((ends == 0) || (failed == 0) || (pushes == 0)) begin
      $error("stimulus missed a case");
    end
    $finish;
  end

endmodule
