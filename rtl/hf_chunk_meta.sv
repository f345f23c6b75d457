// =============================================================================
// hf_chunk_meta.sv : chunk metadata record port
// =============================================================================

`include "hf_assert.svh"

module hf_chunk_meta
  import hf_pkg::*;
#(
    parameter int unsigned LEVEL = 1,
    parameter int unsigned ID_W  = 13
) (
    input logic clk_i,
    input logic rst_ni,

    // Initialization sweep
    input logic            init_busy_i,
    input logic [ID_W-1:0] init_idx_i,

    // Planner reads and writes
    input  logic                rd_req_i,
    input  logic     [ID_W-1:0] rd_id_i,
    output logic                rd_valid_o,
    output hf_meta_t            rd_data_o,
    output logic                rd_double_o,
    input  logic                wr_i,
    input  logic     [ID_W-1:0] wr_id_i,
    input  hf_meta_t            wr_data_i,

    // Allocator reads and writes, answered in the cycle after the grant
    input  logic                pop_req_i,
    input  logic     [ID_W-1:0] pop_id_i,
    output logic                pop_gnt_o,
    input  logic                clean_rd_req_i,
    input  logic                clean_wr_req_i,
    input  logic     [ID_W-1:0] clean_id_i,
    output logic                clean_rd_gnt_o,
    output logic                clean_wr_gnt_o,
    output hf_meta_t            rdata_o,
    output logic                rdata_double_o,

    output hf_err_rpt_t err_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned POOL = pool_chunks(LEVEL);
  localparam int unsigned META_W = $bits(hf_meta_t);
  localparam int unsigned META_CODE_W = META_W + secded_check_w(META_W);
  localparam int unsigned WBUF_SLOTS = 4;
  localparam int unsigned WBUF_IDX_W = $clog2(WBUF_SLOTS);

  localparam hf_array_e META_ARRAY = hf_array_e'(6'(int'(ARR_META_L24) + LEVEL - 1));
  localparam hf_meta_t FREE_META = '0;

  typedef enum logic [2:0] {
    META_NONE,
    META_INIT,
    META_READ,
    META_DRAIN,
    META_WAIT,
    META_POP,
    META_CLEAN_RD,
    META_CLEAN_WR
  } meta_op_e;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Write stage
  logic                          stage_q;
  logic        [       ID_W-1:0] stage_id_q;
  hf_meta_t                      stage_data_q;
  logic                          stage_rd_match;

  // Write buffer
  logic        [ WBUF_SLOTS-1:0] wbuf_valid_q;
  logic        [       ID_W-1:0] wbuf_id_q      [WBUF_SLOTS];
  hf_meta_t                      wbuf_data_q    [WBUF_SLOTS];
  logic                          wbuf_any;
  logic        [ WBUF_IDX_W-1:0] wbuf_head;
  logic                          wbuf_drain;
  logic        [ WBUF_SLOTS-1:0] wbuf_wr_match;
  logic        [ WBUF_SLOTS-1:0] wbuf_rd_match;
  logic        [ WBUF_SLOTS-1:0] wbuf_load;
  logic                          wbuf_free_any;
  logic        [ WBUF_IDX_W-1:0] wbuf_free;
  logic                          fwd_hit;
  logic        [ WBUF_IDX_W-1:0] fwd_slot;
  logic        [ WBUF_IDX_W-1:0] stage_slot;
  logic                          fwd_hit_q;
  logic        [ WBUF_IDX_W-1:0] fwd_slot_q;
  logic                          fwd_port;
  logic                          fwd_port_q;
  hf_meta_t                      fwd_data;

  // Port write register
  logic                          port_valid_q;
  logic        [       ID_W-1:0] port_id_q;
  logic        [META_CODE_W-1:0] port_code_q;
  logic                          port_write;
  logic                          port_load;
  logic                          stage_to_port;
  logic                          port_rd_match;
  hf_meta_t                      port_next_data;
  logic        [META_CODE_W-1:0] port_next_code;

  // Port
  meta_op_e                      meta_op;
  meta_op_e                      rd_op_q;
  logic        [       ID_W-1:0] rd_row_q;
  logic                          meta_req;
  logic                          meta_we;
  logic        [       ID_W-1:0] meta_addr;
  logic        [META_CODE_W-1:0] free_code;
  logic        [META_CODE_W-1:0] meta_rcode;
  hf_meta_t                      meta_rdata;
  logic        [     SYND_W-1:0] meta_syndrome;
  logic                          meta_single;
  logic                          meta_double;
  logic                          pop_taken;
  hf_err_rpt_t                   err_q;

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // Writes are taken into a register before they reach the buffer or the port
  // register, so the record logic in front of the port has a cycle of its own. A read
  // in the next cycle finds the staged write by forwarding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= 1'b0;
      stage_id_q   <= '0;
      stage_data_q <= '0;
    end else begin
      stage_q <= wr_i;
      if (wr_i) begin
        stage_id_q   <= wr_id_i;
        stage_data_q <= wr_data_i;
      end
    end
  end

  // ===========================================================================
  // Write buffer
  // ===========================================================================

  // Planner reads always win the port, so their latency is fixed. A staged
  // write waits here, one slot per chunk, while the port register is taken,
  // and a later write to a waiting chunk replaces its data.
  always_comb begin
    wbuf_any      = |wbuf_valid_q;
    wbuf_head     = '0;
    wbuf_free_any = 1'b0;
    wbuf_free     = '0;
    for (int i = WBUF_SLOTS - 1; i >= 0; i--) begin
      if (wbuf_valid_q[i]) begin
        wbuf_head = WBUF_IDX_W'(i);
      end else begin
        wbuf_free_any = 1'b1;
        wbuf_free     = WBUF_IDX_W'(i);
      end
    end
    for (int i = 0; i < WBUF_SLOTS; i++) begin
      wbuf_wr_match[i] = wbuf_valid_q[i] && (wbuf_id_q[i] == stage_id_q);
      wbuf_rd_match[i] = wbuf_valid_q[i] && (wbuf_id_q[i] == rd_id_i);
    end
  end

  // Newest first: the staged write, a buffer slot, the port register
  assign stage_rd_match = stage_q && (stage_id_q == rd_id_i);
  assign port_rd_match  = port_valid_q && (port_id_q == rd_id_i);

  // A read takes forwarded data from the buffer or the port register in the
  // next cycle, so only a slot number and a flag follow the late read address.
  // The port register does not write in a read cycle, so it loads only when
  // empty, and then takes the buffer head or the staged write.
  always_comb begin
    fwd_hit = stage_rd_match || (|wbuf_rd_match) || port_rd_match;

    // Buffer slot that the staged write takes
    stage_slot = wbuf_free_any ? wbuf_free : wbuf_head;
    for (int i = 0; i < WBUF_SLOTS; i++) begin
      if (wbuf_wr_match[i]) begin
        stage_slot = WBUF_IDX_W'(i);
      end
    end

    fwd_slot = stage_slot;
    fwd_port = stage_to_port;
    if (!stage_rd_match) begin
      fwd_port = port_rd_match;
      for (int i = 0; i < WBUF_SLOTS; i++) begin
        if (wbuf_rd_match[i]) begin
          fwd_slot = WBUF_IDX_W'(i);
          fwd_port = wbuf_drain && (wbuf_head == WBUF_IDX_W'(i));
        end
      end
    end
  end

  assign wbuf_drain = port_load && wbuf_any;

  // The staged write is copied into its slot whether or not the port takes
  // it, so a planner read of this cycle steers only the valid flags. A full
  // buffer with no matching slot is written only in a drain cycle (see
  // a_wbuf_no_overflow), which frees its head.
  always_comb begin
    for (int i = 0; i < WBUF_SLOTS; i++) begin
      wbuf_load[i] = stage_q && ((|wbuf_wr_match) ? wbuf_wr_match[i] : (stage_slot == WBUF_IDX_W'(i)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_valid_q <= '0;
      for (int i = 0; i < WBUF_SLOTS; i++) begin
        wbuf_id_q[i]   <= '0;
        wbuf_data_q[i] <= '0;
      end
    end else begin
      if (wbuf_drain) begin
        wbuf_valid_q[wbuf_head] <= 1'b0;
      end

      // A write to the slot that drains now keeps the slot, because the
      // drain takes the old data to the port register in this cycle
      for (int i = 0; i < WBUF_SLOTS; i++) begin
        if (wbuf_load[i] && !stage_to_port) begin
          wbuf_valid_q[i] <= 1'b1;
        end
        if (wbuf_load[i]) begin
          wbuf_id_q[i]   <= stage_id_q;
          wbuf_data_q[i] <= stage_data_q;
        end
      end
    end
  end

  // ===========================================================================
  // Port write register
  // ===========================================================================

  // Every write reaches the RAM from this register, already encoded, so the
  // macro's write data pins are driven from flops and its write address and
  // enable from flops chosen only by the reads of the cycle. The register
  // holds the code of a free record while empty, which the initialization
  // and cleaning writes use.
  assign port_write     = (meta_op == META_DRAIN);
  assign port_load      = !port_valid_q || port_write;
  assign stage_to_port  = port_load && !wbuf_any && stage_q;

  assign port_next_data = wbuf_any ? wbuf_data_q[wbuf_head] : stage_data_q;

  hf_secded_enc #(
      .DATA_W(META_W)
  ) u_port_enc (
      .data_i(port_next_data),
      .code_o(port_next_code)
  );

  hf_secded_enc #(
      .DATA_W(META_W)
  ) u_free_enc (
      .data_i(FREE_META),
      .code_o(free_code)
  );

  // The code of the zero record is zero, which is the reset value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_id_q    <= '0;
      port_code_q  <= '0;
    end else if (port_load) begin
      port_valid_q <= wbuf_any || stage_q;
      if (wbuf_any || stage_q) begin
        port_id_q   <= wbuf_any ? wbuf_id_q[wbuf_head] : stage_id_q;
        port_code_q <= port_next_code;
      end else begin
        port_code_q <= free_code;
      end
    end
  end

  // ===========================================================================
  // Port
  // ===========================================================================

  // Internal reads wait until every write has reached the RAM
  always_comb begin
    if (init_busy_i) begin
      meta_op = META_INIT;
    end else if (rd_req_i) begin
      meta_op = META_READ;
    end else if (port_valid_q) begin
      meta_op = META_DRAIN;
    end else if (wbuf_any || stage_q) begin
      meta_op = META_WAIT;
    end else if (pop_req_i) begin
      meta_op = META_POP;
    end else if (clean_rd_req_i) begin
      meta_op = META_CLEAN_RD;
    end else if (clean_wr_req_i) begin
      meta_op = META_CLEAN_WR;
    end else begin
      meta_op = META_NONE;
    end
  end

  always_comb begin
    meta_req  = !(meta_op inside {META_NONE, META_WAIT});
    meta_we   = 1'b0;
    meta_addr = init_idx_i;
    unique case (meta_op)
      META_INIT: begin
        meta_we = 1'b1;
      end
      META_READ: begin
        meta_addr = rd_id_i;
      end
      META_DRAIN: begin
        meta_we   = 1'b1;
        meta_addr = port_id_q;
      end
      META_POP: begin
        meta_addr = pop_id_i;
      end
      META_CLEAN_RD: begin
        meta_addr = clean_id_i;
      end
      META_CLEAN_WR: begin
        meta_we   = 1'b1;
        meta_addr = clean_id_i;
      end
      default: begin
      end
    endcase
  end

  assign pop_gnt_o      = (meta_op == META_POP);
  assign clean_rd_gnt_o = (meta_op == META_CLEAN_RD);
  assign clean_wr_gnt_o = (meta_op == META_CLEAN_WR);


  hf_ram_sp #(
      .ARRAY(META_ARRAY),
      .BANK (0),
      .WIDTH(META_CODE_W),
      .DEPTH(POOL)
  ) u_meta_ram (
      .clk_i  (clk_i),
      .req_i  (meta_req),
      .we_i   (meta_we),
      .addr_i (meta_addr),
      .wdata_i(port_code_q),
      .rdata_o(meta_rcode)
  );

  hf_secded_dec #(
      .DATA_W(META_W)
  ) u_meta_dec (
      .code_i    (meta_rcode),
      .data_o    (meta_rdata),
      .syndrome_o(meta_syndrome),
      .single_o  (meta_single),
      .double_o  (meta_double)
  );

  assign rdata_o        = meta_rdata;
  assign rdata_double_o = meta_double;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_op_q    <= META_NONE;
      rd_row_q   <= '0;
      fwd_hit_q  <= 1'b0;
      fwd_slot_q <= '0;
      fwd_port_q <= 1'b0;
    end else begin
      rd_op_q    <= (meta_req && !meta_we) ? meta_op : META_NONE;
      rd_row_q   <= meta_addr;
      fwd_hit_q  <= (meta_op == META_READ) && fwd_hit;
      fwd_slot_q <= fwd_slot;
      fwd_port_q <= fwd_port;
    end
  end

  assign fwd_data = fwd_port_q ? hf_meta_t'(port_code_q[META_W-1:0]) : wbuf_data_q[fwd_slot_q];

  // ===========================================================================
  // Planner read return
  // ===========================================================================

  // Request in cycle t, data in cycle t+2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o  <= 1'b0;
      rd_data_o   <= '0;
      rd_double_o <= 1'b0;
    end else begin
      rd_valid_o <= (rd_op_q == META_READ);
      if (rd_op_q == META_READ) begin
        rd_data_o   <= fwd_hit_q ? fwd_data : meta_rdata;
        rd_double_o <= !fwd_hit_q && meta_double;
      end
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  // A popped chunk already marked allocated is logged as an uncorrectable
  // metadata word, because the list that named it is corrupt
  assign pop_taken = (rd_op_q == META_POP) && meta_rdata.allocated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q.valid <= (rd_op_q != META_NONE) && !fwd_hit_q &&
          (meta_single || meta_double || pop_taken);
      err_q.source <= (rd_op_q == META_READ) ? SRC_PLANNER : SRC_UPDATE;
      err_q.double <= meta_double || pop_taken;
      err_q.array <= META_ARRAY;
      err_q.bank <= '0;
      err_q.row <= ROW_W'(rd_row_q);
      err_q.syndrome <= meta_syndrome;
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic port_only_match;
  assign port_only_match = port_rd_match && !stage_rd_match && !(|wbuf_rd_match);

  // Lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  `HF_ASSERT(a_rd_latency, rd_req_i |-> ##2 rd_valid_o)
  `HF_ASSERT(a_rd_only, rd_valid_o |-> $past(rd_req_i, 2))
  `HF_ASSERT(a_wbuf_no_overflow,
             stage_q && !stage_to_port |-> wbuf_free_any || (|wbuf_wr_match) || wbuf_drain)
  `HF_ASSERT(a_wbuf_unique, stage_q |-> $onehot0(wbuf_wr_match))
  `HF_ASSERT(a_internal_read_clean,
             meta_op inside {META_POP, META_CLEAN_RD} |-> !wbuf_any && !stage_q && !port_valid_q)
  `HF_ASSERT(a_stage_forward, rd_req_i && stage_rd_match |=> fwd_hit_q && fwd_data == $past
                              (stage_data_q))
  `HF_ASSERT(a_port_forward, rd_req_i && port_only_match |=> fwd_port_q && port_code_q == $past
                             (port_code_q))
  `HF_ASSERT(a_fwd_slot_valid, fwd_hit_q && !fwd_port_q |-> wbuf_valid_q[fwd_slot_q])
  `HF_ASSERT(a_fwd_port_valid, fwd_hit_q && fwd_port_q |-> port_valid_q)
  `HF_ASSERT(a_port_free_code, !port_valid_q |-> port_code_q == free_code)
  `HF_ASSERT(a_one_internal, $onehot0({pop_gnt_o, clean_rd_gnt_o, clean_wr_gnt_o}))
  `HF_ASSERT_KNOWN(a_rd_valid_known, rd_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
