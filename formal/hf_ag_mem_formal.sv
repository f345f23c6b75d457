// =============================================================================
// hf_ag_mem_formal.sv : banked RAM read data against a watched word
// =============================================================================

`include "hf_assert.svh"

module hf_ag_mem_formal
  import hf_pkg::*;
#(
    parameter bit          LK_OUT_REG = 1'b1,
    parameter bit          SWEEP      = 1'b1,
    // The wrapper moves every bit of a word alike, so a narrow word stands
    // for the real ones
    parameter int unsigned WIDTH      = 4,
    parameter int unsigned ROWS       = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_bank_acc_t             lk_acc_i,
    input hf_bank_acc_t             up_acc_i,
    input logic                     up_we_i,
    input logic                     up_all_i,
    input logic         [WIDTH-1:0] up_wdata_i,

    input logic [NUM_BANKS-1:0]            sw_req_i,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] sw_row_i,

    // Word under watch, fixed after reset
    input logic [BANK_W-1:0] watch_bank_i,
    input logic [ ROW_W-1:0] watch_row_i
);

  localparam int unsigned LK_LATENCY = LK_OUT_REG ? 2 : 1;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [    WIDTH-1:0]            lk_rdata;
  logic [    WIDTH-1:0]            up_rdata;
  logic [NUM_BANKS-1:0]            sw_gnt;
  logic [NUM_BANKS-1:0][WIDTH-1:0] sw_rdata;

  // Bank hits as the scheduler forms them
  logic [NUM_BANKS-1:0]            up_hit;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      up_hit[b] = up_acc_i.req && (up_all_i || (up_acc_i.bank == BANK_W'(b)));
    end
  end

  hf_banked_ram #(
      .ARRAY     (ARR_ENT_L16),
      .WIDTH     (WIDTH),
      .ROWS      (ROWS),
      .LK_OUT_REG(LK_OUT_REG),
      .SWEEP     (SWEEP)
  ) u_ram (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lk_acc_i  (lk_acc_i),
      .lk_rdata_o(lk_rdata),
      .up_acc_i  (up_acc_i),
      .up_hit_i  (up_hit),
      .up_we_i   (up_we_i),
      .up_all_i  (up_all_i),
      .up_wdata_i(up_wdata_i),
      .up_rdata_o(up_rdata),
      .sw_req_i  (sw_req_i),
      .sw_row_i  (sw_row_i),
      .sw_gnt_o  (sw_gnt),
      .sw_rdata_o(sw_rdata)
  );

  // ===========================================================================
  // Watched word
  // ===========================================================================

  // The word as it stands, known once written, since the arrays are not reset
  logic                 known_q;
  logic [    WIDTH-1:0] word_q;
  logic [   BANK_W-1:0] watch_bank_q;
  logic [    ROW_W-1:0] watch_row_q;
  logic                 written;
  logic                 lk_read;
  logic                 up_read;
  logic [NUM_BANKS-1:0] sw_read;

  assign written = up_acc_i.req && up_we_i && (up_all_i || (up_acc_i.bank == watch_bank_i)) &&
      (up_acc_i.row == watch_row_i);
  assign lk_read = lk_acc_i.req && (lk_acc_i.bank == watch_bank_i) && (lk_acc_i.row == watch_row_i);
  assign up_read = up_acc_i.req && !up_we_i && (up_acc_i.bank == watch_bank_i) &&
      (up_acc_i.row == watch_row_i);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      sw_read[b] = sw_gnt[b] && (BANK_W'(b) == watch_bank_i) && (sw_row_i[b] == watch_row_i);
    end
  end

  // Expected read data, taken in the access cycle and shifted to the cycle
  // it must appear in
  logic [LK_LATENCY-1:0]            lk_check_q;
  logic [LK_LATENCY-1:0][WIDTH-1:0] lk_word_q;
  logic [           1:0]            up_check_q;
  logic [           1:0][WIDTH-1:0] up_word_q;
  logic [           1:0]            sw_check_q;
  logic [    BANK_W-1:0]            sw_bank_q  [2];
  logic [           1:0][WIDTH-1:0] sw_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q      <= 1'b0;
      word_q       <= '0;
      watch_bank_q <= '0;
      watch_row_q  <= '0;
      lk_check_q   <= '0;
      lk_word_q    <= '0;
      up_check_q   <= '0;
      up_word_q    <= '0;
      sw_check_q   <= '0;
      sw_bank_q[0] <= '0;
      sw_bank_q[1] <= '0;
      sw_word_q    <= '0;
    end else begin
      watch_bank_q <= watch_bank_i;
      watch_row_q  <= watch_row_i;
      if (written) begin
        known_q <= 1'b1;
        word_q  <= up_wdata_i;
      end
      lk_check_q[0] <= lk_read && known_q;
      lk_word_q[0]  <= word_q;
      for (int i = 1; i < LK_LATENCY; i++) begin
        lk_check_q[i] <= lk_check_q[i-1];
        lk_word_q[i]  <= lk_word_q[i-1];
      end
      up_check_q   <= {up_check_q[0], up_read && known_q};
      up_word_q    <= {up_word_q[0], word_q};
      sw_check_q   <= {sw_check_q[0], (sw_read != '0) && known_q};
      sw_bank_q[0] <= watch_bank_i;
      sw_bank_q[1] <= sw_bank_q[0];
      sw_word_q    <= {sw_word_q[0], word_q};
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // The scheduler keeps the update access off the lookup bank and writes
  // every bank at once only before lookups start
  logic env_ok;
  logic rows_ok;

  always_comb begin
    rows_ok = (32'(watch_row_i) < ROWS) && (!lk_acc_i.req || (32'(lk_acc_i.row) < ROWS)) &&
        (!up_acc_i.req || (32'(up_acc_i.row) < ROWS));
    for (int b = 0; b < NUM_BANKS; b++) begin
      rows_ok &= !sw_req_i[b] || (32'(sw_row_i[b]) < ROWS);
    end
  end

  assign env_ok = rows_ok &&
      !(lk_acc_i.req && up_acc_i.req && (lk_acc_i.bank == up_acc_i.bank)) &&
      (!up_all_i || (up_we_i && !lk_acc_i.req));

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Each path returns the word as it stood in the access cycle, with every
  // write of the cycles before and none of the access cycle or after
  logic lk_ok;
  logic up_ok;
  logic sw_ok;

  assign lk_ok = !lk_check_q[LK_LATENCY-1] || (lk_rdata == lk_word_q[LK_LATENCY-1]);
  assign up_ok = !up_check_q[1] || (up_rdata == up_word_q[1]);
  assign sw_ok = !sw_check_q[1] || (sw_rdata[sw_bank_q[1]] == sw_word_q[1]);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (env_ok);
    if (!init_q) begin
      assume ((watch_bank_i == watch_bank_q) && (watch_row_i == watch_row_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      p_mem_lookup : assert (lk_ok);
      p_mem_update : assert (up_ok);
      p_mem_sweep : assert (sw_ok);
      c_mem_lookup : cover (lk_check_q[LK_LATENCY-1]);
      c_mem_update : cover (up_check_q[1]);
      c_mem_sweep : cover (sw_check_q[1]);
    end
  end
`endif

  // ===========================================================================
  // Simulation properties
  // ===========================================================================

`ifndef FORMAL
  a_env :
  assume property (@(posedge clk_i) disable iff (!rst_ni) env_ok);

  `HF_ASSERT(s_mem_lookup, lk_ok)
  `HF_ASSERT(s_mem_update, up_ok)
  `HF_ASSERT(s_mem_sweep, sw_ok)
`endif

endmodule
