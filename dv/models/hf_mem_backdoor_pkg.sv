// =============================================================================
// hf_mem_backdoor_pkg.sv : memory backdoor and upset injection
// =============================================================================

// Classes share this file with the package. Class members are read by the
// testbenches, and pure virtual prototypes name arguments they do not use.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package hf_mem_backdoor_pkg;

  import hf_pkg::*;

  localparam int unsigned MAX_W = 512;

  typedef logic [MAX_W-1:0] word_t;

  // ===========================================================================
  // Storage of one macro or flop array
  // ===========================================================================

  virtual class hf_storage;
    int unsigned depth;
    int unsigned width;

    function new(int unsigned rows, int unsigned bits);
      depth = rows;
      width = bits;
    endfunction

    pure virtual function word_t read_row(int unsigned row);
    pure virtual function void write_row(int unsigned row, word_t value);
  endclass

  // ===========================================================================
  // One memory, seen as rows of code words
  // ===========================================================================

  virtual class hf_memory;
    hf_array_e   array;
    int unsigned bank;
    int unsigned width;
    int unsigned depth;
    string       path;

    pure virtual function word_t read_word(int unsigned row);
    pure virtual function void write_word(int unsigned row, word_t value);
  endclass

  // A memory tiled from macros: DEEP x WIDE tiles, word bits split by column
  class hf_tiled_memory extends hf_memory;
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned deep;
    int unsigned wide;

    function new(string ram_path, hf_array_e ram_array, int unsigned ram_bank,
                 int unsigned ram_width, int unsigned ram_depth, int unsigned tile_depth,
                 int unsigned tile_width, int unsigned tiles_deep, int unsigned tiles_wide);
      path = ram_path;
      array = ram_array;
      bank = ram_bank;
      width = ram_width;
      depth = ram_depth;
      macro_depth = tile_depth;
      macro_width = tile_width;
      deep = tiles_deep;
      wide = tiles_wide;
      tiles = new[tiles_deep * tiles_wide];
    endfunction

    hf_storage tiles[];

    function hf_storage tile(int unsigned d, int unsigned w);
      if (tiles[d*wide+w] == null) begin
        $fatal(1, "hf_mem_backdoor_pkg: tile %0d,%0d of %s is not registered", d, w, path);
      end
      return tiles[d*wide+w];
    endfunction

    virtual function word_t read_word(int unsigned row);
      word_t word;
      word_t slice;
      word = '0;
      for (int unsigned w = 0; w < wide; w++) begin
        slice = tile(row / macro_depth, w).read_row(row % macro_depth);
        for (int unsigned b = 0; b < macro_width && w * macro_width + b < width; b++) begin
          word[w*macro_width+b] = slice[b];
        end
      end
      return word;
    endfunction

    // Spare bits of the last column keep their stored value
    virtual function void write_word(int unsigned row, word_t value);
      hf_storage storage;
      word_t slice;
      for (int unsigned w = 0; w < wide; w++) begin
        storage = tile(row / macro_depth, w);
        slice   = storage.read_row(row % macro_depth);
        for (int unsigned b = 0; b < macro_width && w * macro_width + b < width; b++) begin
          slice[b] = value[w*macro_width+b];
        end
        storage.write_row(row % macro_depth, slice);
      end
    endfunction
  endclass

  // A flop array, reached through the storage handle of its bound module
  class hf_flop_memory extends hf_memory;
    hf_storage storage;

    function new(string ram_path, hf_array_e ram_array, int unsigned ram_bank, hf_storage flops);
      path = ram_path;
      array = ram_array;
      bank = ram_bank;
      width = flops.width;
      depth = flops.depth;
      storage = flops;
    endfunction

    virtual function word_t read_word(int unsigned row);
      return storage.read_row(row);
    endfunction

    virtual function void write_word(int unsigned row, word_t value);
      storage.write_row(row, value);
    endfunction
  endclass

  // ===========================================================================
  // Registry by array and bank
  // ===========================================================================

  hf_memory memories[int unsigned];

  function automatic int unsigned memory_key(hf_array_e array, int unsigned bank);
    return (int'(array) << 8) | bank;
  endfunction

  function automatic void register_memory(hf_memory memory);
    int unsigned key;
    key = memory_key(memory.array, memory.bank);
    if (memories.exists(key)) begin
      $warning("hf_mem_backdoor_pkg: %s bank %0d already registered by %s, %s ignored",
               memory.array.name(), memory.bank, memories[key].path, memory.path);
      return;
    end
    memories[key] = memory;
  endfunction

  // Path of the RAM wrapper that holds a backdoor scope
  function automatic string wrapper_path(string scope);
    for (int index = 0; index + 11 <= scope.len(); index++) begin
      if (scope.substr(index, index + 10) == ".u_backdoor") begin
        return scope.substr(0, index - 1);
      end
    end
    return scope;
  endfunction

  // Macro tiles arrive one by one from the bound module of their RAM wrapper
  function automatic void register_tile(
      string ram_path, hf_array_e array, int unsigned bank, int unsigned width, int unsigned depth,
      int unsigned macro_depth, int unsigned macro_width, int unsigned deep, int unsigned wide,
      int unsigned d, int unsigned w, hf_storage storage);
    int unsigned key;
    hf_tiled_memory memory;
    string path;
    path = wrapper_path(ram_path);
    key  = memory_key(array, bank);
    if (!memories.exists(key)) begin
      memory = new(path, array, bank, width, depth, macro_depth, macro_width, deep, wide);
      memories[key] = memory;
    end
    if (!$cast(memory, memories[key]) || memory.path != path) begin
      $warning("hf_mem_backdoor_pkg: %s bank %0d already registered by %s, %s ignored",
               array.name(), bank, memories[key].path, path);
      return;
    end
    memory.tiles[d*wide+w] = storage;
  endfunction

  function automatic bit exists(hf_array_e array, int unsigned bank);
    return memories.exists(memory_key(array, bank));
  endfunction

  function automatic hf_memory find(hf_array_e array, int unsigned bank);
    if (!exists(array, bank)) begin
      $fatal(1, "hf_mem_backdoor_pkg: no memory registered for %s bank %0d", array.name(), bank);
    end
    return memories[memory_key(array, bank)];
  endfunction

  function automatic int unsigned rows(hf_array_e array, int unsigned bank);
    return find(array, bank).depth;
  endfunction

  function automatic int unsigned width(hf_array_e array, int unsigned bank);
    return find(array, bank).width;
  endfunction

  function automatic string path(hf_array_e array, int unsigned bank);
    return find(array, bank).path;
  endfunction

  // Every registered memory, for random selection
  function automatic void list(ref hf_memory result[$]);
    result.delete();
    foreach (memories[key]) begin
      result.push_back(memories[key]);
    end
  endfunction

  // ===========================================================================
  // Access
  // ===========================================================================

  function automatic void check_row(hf_memory memory, int unsigned row);
    if (row >= memory.depth) begin
      $fatal(1, "hf_mem_backdoor_pkg: row %0d out of range for %s bank %0d (%0d rows)", row,
             memory.array.name(), memory.bank, memory.depth);
    end
  endfunction

  function automatic word_t peek(hf_array_e array, int unsigned bank, int unsigned row);
    hf_memory memory;
    word_t mask;
    memory = find(array, bank);
    check_row(memory, row);
    mask = (word_t'(1) << memory.width) - 1;
    return memory.read_word(row) & mask;
  endfunction

  function automatic void poke(hf_array_e array, int unsigned bank, int unsigned row, word_t value);
    hf_memory memory;
    memory = find(array, bank);
    check_row(memory, row);
    memory.write_word(row, value);
  endfunction

  function automatic bit is_known(hf_array_e array, int unsigned bank, int unsigned row);
    return !$isunknown(peek(array, bank, row));
  endfunction

  // ===========================================================================
  // Access monitor
  // ===========================================================================

  // One macro access, stamped with the simulation time of its clock edge
  typedef struct {
    longint unsigned at;
    int unsigned     row;
    bit              write;
  } access_t;

  bit watch_on[64][NUM_BANKS];
  access_t accesses[int unsigned][$];

  // Accesses of one memory are kept from the call with on set until the call
  // that clears it. Only single-port memories built from macro tiles report.
  function automatic void watch(hf_array_e array, int unsigned bank, bit on);
    void'(find(array, bank));
    watch_on[array][bank] = on;
    if (!on) accesses.delete(memory_key(array, bank));
  endfunction

  function automatic void record_access(hf_array_e array, int unsigned bank, int unsigned row,
                                        bit write, longint unsigned at);
    access_t access;
    access.at = at;
    access.row = row;
    access.write = write;
    accesses[memory_key(array, bank)].push_back(access);
  endfunction

  // Accesses kept since the last call, oldest first, then forgotten
  function automatic void take_accesses(hf_array_e array, int unsigned bank,
                                        ref access_t result[$]);
    int unsigned key;
    key = memory_key(array, bank);
    result.delete();
    if (!accesses.exists(key)) return;
    result = accesses[key];
    accesses[key].delete();
  endfunction

  // ===========================================================================
  // Upsets
  // ===========================================================================

  function automatic void flip(hf_array_e array, int unsigned bank, int unsigned row,
                               int unsigned bit_index);
    word_t word;
    if (bit_index >= width(array, bank)) begin
      $fatal(1, "hf_mem_backdoor_pkg: bit %0d out of range for %s", bit_index, array.name());
    end
    word = peek(array, bank, row);
    word[bit_index] = ~word[bit_index];
    poke(array, bank, row, word);
  endfunction

  function automatic void flip2(hf_array_e array, int unsigned bank, int unsigned row,
                                int unsigned first, int unsigned second);
    if (first == second) begin
      $fatal(1, "hf_mem_backdoor_pkg: a double upset needs two different bits");
    end
    flip(array, bank, row, first);
    flip(array, bank, row, second);
  endfunction

  // Flips count different random bits of one word and returns their positions
  function automatic void flip_random(hf_array_e array, int unsigned bank, int unsigned row,
                                      int unsigned count, ref int unsigned bits[$]);
    int unsigned word_width;
    int unsigned candidate;
    word_width = width(array, bank);
    bits.delete();
    while (bits.size() < count && bits.size() < word_width) begin
      candidate = $urandom_range(word_width - 1);
      if (!(candidate inside {bits})) begin
        bits.push_back(candidate);
        flip(array, bank, row, candidate);
      end
    end
  endfunction

  // Random row whose stored word is fully known; returns 0 when none is found
  function automatic bit pick_known_row(hf_array_e array, int unsigned bank,
                                        output int unsigned row);
    int unsigned depth;
    int unsigned start;
    depth = rows(array, bank);
    for (int tries = 0; tries < 16; tries++) begin
      row = $urandom_range(depth - 1);
      if (is_known(array, bank, row)) begin
        return 1'b1;
      end
    end
    start = $urandom_range(depth - 1);
    for (int unsigned offset = 0; offset < depth; offset++) begin
      row = (start + offset) % depth;
      if (is_known(array, bank, row)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Upset in a random known word of a random bank of one array
  function automatic bit upset_random_in(hf_array_e array, int unsigned count,
                                         output int unsigned bank, output int unsigned row,
                                         ref int unsigned bits[$]);
    int unsigned banks [$];
    int unsigned start;
    for (int unsigned b = 0; b < 256; b++) begin
      if (exists(array, b)) begin
        banks.push_back(b);
      end
    end
    if (banks.size() == 0) begin
      return 1'b0;
    end
    start = $urandom_range(banks.size() - 1);
    for (int unsigned offset = 0; offset < banks.size(); offset++) begin
      bank = banks[(start+offset)%banks.size()];
      if (pick_known_row(array, bank, row)) begin
        flip_random(array, bank, row, count, bits);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
