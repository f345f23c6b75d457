// =============================================================================
// hf_ram_backdoor.sv : backdoor for the tiles of one RAM wrapper
// =============================================================================

// Each instance has its own ARRAY and BANK, so every class below belongs to
// exactly one wrapper instance. The upward names into the wrapper sit in module
// functions that the classes call, because Verilator resolves upward names only
// outside a class. They start at the tile module's generate blocks, and no
// scope here may be named g_flops or g_macro, as it would hide those.
module hf_ram_backdoor
  import hf_pkg::*;
#(
    parameter hf_array_e   ARRAY       = ARR_NONE,
    parameter int unsigned BANK        = 0,
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned DEPTH       = 256,
    parameter bit          USE_FLOPS   = 1'b1,
    parameter int unsigned MACRO_DEPTH = 1,
    parameter int unsigned MACRO_W     = 1,
    parameter int unsigned DEEP        = 1,
    parameter int unsigned WIDE        = 1
) ();

  // ===========================================================================
  // Flop array
  // ===========================================================================

  if (ARRAY != ARR_NONE && USE_FLOPS) begin : g_flop_store
    function automatic hf_mem_backdoor_pkg::word_t read_flops(int unsigned row);
      return hf_mem_backdoor_pkg::word_t'(g_flops.mem_q[row]);
    endfunction

    function automatic void write_flops(int unsigned row, hf_mem_backdoor_pkg::word_t value);
      g_flops.mem_q[row] = value[WIDTH-1:0];
    endfunction

    /* verilator lint_off DECLFILENAME */
    class storage_c extends hf_mem_backdoor_pkg::hf_storage;
      function new();
        super.new(DEPTH, WIDTH);
      endfunction

      virtual function hf_mem_backdoor_pkg::word_t read_row(int unsigned row);
        return read_flops(row);
      endfunction

      virtual function void write_row(int unsigned row, hf_mem_backdoor_pkg::word_t value);
        write_flops(row, value);
      endfunction
    endclass
    /* verilator lint_on DECLFILENAME */

    storage_c storage;
    hf_mem_backdoor_pkg::hf_flop_memory memory;

    initial begin
      storage = new();
      memory  = new(hf_mem_backdoor_pkg::wrapper_path($sformatf("%m")), ARRAY, BANK, storage);
      hf_mem_backdoor_pkg::register_memory(memory);
    end
  end

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

  if (ARRAY != ARR_NONE && !USE_FLOPS) begin : g_tile_store
    for (genvar d = 0; d < DEEP; d++) begin : g_deep
      for (genvar w = 0; w < WIDE; w++) begin : g_wide
        function automatic hf_mem_backdoor_pkg::word_t read_tile(int unsigned row);
          return hf_mem_backdoor_pkg::word_t'(
              g_macro.g_deep[d].g_wide[w].g_family.g_kind.u_macro.u_array.mem[row]);
        endfunction

        function automatic void write_tile(int unsigned row, hf_mem_backdoor_pkg::word_t value);
          g_macro.g_deep[d].g_wide[w].g_family.g_kind.u_macro.u_array.mem[row] =
              value[MACRO_W-1:0];
        endfunction

        /* verilator lint_off DECLFILENAME */
        class storage_c extends hf_mem_backdoor_pkg::hf_storage;
          function new();
            super.new(MACRO_DEPTH, MACRO_W);
          endfunction

          virtual function hf_mem_backdoor_pkg::word_t read_row(int unsigned row);
            return read_tile(row);
          endfunction

          virtual function void write_row(int unsigned row, hf_mem_backdoor_pkg::word_t value);
            write_tile(row, value);
          endfunction
        endclass
        /* verilator lint_on DECLFILENAME */

        // Accesses of the first column stand for the whole row
        if (w == 0 && ARRAY <= ARR_BUCKET && BANK < NUM_BANKS) begin : g_monitor
          always @(posedge g_macro.g_deep[d].g_wide[w].g_family.g_kind.u_macro.u_array.clk) begin
            if (hf_mem_backdoor_pkg::watch_on[ARRAY][BANK] &&
                g_macro.g_deep[d].g_wide[w].g_family.g_kind.u_macro.u_array.ce_in === 1'b1) begin
              hf_mem_backdoor_pkg::record_access(
                  ARRAY, BANK,
                  d * MACRO_DEPTH + int'(g_macro.g_deep[d].g_wide[w].g_family.g_kind.u_macro.u_array.addr_in),
                  g_macro.g_deep[d].g_wide[w].g_family.g_kind.u_macro.u_array.we_in === 1'b1, $time);
            end
          end
        end

        storage_c storage;

        initial begin
          storage = new();
          hf_mem_backdoor_pkg::register_tile($sformatf("%m"), ARRAY, BANK, WIDTH, DEPTH,
                                             MACRO_DEPTH, MACRO_W, DEEP, WIDE, d, w, storage);
        end
      end
    end
  end

endmodule
