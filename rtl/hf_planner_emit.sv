// =============================================================================
// hf_planner_emit.sv : planner write-queue pushes and child header rewrites
// =============================================================================

`include "hf_assert.svh"

module hf_planner_emit
  import hf_pkg::*;
#(
    parameter int unsigned WQ_IDX_W = $clog2(NUM_WQ)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [SEQ_W-1:0] seq_i,
    input hf_header_t             header_i,

    // One single op, or one range word plus up to four child header rewrites
    input  logic                     load_i,
    input  logic                     load_op_i,
    input  hf_wq_op_t                load_op_data_i,
    input  logic      [WQ_IDX_W-1:0] load_queue_i,
    input  logic                     load_range_i,
    output logic                     free_o,
    output logic                     idle_o,

    // Range word at the target level
    input logic       [  LEVEL_W-1:0] target_i,
    input hf_word_t                   word_i,
    input logic       [    LANES-1:0] write_lanes_i,
    input logic       [    LANES-1:0] header_lanes_i,
    input hf_rd_req_t                 addr_i,
    input logic       [ROOT_BITS-1:0] index_i,

    // Push engine: seeds out, header ops in
    output logic                      seed_push_o,
    output logic      [  CHUNK_W-1:0] seed_chunk_o,
    output logic      [ROOT_BITS-1:0] seed_index_o,
    input  logic      [          5:0] seed_free_i,
    input  logic                      engine_op_valid_i,
    input  hf_wq_op_t                 engine_op_i,
    input  logic      [ WQ_IDX_W-1:0] engine_op_queue_i,
    output logic                      engine_op_ready_o,

    // Write queues
    output logic      [NUM_WQ-1:0] wq_push_o,
    output hf_wq_op_t              wq_op_o,
    input  logic      [NUM_WQ-1:0] wq_full_i
);

  logic                                        op_valid_q;
  hf_wq_op_t                                   op_q;
  logic       [     WQ_IDX_W-1:0]              op_queue_q;
  logic       [        LANES-1:0]              hdr_pend_q;
  logic       [        LANES-1:0][CHUNK_W-1:0] hdr_chunk_q;
  logic       [      LEVEL_W-1:0]              hdr_level_q;
  logic       [    ROOT_BITS-1:0]              hdr_index_q;
  logic       [        LANES-1:0]              hdr_first;
  hf_rd_req_t                                  hdr_addr;
  logic       [       LANE_W-1:0]              hdr_lane;
  logic                                        push_valid;
  hf_wq_op_t                                   push_op;
  logic       [     WQ_IDX_W-1:0]              push_queue;
  logic                                        push_full;
  logic       [(1<<WQ_IDX_W)-1:0]              wq_full_padded;
  logic                                        push_fire;

  // ===========================================================================
  // Push selection
  // ===========================================================================

  // The op goes first, then the child headers in lane order
  assign hdr_first = hdr_pend_q & ~(hdr_pend_q - 1'b1);

  always_comb begin
    hdr_addr = header_addr(hdr_level_q, hdr_chunk_q[0]);
    hdr_lane = '0;
    for (int lane = LANES - 1; lane > 0; lane--) begin
      if (hdr_first[lane]) begin
        hdr_addr = header_addr(hdr_level_q, hdr_chunk_q[lane]);
        hdr_lane = LANE_W'(lane);
      end
    end
  end

  always_comb begin
    push_valid = op_valid_q || (hdr_pend_q != '0);
    push_op    = op_q;
    push_queue = op_queue_q;
    if (!op_valid_q) begin
      push_op    = make_op(seq_i, WQ_LIVE, hdr_addr, '1, WORD_DATA_W'(header_i));
      push_queue = WQ_IDX_W'(hdr_level_q);
    end
  end

  // A child header write also hands its chunk to the push engine
  // Queue numbers past the last queue read as full
  assign wq_full_padded = {{((1 << WQ_IDX_W) - NUM_WQ) {1'b1}}, wq_full_i};
  assign push_full = wq_full_padded[push_queue];
  assign push_fire = push_valid && !push_full && (op_valid_q || (seed_free_i != '0));
  assign seed_push_o = push_fire && !op_valid_q;
  assign seed_chunk_o = hdr_chunk_q[hdr_lane];
  assign seed_index_o = hdr_index_q | ROOT_BITS'(hdr_lane);
  assign engine_op_ready_o = !push_fire && !wq_full_padded[engine_op_queue_i];
  assign wq_op_o = push_fire ? push_op : engine_op_i;

  always_comb begin
    wq_push_o = '0;
    if (push_fire) begin
      wq_push_o[push_queue] = 1'b1;
    end else if (engine_op_valid_i && engine_op_ready_o) begin
      wq_push_o[engine_op_queue_i] = 1'b1;
    end
  end

  // A new load is taken once the last pending op leaves
  assign idle_o = !push_valid;
  assign free_o = !push_valid ||
      (push_fire && (op_valid_q ? (hdr_pend_q == '0) : (hdr_first == hdr_pend_q)));

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q  <= 1'b0;
      op_q        <= '0;
      op_queue_q  <= '0;
      hdr_pend_q  <= '0;
      hdr_chunk_q <= '0;
      hdr_level_q <= '0;
      hdr_index_q <= '0;
    end else if (load_i && load_range_i) begin
      op_valid_q  <= (write_lanes_i != '0);
      op_q        <= make_op(seq_i, WQ_LIVE, addr_i, write_lanes_i, WORD_DATA_W'(word_i));
      op_queue_q  <= WQ_IDX_W'(target_i);
      hdr_pend_q  <= header_lanes_i;
      hdr_level_q <= target_i + 1'b1;
      hdr_index_q <= index_i;
      for (int lane = 0; lane < LANES; lane++) begin
        hdr_chunk_q[lane] <= word_i[lane].payload;
      end
    end else if (load_i) begin
      op_valid_q  <= load_op_i;
      op_q        <= load_op_data_i;
      op_queue_q  <= load_queue_i;
      hdr_pend_q  <= '0;
      hdr_chunk_q <= '0;
      hdr_level_q <= '0;
      hdr_index_q <= '0;
    end else if (push_fire) begin
      if (op_valid_q) begin
        op_valid_q <= 1'b0;
      end else begin
        hdr_pend_q <= hdr_pend_q & ~hdr_first;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT(a_load_when_free, load_i |-> free_o)
  `HF_ASSERT(a_push_not_full, (wq_push_o & wq_full_i) == '0)
  `HF_ASSERT(a_push_onehot, $onehot0(wq_push_o))
  `HF_ASSERT(a_push_queue_range, push_fire |-> (32'(push_queue) < NUM_WQ))
  `HF_ASSERT(a_engine_queue_range, engine_op_valid_i |-> (32'(engine_op_queue_i) < NUM_WQ))
  `HF_ASSERT(a_seed_room, seed_push_o |-> (seed_free_i != '0))
  `HF_ASSERT(a_engine_held, (engine_op_valid_i && !engine_op_ready_o) |=> engine_op_valid_i)
  `HF_ASSERT(a_op_held, (push_valid && !push_fire) |=> (push_valid && $stable(push_op)))
  `HF_ASSERT_KNOWN(a_known_push, wq_push_o)

endmodule
