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
  hf_rd_req_t                                  hdr_addr_q;
  logic                                        hdr_advance;
  logic       [       NUM_WQ-1:0]              push_sel_q;
  logic       [       NUM_WQ-1:0]              push_sel_d;
  logic       [        LANES-1:0]              hdr_first;
  logic       [        LANES-1:0]              hdr_rest;
  logic       [        LANES-1:0]              next_first;
  logic       [        LANES-1:0]              load_first;
  logic       [       LANE_W-1:0]              hdr_lane;
  logic       [      LEVEL_W-1:0]              load_level;
  logic       [      CHUNK_W-1:0]              load_chunk;
  logic       [      CHUNK_W-1:0]              next_chunk;
  logic                                        push_valid;
  hf_wq_op_t                                   push_op;
  logic       [     WQ_IDX_W-1:0]              push_queue;
  logic                                        push_room;
  logic       [(1<<WQ_IDX_W)-1:0]              wq_full_padded;
  logic                                        push_fire;

  function automatic logic [NUM_WQ-1:0] onehot_queue(logic [WQ_IDX_W-1:0] queue);
    logic [NUM_WQ-1:0] sel;
    sel = '0;
    for (int q = 0; q < NUM_WQ; q++) begin
      sel[q] = (32'(queue) == q);
    end
    return sel;
  endfunction

  // ===========================================================================
  // Push selection
  // ===========================================================================

  // The op goes first, then the child headers in lane order
  assign hdr_first = hdr_pend_q & ~(hdr_pend_q - 1'b1);
  assign hdr_rest  = hdr_pend_q & ~hdr_first;

  always_comb begin
    hdr_lane = '0;
    for (int lane = LANES - 1; lane > 0; lane--) begin
      if (hdr_first[lane]) begin
        hdr_lane = LANE_W'(lane);
      end
    end
  end

  // The head op, its queue and the next header address are held in
  // registers, so that the push leaves with one gate of selection and the
  // write queues and hazard checks see it early in the cycle
  assign push_valid = op_valid_q || (hdr_pend_q != '0);
  assign push_op = op_valid_q ? op_q : make_op(
      seq_i, WQ_LIVE, hdr_addr_q, '1, WORD_DATA_W'(header_i)
  );
  assign push_queue = op_valid_q ? op_queue_q : WQ_IDX_W'(hdr_level_q);
  assign push_room = (push_sel_q & ~wq_full_i) != '0;
  assign push_fire = push_valid && push_room && (op_valid_q || (seed_free_i != '0));

  // A child header write also hands its chunk to the push engine
  // Queue numbers past the last queue read as full
  assign wq_full_padded = {{((1 << WQ_IDX_W) - NUM_WQ) {1'b1}}, wq_full_i};
  assign seed_push_o = push_fire && !op_valid_q;
  assign seed_chunk_o = hdr_chunk_q[hdr_lane];
  assign seed_index_o = hdr_index_q | ROOT_BITS'(hdr_lane);
  assign engine_op_ready_o = !push_fire && !wq_full_padded[engine_op_queue_i];
  assign wq_op_o = push_fire ? push_op : engine_op_i;

  always_comb begin
    wq_push_o = '0;
    if (push_fire) begin
      wq_push_o = push_sel_q;
    end else if (engine_op_valid_i && engine_op_ready_o) begin
      wq_push_o[engine_op_queue_i] = 1'b1;
    end
  end

  // A new load is taken once the last pending op leaves
  assign idle_o = !push_valid;
  assign free_o = !push_valid || (push_fire && (op_valid_q ? (hdr_pend_q == '0) : (hdr_rest == '0)));

  // ===========================================================================
  // Next head
  // ===========================================================================

  // First header lane of a range load
  assign load_first = header_lanes_i & ~(header_lanes_i - 1'b1);
  assign next_first = hdr_rest & ~(hdr_rest - 1'b1);
  assign load_level = target_i + 1'b1;

  always_comb begin
    load_chunk = word_i[0].payload;
    next_chunk = hdr_chunk_q[0];
    for (int lane = LANES - 1; lane > 0; lane--) begin
      if (load_first[lane]) begin
        load_chunk = word_i[lane].payload;
      end
      if (next_first[lane]) begin
        next_chunk = hdr_chunk_q[lane];
      end
    end
  end

  // Queue of the head op, one-hot and empty for a queue past the last
  always_comb begin
    push_sel_d = push_sel_q;
    if (load_i && load_range_i) begin
      push_sel_d = '0;
      if (write_lanes_i != '0) begin
        push_sel_d = onehot_queue(WQ_IDX_W'(target_i));
      end else if (header_lanes_i != '0) begin
        push_sel_d = onehot_queue(WQ_IDX_W'(load_level));
      end
    end else if (load_i) begin
      push_sel_d = load_op_i ? onehot_queue(load_queue_i) : '0;
    end else if (push_fire) begin
      if (op_valid_q) begin
        push_sel_d = (hdr_pend_q != '0) ? onehot_queue(WQ_IDX_W'(hdr_level_q)) : '0;
      end else begin
        push_sel_d = (hdr_rest != '0) ? push_sel_q : '0;
      end
    end
  end

  // The header address is chosen from registers alone. While a further header
  // waits behind the one being pushed no load can be taken, so the late push
  // and load only enable the register.
  assign hdr_advance = !op_valid_q && (hdr_rest != '0);

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_sel_q <= '0;
      hdr_addr_q <= '0;
    end else begin
      push_sel_q <= push_sel_d;
      if (hdr_advance ? push_fire : (load_i && load_range_i)) begin
        hdr_addr_q <= hdr_advance ? header_addr(hdr_level_q, next_chunk) :
            header_addr(load_level, load_chunk);
      end
    end
  end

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
      hdr_level_q <= load_level;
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
        hdr_pend_q <= hdr_rest;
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
  `HF_ASSERT(a_no_load_on_advance, hdr_advance |-> !load_i)
  `HF_ASSERT(a_push_sel, push_valid |-> (push_sel_q == onehot_queue(push_queue)))
  `HF_ASSERT(a_hdr_addr, (!op_valid_q && hdr_pend_q != '0) |-> (hdr_addr_q == header_addr(
                         hdr_level_q, hdr_chunk_q[hdr_lane])))
  `HF_ASSERT_KNOWN(a_known_push, wq_push_o)

endmodule
