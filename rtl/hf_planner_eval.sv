// =============================================================================
// hf_planner_eval.sv : entry rules for one word of a range
// =============================================================================

`include "hf_assert.svh"

module hf_planner_eval
  import hf_pkg::*;
(
    input  hf_word_t                word_i,
    input  logic     [   LANES-1:0] lanes_i,
    input  logic                    add_i,
    input  logic                    delete_i,
    input  logic                    modify_i,
    input  logic                    scan_i,
    input  logic     [  ELEN_W-1:0] length_i,
    input  logic     [NH_IDX_W-1:0] nh_i,
    input  logic                    repl_own_i,
    input  logic     [  ELEN_W-1:0] repl_length_i,
    output hf_word_t                word_o,
    output logic     [   LANES-1:0] write_lanes_o,
    output logic     [   LANES-1:0] header_lanes_o,
    output logic                    held_o,
    output logic                    shorter_o
);

  // A pivot carries the length of the route held in its child header, so the
  // rank of that header is known without reading it.
  always_comb begin
    word_o         = word_i;
    write_lanes_o  = '0;
    header_lanes_o = '0;
    held_o         = 1'b0;
    shorter_o      = 1'b0;

    for (int lane = 0; lane < LANES; lane++) begin
      hf_entry_t entry;
      hf_entry_t next;
      logic      same;
      logic      below;

      entry = word_i[lane];
      next  = entry;
      same  = lanes_i[lane] && !entry.inherited && (entry.length == length_i);
      below = lanes_i[lane] && (entry.inherited || (entry.length < length_i));

      if (scan_i) begin
        // Default route: only inheriting pivots pass it on
        header_lanes_o[lane] = lanes_i[lane] && entry.child && entry.inherited;
      end else begin
        held_o    = held_o | same;
        shorter_o = shorter_o | below;

        // Add
        if (add_i && below) begin
          next.inherited       = 1'b0;
          next.length          = length_i;
          next.payload         = entry.child ? entry.payload : nh_i;
          write_lanes_o[lane]  = 1'b1;
          header_lanes_o[lane] = entry.child;
        end

        // Delete
        if (delete_i && same) begin
          next.inherited       = !repl_own_i;
          next.length          = repl_own_i ? repl_length_i : '0;
          next.payload         = entry.child ? entry.payload : (repl_own_i ? nh_i : '0);
          write_lanes_o[lane]  = 1'b1;
          header_lanes_o[lane] = entry.child;
        end

        // Modify
        if (modify_i && same) begin
          next.payload         = entry.child ? entry.payload : nh_i;
          write_lanes_o[lane]  = !entry.child && (entry.payload != nh_i);
          header_lanes_o[lane] = entry.child;
        end
      end

      word_o[lane] = next;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [LANES-1:0] pivot_lanes;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pivot_lanes[lane] = word_i[lane].child;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({word_i, lanes_i})) begin
      a_header_on_pivot :
      assert ((header_lanes_o & ~pivot_lanes) == '0)
      else $error("child header rewrite requested for a leaf");
      a_lanes_in_range :
      assert (((write_lanes_o | header_lanes_o) & ~lanes_i) == '0)
      else $error("change outside the range");
    end
  end
`endif

endmodule
