// =============================================================================
// hf_ag_planner_push_formal.sv : push engine ops and idle flag
// =============================================================================

`include "hf_assert.svh"

module hf_ag_planner_push_formal
  import hf_pkg::*;
#(
    parameter int unsigned WQ_IDX_W   = $clog2(NUM_WQ),
    parameter int unsigned PUSH_TAG_W = 1 + LEVEL_W + WORD_INDEX_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Command context
    input logic       [  SEQ_W-1:0] seq_i,
    input logic       [TABLE_W-1:0] tbl_i,
    input hf_header_t               header_i,
    input logic       [LEVEL_W-1:0] target_i,
    input logic       [       63:0] prefix_i,

    // Seeds and rebuilds
    input logic                 seed_valid_pick_i,
    input logic [  CHUNK_W-1:0] seed_chunk_i,
    input logic [ROOT_BITS-1:0] seed_index_i,
    input logic                 rebuild_valid_i,
    input logic [  LEVEL_W-1:0] rebuild_level_i,
    input logic [  CHUNK_W-1:0] rebuild_chunk_i,

    // Read port
    input logic                        rd_ready_i,
    input logic                        rsp_valid_pick_i,
    input hf_rd_rsp_t                  rsp_i,
    input logic       [PUSH_TAG_W-1:0] rsp_tag_i,

    // Write queues, records and error log
    input logic                      op_ready_i,
    input hf_meta_t                  meta_rd_data_i  [NUM_LEVELS],
    input logic     [NUM_LEVELS-1:0] meta_rd_double_i,
    input logic                      err_ready_i
);

  localparam int unsigned SEED_CNT_W = 6;
  localparam int unsigned OPEN_W = 4;

  function automatic logic header_array(hf_array_e array);
    return (6'(array) >= 6'(ARR_HDR_L24)) && (6'(array) <= 6'(ARR_HDR_L64));
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The read port answers the engine's reads in order, one answer per read
  // taken with that read's tag, and the allocators answer a record read two
  // cycles later
  logic                              seed_valid;
  logic        [SEED_CNT_W-1:0]      seed_free;
  logic                              rd_valid;
  hf_rd_req_t                        rd_req;
  logic        [PUSH_TAG_W-1:0]      rd_tag;
  logic                              rsp_valid;
  logic                              rsp_pop;
  logic                              op_valid;
  hf_wq_op_t                         op;
  logic        [  WQ_IDX_W-1:0]      op_queue;
  logic        [NUM_LEVELS-1:0]      meta_rd;
  logic        [   CHUNK_W-1:0]      meta_rd_id    [NUM_LEVELS];
  logic        [NUM_LEVELS-1:0]      meta_rd_valid;
  logic        [NUM_LEVELS-1:0]      meta_wr;
  logic        [   CHUNK_W-1:0]      meta_wr_id    [NUM_LEVELS];
  hf_meta_t                          meta_wr_data  [NUM_LEVELS];
  hf_err_rpt_t                       err;
  logic                              idle;
  logic        [    OPEN_W-1:0]      open_q;
  logic        [    OPEN_W-1:0]      oldest_q;
  logic        [PUSH_TAG_W-1:0]      tag_q         [ 1<<OPEN_W];
  logic        [NUM_LEVELS-1:0][1:0] meta_stage_q;

  assign seed_valid = seed_valid_pick_i && (seed_free != '0);
  assign rsp_valid  = rsp_valid_pick_i && (open_q != '0);

  always_comb begin
    for (int level = 0; level < NUM_LEVELS; level++) begin
      meta_rd_valid[level] = meta_stage_q[level][1];
    end
  end

  // ===========================================================================
  // Push engine
  // ===========================================================================

  hf_push #(
      .SEED_DEPTH (32),
      .CHILD_DEPTH(8),
      .SEED_CNT_W (SEED_CNT_W),
      .WQ_IDX_W   (WQ_IDX_W),
      .RD_TAG_W   (PUSH_TAG_W)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_i           (seq_i),
      .tbl_i           (tbl_i),
      .header_i        (header_i),
      .seed_level_i    (target_i + 1'b1),
      .seed_path_i     (chunk_path(prefix_i, target_i)),
      .seed_valid_i    (seed_valid),
      .seed_chunk_i    (seed_chunk_i),
      .seed_index_i    (seed_index_i),
      .seed_free_o     (seed_free),
      .rebuild_valid_i (rebuild_valid_i),
      .rebuild_level_i (rebuild_level_i),
      .rebuild_chunk_i (rebuild_chunk_i),
      .rebuild_path_i  (chunk_path(prefix_i, rebuild_level_i)),
      .rd_valid_o      (rd_valid),
      .rd_req_o        (rd_req),
      .rd_tag_o        (rd_tag),
      .rd_ready_i      (rd_ready_i),
      .rsp_valid_i     (rsp_valid),
      .rsp_i           (rsp_i),
      .rsp_tag_i       (rsp_tag_i),
      .rsp_pop_o       (rsp_pop),
      .op_valid_o      (op_valid),
      .op_o            (op),
      .op_queue_o      (op_queue),
      .op_ready_i      (op_ready_i),
      .meta_rd_o       (meta_rd),
      .meta_rd_id_o    (meta_rd_id),
      .meta_rd_valid_i (meta_rd_valid),
      .meta_rd_data_i  (meta_rd_data_i),
      .meta_rd_double_i(meta_rd_double_i),
      .meta_wr_o       (meta_wr),
      .meta_wr_id_o    (meta_wr_id),
      .meta_wr_data_o  (meta_wr_data),
      .err_o           (err),
      .err_ready_i     (err_ready_i),
      .idle_o          (idle)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  logic                     fired_q;
  logic                     busy_q;
  logic       [  SEQ_W-1:0] seq_q;
  logic       [TABLE_W-1:0] tbl_q;
  hf_header_t               header_q;
  logic       [LEVEL_W-1:0] target_q;
  logic       [       63:0] prefix_q;

  always_ff @(posedge clk_i) begin
    if (rd_valid && rd_ready_i) begin
      tag_q[oldest_q+open_q] <= rd_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      oldest_q     <= '0;
      meta_stage_q <= '0;
      fired_q      <= 1'b0;
      busy_q       <= 1'b0;
      seq_q        <= '0;
      tbl_q        <= '0;
      header_q     <= '0;
      target_q     <= '0;
      prefix_q     <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(rd_valid && rd_ready_i) - OPEN_W'(rsp_pop);
      if (rsp_pop) begin
        oldest_q <= oldest_q + 1'b1;
      end
      for (int level = 0; level < NUM_LEVELS; level++) begin
        meta_stage_q[level] <= {meta_stage_q[level][0], meta_rd[level]};
      end
      fired_q  <= seed_valid || rebuild_valid_i;
      busy_q   <= !idle;
      seq_q    <= seq_i;
      tbl_q    <= tbl_i;
      header_q <= header_i;
      target_q <= target_i;
      prefix_q <= prefix_i;
    end
  end

  // ===========================================================================
  // Contract
  // ===========================================================================

  // A header op is a LIVE write of a chunk header under the command's
  // number, the engine is busy in the cycle after a seed or a rebuild, it
  // leaves its idle state only for one, and it pushes no op while idle
  logic op_array;
  logic op_ok;
  logic busy_ok;
  logic wake_ok;
  logic idle_ok;

  assign op_array = header_array(op.array);
  assign op_ok = !op_valid || ((op.seq == seq_i) && (op.cls == WQ_LIVE) && op_array &&
      (32'(op_queue) < NUM_WQ));
  assign busy_ok = !fired_q || !idle;
  assign wake_ok = idle || seed_valid || rebuild_valid_i || fired_q || busy_q;
  assign idle_ok = !idle || !op_valid;

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The command fields stay in place while the engine is busy (plan,
  // p_engine_context), a rebuild names a chunk level, the port holds at
  // most 15 reads, and an answer carries the tag of the oldest open read
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      if (busy_q) begin
        assume ((seq_i == seq_q) && (tbl_i == tbl_q) && (header_i == header_q) &&
                (target_i == target_q) && (prefix_i == prefix_q));
      end
      if (rebuild_valid_i) begin
        assume ((rebuild_level_i != '0) && (32'(rebuild_level_i) < NUM_LEVELS));
      end
      if (open_q == '1) begin
        assume (!rd_ready_i);
      end
      if (rsp_valid) begin
        assume (rsp_tag_i == tag_q[oldest_q]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_push_op : assert (op_ok);
      p_push_busy : assert (busy_ok);
      p_push_wake : assert (wake_ok);
      p_push_idle : assert (idle_ok);

      c_op : cover (op_valid && op_ready_i);
      c_read : cover (rsp_pop);
    end
  end
`endif

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

`ifndef FORMAL
  `HF_ASSERT(s_push_op, op_ok)
  `HF_ASSERT(s_push_busy, busy_ok)
  `HF_ASSERT(s_push_wake, wake_ok)
  `HF_ASSERT(s_push_idle, idle_ok)
`endif

endmodule
