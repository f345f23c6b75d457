// =============================================================================
// hf_push_frontier.sv : child chunks of one level, reserved per word read
// =============================================================================

`include "hf_assert.svh"

module hf_push_frontier
  import hf_pkg::*;
#(
    parameter int unsigned LEVEL  = 1,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned USED_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry reserved when a word read of this level is issued
    input  logic               alloc_i,
    input  logic [CHUNK_W-1:0] alloc_chunk_i,
    input  logic [       63:0] alloc_path_i,
    output logic               room_o,
    output logic [ USED_W-1:0] used_o,

    // Oldest reserved entry takes the response
    input  logic                     fill_i,
    input  hf_rd_rsp_t               fill_rsp_i,
    output logic       [CHUNK_W-1:0] fill_chunk_o,

    // Children, one per cycle, in word and lane order
    output logic               child_valid_o,
    output logic [CHUNK_W-1:0] child_chunk_o,
    output logic [       63:0] child_path_o,
    input  logic               child_take_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WORD_IDX_W = WORD_INDEX_W;
  localparam int unsigned PARENT_BITS = ROOT_BITS + STRIDE * (LEVEL - 1);
  localparam int unsigned WORD_BITS = PARENT_BITS + WORD_IDX_W;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic     [  CHUNK_W-1:0]              parent_q     [DEPTH];
  logic     [WORD_BITS-1:0]              path_q       [DEPTH];
  logic     [    LANES-1:0]              lanes_q      [DEPTH];
  logic     [    LANES-1:0][CHUNK_W-1:0] payload_q    [DEPTH];
  logic     [    PTR_W-1:0]              alloc_ptr_q;
  logic     [    PTR_W-1:0]              fill_ptr_q;
  logic     [    PTR_W-1:0]              head_ptr_q;
  logic     [   USED_W-1:0]              used_q;
  logic     [   USED_W-1:0]              unfilled_q;
  logic     [    LANES-1:0]              head_lanes_q;

  hf_word_t                              fill_word;
  logic     [    LANES-1:0]              fill_lanes;
  logic     [    LANES-1:0][CHUNK_W-1:0] fill_payload;
  logic                                  head_filled;
  logic     [    LANES-1:0]              head_lanes;
  logic     [    LANES-1:0]              head_first;
  logic     [   LANE_W-1:0]              head_lane;
  logic                                  head_skip;
  logic                                  head_pop;
  logic     [    PTR_W-1:0]              next_ptr;
  logic     [    LANES-1:0]              next_lanes;
  logic     [    LANES-1:0]              stay_lanes;

  assign fill_word = hf_word_t'(fill_rsp_i.data);

  // Uncorrectable words give no children
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fill_lanes[lane]   = !fill_rsp_i.double && fill_word[lane].child && fill_word[lane].inherited;
      fill_payload[lane] = fill_word[lane].payload;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      parent_q[alloc_ptr_q] <= alloc_chunk_i;
      path_q[alloc_ptr_q]   <= alloc_path_i[63-:WORD_BITS];
    end
    if (fill_i) begin
      payload_q[fill_ptr_q] <= fill_payload;
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================

  // The head entry's lanes are kept in a register of their own, so that no
  // pointer select lies between the frontier and the next level's take
  assign head_filled = (used_q != unfilled_q);
  assign head_lanes  = head_lanes_q;
  assign head_first  = head_lanes & ~(head_lanes - 1'b1);

  always_comb begin
    head_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (head_first[lane]) begin
        head_lane = LANE_W'(lane);
      end
    end
  end

  // An entry left with no children leaves on its own
  assign head_skip = head_filled && (head_lanes == '0);
  assign head_pop = head_skip || (child_take_i && (head_first == head_lanes));

  assign child_valid_o = head_filled && (head_lanes != '0);
  // One-hot lane select, which leaves no out-of-range read
  always_comb begin
    child_chunk_o = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (head_first[lane]) begin
        child_chunk_o = payload_q[head_ptr_q][lane];
      end
    end
  end
  assign child_path_o = 64'({path_q[head_ptr_q], head_lane}) << (64 - WORD_BITS - LANE_W);

  // Lanes of the head after this cycle, prepared for both outcomes so that
  // the pop only selects. A fill while the head is unfilled is the head's.
  assign next_ptr = head_ptr_q + 1'b1;
  assign next_lanes = (fill_i && (fill_ptr_q == next_ptr)) ? fill_lanes : lanes_q[next_ptr];

  always_comb begin
    stay_lanes = head_lanes_q;
    if (child_take_i) begin
      stay_lanes = head_lanes_q & ~head_first;
    end else if (fill_i && !head_filled) begin
      stay_lanes = fill_lanes;
    end
  end

  assign room_o = (used_q < USED_W'(DEPTH));
  assign used_o = used_q;
  assign fill_chunk_o = parent_q[fill_ptr_q];

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      fill_ptr_q   <= '0;
      head_ptr_q   <= '0;
      used_q       <= '0;
      unfilled_q   <= '0;
      head_lanes_q <= '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        lanes_q[entry] <= '0;
      end
    end else begin
      if (alloc_i) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (fill_i) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
        lanes_q[fill_ptr_q] <= fill_lanes;
      end
      if (head_pop) begin
        head_ptr_q <= next_ptr;
      end
      head_lanes_q <= head_pop ? next_lanes : stay_lanes;
      used_q       <= used_q + USED_W'(alloc_i) - USED_W'(head_pop);
      unfilled_q   <= unfilled_q + USED_W'(alloc_i) - USED_W'(fill_i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  `HF_ASSERT_STATIC(a_depth_pow2, (DEPTH & (DEPTH - 1)) == 0)
  `HF_ASSERT_STATIC(a_level_has_children, LEVEL < NUM_LEVELS - 1)
  `HF_ASSERT(a_alloc_room, alloc_i |-> room_o)
  `HF_ASSERT(a_fill_reserved, fill_i |-> (unfilled_q != '0))
  `HF_ASSERT(a_take_valid, child_take_i |-> child_valid_o)
  `HF_ASSERT(a_unfilled_bound, unfilled_q <= used_q)
  `HF_ASSERT(a_used_bound, used_q <= USED_W'(DEPTH))
  `HF_ASSERT(a_child_held, (child_valid_o && !child_take_i) |=> (child_valid_o && $stable
                           (child_chunk_o) && $stable(child_path_o)))
  `HF_ASSERT(a_take_clears_lane, (child_take_i && !head_pop) |=> (head_lanes_q == $past
                                 (head_lanes & ~head_first)))
  `HF_ASSERT_KNOWN(a_known_child, child_valid_o)

  // Single-bit flags need no action here
  logic unused;
  assign unused = ^{fill_rsp_i.single, alloc_path_i[63-WORD_BITS:0]};

endmodule
