// =============================================================================
// hf_lookup_src.svh : Packet pipeline source on the lookup port
// =============================================================================

typedef enum int {
  KEYS_UNIFORM,
  KEYS_MIXED,
  KEYS_HAMMER
} hf_key_mode_e;

typedef enum int {
  IDLE_MINIMUM,
  IDLE_RANDOM,
  IDLE_BURSTS
} hf_idle_mode_e;

typedef struct {
  bit [1:0] table_id;
  bit [63:0] prefix;
  int unsigned length;
} hf_hot_t;

class hf_lookup_src;

  virtual hf_dut_if vif;
  hf_ref_model model;

  bit enabled;
  hf_key_mode_e key_mode = KEYS_MIXED;
  hf_idle_mode_e idle_mode = IDLE_RANDOM;
  int unsigned idle_pct = 5;
  int unsigned burst_on = 300;
  int unsigned burst_off = 20;
  int unsigned uniform_pct = 30;

  // Tables that lookups use, and prefixes that keys are drawn under
  int unsigned tables[$];
  hf_hot_t hot[$];

  // Bank per level that the hammer keys select: level 16 uses key[116:114],
  // the deeper levels use bits [4:2] of their key byte.
  bit [2:0] hammer_bank[7];

  // Keeps the port idle until the lookup sampled at edge R+2, the first one
  // accepted. The reset tests clear it to present lookups through the release.
  bit hold_after_reset = 1;

  // Extra idle slot at this sampling edge, and the edge of the last idle slot
  longint unsigned idle_at;
  longint unsigned last_idle;

  // One lookup of this table and key at this sampling edge, in place of the
  // drawn one
  longint unsigned probe_at;
  bit [1:0] probe_table;
  bit [127:0] probe_key;

  bit [11:0] next_tag;
  int unsigned busy_run;
  int unsigned phase;
  int unsigned sent;

  function new(virtual hf_dut_if vif, hf_ref_model model);
    this.vif = vif;
    this.model = model;
    tables = '{0};
    for (int i = 0; i < 7; i++) hammer_bank[i] = 0;
  endfunction

  function void add_hot(int unsigned table_id, bit [63:0] prefix, int unsigned length);
    hf_hot_t h;
    h.table_id = table_id;
    h.prefix   = prefix & prefix_mask(length);
    h.length   = length;
    hot.push_back(h);
  endfunction

  function bit [127:0] random_key();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function bit [127:0] hammer(bit [127:0] key);
    key[116:114] = hammer_bank[0];
    for (int level = 1; level < 7; level++) begin
      int unsigned low = 104 - 8 * (level - 1);
      key[low+2+:3] = hammer_bank[level];
    end
    return key;
  endfunction

  function void next_lookup(output bit [1:0] table_id, output bit [127:0] key);
    int unsigned pick = $urandom_range(99);
    table_id = tables[$urandom_range(tables.size()-1)];
    key = random_key();
    if (key_mode != KEYS_UNIFORM && hot.size() != 0 && pick >= uniform_pct) begin
      hf_hot_t h = hot[$urandom_range(hot.size()-1)];
      table_id = h.table_id;
      key[127:64] = h.prefix | (key[127:64] & ~prefix_mask(h.length));
    end
    if (key_mode != KEYS_UNIFORM && model.width(table_id) == 32 && $urandom_range(3) == 0) begin
      // Host and network addresses: low byte of the IPv4 address zero or one
      key[103:96] = $urandom_range(1);
      if ($urandom_range(1)) key[95:0] = 0;
    end
    if (key_mode == KEYS_HAMMER) key = hammer(key);
  endfunction

  function bit idle_now();
    if (busy_run >= 127 || vif.cycle + 1 == idle_at) return 1;
    case (idle_mode)
      IDLE_MINIMUM: return 0;
      IDLE_RANDOM:  return $urandom_range(99) < idle_pct;
      default: begin
        phase = (phase + 1) % (burst_on + burst_off);
        return phase >= burst_on;
      end
    endcase
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!enabled || idle_now() || (hold_after_reset && (vif.rst_n !== 1'b1 || vif.up_edges < 1))) begin
        vif.lookup_valid <= 0;
        busy_run  = 0;
        last_idle = vif.cycle + 1;
      end else begin
        bit [  1:0] table_id;
        bit [127:0] key;
        next_lookup(table_id, key);
        if (vif.cycle + 1 == probe_at) begin
          table_id = probe_table;
          key = probe_key;
        end
        vif.lookup_valid <= 1;
        vif.lookup_table <= table_id;
        vif.lookup_key   <= key[127-:hf_pkg::KEY_W];
        vif.lookup_hash  <= 16'($urandom);
        vif.lookup_tag   <= next_tag;
        next_tag++;
        busy_run++;
        sent++;
      end
    end
  endtask

endclass
