// =============================================================================
// hf_cpl_fifo_formal.sv : completion FIFO head and order
// =============================================================================

`include "hf_assert.svh"

module hf_cpl_fifo_formal
  import hf_pkg::*;
#(
    parameter int unsigned DEPTH     = CPL_FIFO_DEPTH,
    // One free bit already tells a record from its neighbours, which the
    // deeper run uses to stay within its time
    parameter int unsigned DATA_BITS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 push_i,
    input  logic [DATA_BITS-1:0] push_data_i,
    input  logic                 pop_i,
    output logic                 head_valid_o,
    output logic [DATA_BITS-1:0] head_o
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // ===========================================================================
  // Unit
  // ===========================================================================

  // The FIFO handles a record as one word under its code, so free bits in
  // the tag stand for the record
  hf_cpl_t                   push_cpl;
  hf_cpl_t                   head;
  logic        [LEVEL_W-1:0] level;
  hf_err_rpt_t               err;

  always_comb begin
    push_cpl     = '0;
    push_cpl.tag = $bits(push_cpl.tag)'(push_data_i);
  end

  hf_cpl_fifo #(
      .DEPTH      (DEPTH),
      .LEVEL_WIDTH(LEVEL_W)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_cpl_i  (push_cpl),
      .pop_i       (pop_i),
      .head_valid_o(head_valid_o),
      .head_o      (head),
      .level_o     (level),
      .err_o       (err)
  );

  assign head_o = head.tag[DATA_BITS-1:0];

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  logic [DATA_BITS-1:0] queue_q [DEPTH];
  logic [    PTR_W-1:0] rd_q;
  logic [    PTR_W-1:0] wr_q;
  logic [  LEVEL_W-1:0] count_q;
  logic                 pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
      pop_q   <= 1'b0;
    end else begin
      if (push_i) begin
        queue_q[wr_q] <= push_data_i;
        wr_q          <= wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= rd_q + 1'b1;
      end
      count_q <= count_q + LEVEL_W'(push_i) - LEVEL_W'(pop_i);
      pop_q   <= pop_i;
    end
  end

  // A record is at the head whenever the level counts one
  logic head_ok;

  assign head_ok = (head_valid_o == (level != '0));

  // Every record leaves once, in order and unchanged, and none is reported
  // as an error
  logic order_ok;

  assign order_ok = (level == count_q) && !err.valid && (!head_valid_o || ((head == push_cpl_of(
      queue_q[rd_q]
  ))));

  function automatic hf_cpl_t push_cpl_of(logic [DATA_BITS-1:0] data);
    hf_cpl_t cpl;
    cpl     = '0;
    cpl.tag = $bits(cpl.tag)'(data);
    return cpl;
  endfunction

  // ===========================================================================
  // Lemmas that close the induction
  // ===========================================================================

  // Records are held oldest first in the head slots, the fetch stage, the
  // read stage and the RAM from the read address, and each one equals the
  // reference record at its distance from the reference read pointer
  localparam int unsigned SLOTS = 4;
  localparam int unsigned CODE_W = CPL_W + secded_check_w(CPL_W);

  logic [CODE_W-1:0] ref_code[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_ref_code
    hf_secded_enc #(
        .DATA_W(CPL_W)
    ) u_enc (
        .data_i(push_cpl_of(queue_q[i])),
        .code_o(ref_code[i])
    );
  end

  logic [ SLOTS-1:0] slot_valid;
  logic [ PTR_W-1:0] fetch_pos;
  logic [ PTR_W-1:0] read_pos;
  logic [ PTR_W-1:0] ram_pos;
  logic [CODE_W-1:0] read_code;
  logic              counts_ok;
  logic              slots_ok;
  logic              fetch_ok;
  logic              read_ok;
  logic              ram_ok;

  assign slot_valid = u_fifo.u_head.slot_valid_q;
  assign fetch_pos = rd_q + PTR_W'(u_fifo.slot_count);
  assign read_pos = fetch_pos + PTR_W'(u_fifo.fetch_q);
  assign ram_pos = read_pos + PTR_W'(u_fifo.read_q);
  assign read_code  = !u_fifo.read_ram_q ? u_fifo.late_code_q :
      u_fifo.read_addr_q[0] ? u_fifo.g_bank[1].u_ram.u_tiles.g_flops.rdata_q :
                              u_fifo.g_bank[0].u_ram.u_tiles.g_flops.rdata_q;

  // Counts and pointers
  assign counts_ok = (count_q <= LEVEL_W'(DEPTH)) && (wr_q == rd_q + PTR_W'(count_q)) &&
      (32'(level) == 32'(u_fifo.stored_q) + 32'(u_fifo.slots_held)) &&
      (u_fifo.slots_held <= LEVEL_W'(SLOTS)) &&
      (u_fifo.wr_addr_q == u_fifo.rd_addr_q + PTR_W'(u_fifo.stored_q)) &&
      (!u_fifo.fetch_ram_q || u_fifo.fetch_q) && (!u_fifo.read_ram_q || u_fifo.read_q) &&
      (!u_fifo.read_ram_q || (u_fifo.read_addr_q + 1'b1 == u_fifo.rd_addr_q));

  // Head slots, packed from slot 0
  always_comb begin
    slots_ok = (((slot_valid + 1'b1) & slot_valid) == '0);
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid[i]) begin
        slots_ok &= (u_fifo.u_head.slot_q[i] == CPL_W'(push_cpl_of(queue_q[rd_q+PTR_W'(i)])));
      end
    end
  end

  // Read stages
  assign fetch_ok = !u_fifo.fetch_q || (u_fifo.fetch_code_q == ref_code[fetch_pos]);
  assign read_ok  = !u_fifo.read_q || (read_code == ref_code[read_pos]);

  // RAM words from the read address
  always_comb begin
    ram_ok = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      logic [ PTR_W-1:0] addr;
      logic [CODE_W-1:0] word;
      addr = u_fifo.rd_addr_q + PTR_W'(j);
      word = addr[0] ? u_fifo.g_bank[1].u_ram.u_tiles.g_flops.mem_q[addr[PTR_W-1:1]] :
                       u_fifo.g_bank[0].u_ram.u_tiles.g_flops.mem_q[addr[PTR_W-1:1]];
      if (LEVEL_W'(j) < u_fifo.stored_q) begin
        ram_ok &= (word == ref_code[ram_pos+PTR_W'(j)]);
      end
    end
  end

  // The register block pushes only with room, pops only a valid head, and
  // leaves a cycle between pops
  logic env_ok;

  assign env_ok = (!push_i || (level != LEVEL_W'(DEPTH))) && (!pop_i || head_valid_o) &&
      !(pop_i && pop_q);

  // ===========================================================================
  // Proof properties
  // ===========================================================================

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_ok);
  end

  always_comb begin
    if (rst_ni) begin
`ifdef HF_CPL_ORDER
      p_cpl_order : assert (order_ok);
`ifdef HF_CPL_LEMMAS
      p_cpl_counts : assert (counts_ok);
      p_cpl_slots : assert (slots_ok);
      p_cpl_fetch : assert (fetch_ok);
      p_cpl_read : assert (read_ok);
      p_cpl_ram : assert (ram_ok);
`endif
`else
      p_cpl_head : assert (head_ok);
`endif
      c_cpl_full_pop : cover ((level == LEVEL_W'(DEPTH)) && pop_i);
      c_cpl_late_bypass : cover (u_fifo.late_bypass);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_cpl_head, head_ok)
  `HF_ASSERT(s_cpl_order, order_ok)
  `HF_ASSERT(s_cpl_counts, counts_ok)
  `HF_ASSERT(s_cpl_slots, slots_ok)
  `HF_ASSERT(s_cpl_fetch, fetch_ok)
  `HF_ASSERT(s_cpl_read, read_ok)
  `HF_ASSERT(s_cpl_ram, ram_ok)

  c_cpl_full_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (level == LEVEL_W'(DEPTH)) && pop_i);
`endif

endmodule
