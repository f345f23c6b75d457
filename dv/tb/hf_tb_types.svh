// =============================================================================
// hf_tb_types.svh : Testbench transactions
// =============================================================================

typedef struct {
  longint unsigned cycle;
  bit [1:0]        table_id;
  bit [127:0]      key;
  bit [15:0]       hash;
  bit [11:0]       tag;
} tb_lookup_t;

typedef struct {
  bit [1:0]  action;
  bit [17:0] adj;
  bit [7:0]  length;
} tb_outcome_t;

typedef struct {
  longint unsigned cycle;
  bit [11:0]       tag;
  tb_outcome_t     outcome;
} tb_result_t;

function automatic bit [63:0] prefix_mask(int unsigned length);
  if (length == 0) return 64'd0;
  return ~64'd0 << (64 - length);
endfunction

function automatic bit [63:0] v4(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
  return {a[7:0], b[7:0], c[7:0], d[7:0], 32'd0};
endfunction

function automatic string prefix_text(bit [63:0] prefix, int unsigned length, bit ipv6);
  if (!ipv6) begin
    return $sformatf("%0d.%0d.%0d.%0d/%0d", prefix[63:56], prefix[55:48], prefix[47:40],
                     prefix[39:32], length);
  end
  return $sformatf(
      "%h:%h:%h:%h::/%0d", prefix[63:48], prefix[47:32], prefix[31:16], prefix[15:0], length
  );
endfunction

// =============================================================================
// Command
// =============================================================================

class hf_cmd;

  // Fields as sent
  bit          [ 7:0] opcode;
  bit          [ 1:0] table_id;
  bit          [15:0] tag;
  bit          [ 6:0] length;
  bit          [ 5:0] array;
  bit          [63:0] prefix;
  bit          [14:0] nh;
  bit                 repl_valid;
  bit          [ 6:0] repl_length;
  bit          [23:0] index;
  bit          [31:0] data;

  // Prediction from the reference model
  int unsigned        seq;
  int unsigned        exp_status;
  bit          [31:0] exp_data;
  bit          [31:0] data_mask       = '1;
  bit                 changes;
  bit                 same_nh;
  bit                 route_cmd;
  bit                 ecc_any_status;
  int                 chunk_delta[7];

  // Observed
  longint             accept_time     = -1;
  longint             cpl_time        = -1;
  bit                 done;
  bit          [31:0] cpl_lo;
  bit          [31:0] cpl_hi;

  function void beats(output bit [63:0] beat[4]);
    beat[0] = hf_dpi_cmd_b0(opcode, table_id, tag, length, array);
    beat[1] = prefix;
    beat[2] = hf_dpi_cmd_b2(nh, repl_valid, repl_length);
    beat[3] = hf_dpi_cmd_b3(index, data);
  endfunction

  function string describe();
    if (route_cmd) begin
      return $sformatf(
          "#%0d op%0h t%0d %h/%0d nh=%0d repl=%0d/%0d tag=%h",
          seq,
          opcode,
          table_id,
          prefix,
          length,
          nh,
          repl_valid,
          repl_length,
          tag
      );
    end
    return $sformatf(
        "#%0d op%0h t%0d arr=%h index=%h data=%h tag=%h",
        seq,
        opcode,
        table_id,
        array,
        index,
        data,
        tag
    );
  endfunction

endclass

// =============================================================================
// Telemetry
// =============================================================================

// One table window; chunks is indexed by level, 1 (level 24) to 6 (level 64)
typedef struct {
  bit [31:0] routes;
  bit [31:0] adds;
  bit [31:0] deletes;
  bit [31:0] modifies;
  bit [31:0] failed;
  bit [31:0] entry_writes;
  bit [31:0] header_writes;
  bit [31:0] latency_max;
  bit [31:0] churn_last;
  bit [31:0] churn_max;
  bit [31:0] chunks[7];
} hf_tel_table_t;

typedef struct {
  bit [31:0] free;
  bit [31:0] awaiting;
  bit [31:0] retired;
  bit [31:0] low_water;
} hf_tel_level_t;

// Every register of the page after one snapshot. Reads that did not answer
// OKAY are counted, and the first such address is kept.
typedef struct {
  hf_tel_table_t   tables[4];
  bit [31:0]       cmd_done;
  bit [31:0]       cmd_failed;
  bit [31:0]       nh_writes;
  bit [31:0]       group_writes;
  bit [31:0]       bucket_writes;
  hf_tel_level_t   levels[7];
  bit [1:0]        snapshot_resp;
  longint unsigned snapshot_cycle;
  int unsigned     bad_reads;
  bit [11:0]       first_bad_addr;
  bit              reset_seen;
} hf_tel_page_t;

// Event counts that COUNTER_CLEAR clears, as the model predicts them
typedef struct {
  bit [31:0] adds[4];
  bit [31:0] deletes[4];
  bit [31:0] modifies[4];
  bit [31:0] failed[4];
  bit [31:0] cmd_done;
  bit [31:0] cmd_failed;
  bit [31:0] nh_writes;
  bit [31:0] group_writes;
  bit [31:0] bucket_writes;
} hf_tel_counts_t;
