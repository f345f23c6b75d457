// =============================================================================
// hf_scoreboard.svh : Lookup monitor and flight-window result checker
// =============================================================================

class hf_scoreboard;

  typedef struct {
    longint unsigned from_early;
    longint unsigned from_late;
    bit [31:0]       value;
  } cfg_event_t;

  virtual hf_dut_if vif;
  hf_ref_model model;
  hf_coverage cov;

  tb_lookup_t pending[$];
  cfg_event_t cfg_hist[$];
  longint unsigned init_done_time = '1;
  bit init_seen;

  // Uncorrectable level-16 words: {table, word} and the cycle of the upset
  longint unsigned poison_time[bit [15:0]];

  // Candidate version bounds, advanced as lookups age
  int unsigned low_version;
  int unsigned high_version;

  int unsigned errors;
  int unsigned checked;
  int unsigned lookups_seen;
  int unsigned hits;
  int unsigned misses;
  int unsigned multi_version;
  int unsigned length_hits[65];
  int unsigned action_count[4];
  longint unsigned min_latency = '1;
  longint unsigned max_latency = 0;
  bit [1:0] first_table;

  function new(virtual hf_dut_if vif, hf_ref_model model);
    this.vif   = vif;
    this.model = model;
    reset();
  endfunction

  function void reset();
    cfg_event_t first;
    pending.delete();
    cfg_hist.delete();
    first.from_early = 0;
    first.from_late = 0;
    first.value = 0;
    cfg_hist.push_back(first);
    init_done_time = '1;
    init_seen = 0;
    poison_time.delete();
    low_version  = 0;
    high_version = 0;
  endfunction

  function void report(string text);
    errors++;
    if (errors <= 30) $error("scoreboard: %s", text);
  endfunction

  // A TABLE_CFG write between the first handshake and the response edge
  function void cfg_write(longint unsigned early, longint unsigned late, bit [31:0] value);
    cfg_event_t e;
    e.from_early = early;
    e.from_late = late;
    e.value = value;
    cfg_hist.push_back(e);
  endfunction

  function void set_init_done(longint unsigned t);
    if (!init_seen) begin
      init_seen = 1;
      init_done_time = t;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        pending.delete();
        continue;
      end
      if (vif.result_valid === 1'b1) begin
        tb_result_t r;
        r.cycle = vif.cycle;
        r.tag = vif.result_tag;
        r.outcome.action = vif.result_action;
        r.outcome.adj = vif.result_adj;
        r.outcome.length = vif.result_length;
        check_result(r);
      end
      if (vif.lookup_valid === 1'b1 && vif.up_edges >= 2) begin
        tb_lookup_t l;
        l.cycle = vif.cycle;
        l.table_id = vif.lookup_table;
        l.key = 128'(vif.lookup_key) << (128 - hf_pkg::KEY_W);
        l.hash = vif.lookup_hash;
        l.tag = vif.lookup_tag;
        pending.push_back(l);
        lookups_seen++;
      end
    end
  endtask

  function void check_result(tb_result_t r);
    tb_lookup_t l;
    longint unsigned latency;
    if (pending.size() == 0) begin
      report($sformatf("result tag %h at cycle %0d with no lookup in flight", r.tag, r.cycle));
      return;
    end
    l = pending.pop_front();
    latency = r.cycle - l.cycle;
    if (latency < min_latency) min_latency = latency;
    if (latency > max_latency) max_latency = latency;
    if (latency != hf_pkg::LOOKUP_LATENCY || r.tag != l.tag) begin
      report($sformatf(
             "result tag %h after %0d cycles, expected tag %h after 32", r.tag, latency, l.tag));
    end
    check_outcome(l, r.outcome);
  endfunction

  function bit ipv6_table(bit [1:0] table_id);
    return (model.table_cfg & hf_dpi_cfg_ipv6(table_id)) != 0;
  endfunction

  function bit same(tb_outcome_t a, tb_outcome_t b);
    return a.action == b.action && a.adj == b.adj && a.length == b.length;
  endfunction

  function string outcome_text(tb_outcome_t o);
    return $sformatf("%s/%0d/%0d", hf_regs::action_name(o.action), o.adj, o.length);
  endfunction

  function void check_outcome(tb_lookup_t l, tb_outcome_t got);
    tb_outcome_t expect_q[$];
    tb_outcome_t drop;
    bit [31:0] cfgs[$];
    bit [15:0] word = {l.table_id, l.key[127:114]};
    bit match = 0;
    int unsigned n = model.cmds.size();

    // Versions that existed inside the flight window
    while (low_version < n && model.cmds[low_version].done &&
           model.cmds[low_version].cpl_time <= l.cycle)
    low_version++;
    while (high_version < n && model.cmds[high_version].accept_time >= 0 &&
           model.cmds[high_version].accept_time <= l.cycle + hf_pkg::LOOKUP_LATENCY)
    high_version++;

    foreach (cfg_hist[i]) begin
      push_cfg(cfgs, i, l.cycle);
    end

    drop.action = hf_regs::ACT_DROP;
    drop.adj = 0;
    drop.length = 0;
    if (!init_seen || l.cycle <= init_done_time) expect_q.push_back(drop);

    if (poison_time.exists(word) && l.cycle + hf_pkg::LOOKUP_LATENCY >= poison_time[word]) begin
      tb_outcome_t err;
      err.action = hf_regs::ACT_ERR;
      err.adj = 0;
      err.length = 0;
      expect_q.push_back(err);
      if (l.cycle > poison_time[word]) begin
        if (same(got, err)) begin
          match = 1;
          if (cov != null) cov.result(got.action, ipv6_table(l.table_id), got.length, 0);
        end else
          report($sformatf(
                 "t%0d key %h tag %h got %s, expected ERR on an uncorrectable word",
                 l.table_id,
                 l.key,
                 l.tag,
                 outcome_text(
                     got
                 )
                 ));
        checked++;
        action_count[got.action]++;
        return;
      end
    end

    foreach (cfgs[c]) begin
      add_outcome(expect_q, model.eval(l.table_id, l.key, l.hash, low_version, cfgs[c]));
      for (int v = low_version + 1; v <= high_version; v++) begin
        if (model.may_affect(model.cmds[v-1], l.table_id, l.key))
          add_outcome(expect_q, model.eval(l.table_id, l.key, l.hash, v, cfgs[c]));
      end
    end

    foreach (expect_q[i]) if (same(expect_q[i], got)) match = 1;
    if (expect_q.size() > 1) multi_version++;
    if (match && cov != null) begin
      cov.result(got.action, ipv6_table(l.table_id), got.length, expect_q.size() > 1);
    end
    checked++;
    action_count[got.action]++;
    if (got.length <= 64) length_hits[got.length]++;
    if (got.length != 0) hits++;
    else misses++;
    if (!match) begin
      string text = "";
      foreach (expect_q[i]) text = {text, " ", outcome_text(expect_q[i])};
      report($sformatf(
             "t%0d key %h hash %h tag %h at %0d got %s, expected one of%s (versions %0d..%0d, %s)",
             l.table_id,
             l.key,
             l.hash,
             l.tag,
             l.cycle,
             outcome_text(
                 got
             ),
             text,
             low_version,
             high_version,
             model.explain(
                 l.table_id, l.key, high_version, cfgs[0]
             )
             ));
      if (errors <= 3 || (errors <= 60 && l.table_id != first_table)) begin
        history(l);
        if (errors > 3) first_table = l.table_id;
      end
      if (errors == 1) first_table = l.table_id;
    end
  endfunction

  // Commands that touched the key, for the first failures
  function void history(tb_lookup_t l);
    foreach (model.cmds[i]) begin
      hf_cmd c = model.cmds[i];
      if (!c.route_cmd || c.table_id != l.table_id) continue;
      if (((l.key[127:64] ^ c.prefix) & prefix_mask(c.length)) != 0) continue;
      $display("  %s -> %s, got %s at %0d (accepted %0d)", c.describe(), hf_regs::status_name(
               c.exp_status), c.done ? hf_regs::status_name(hf_dpi_cpl_status(c.cpl_lo)) : "-",
               c.cpl_time, c.accept_time);
    end
  endfunction

  function void push_cfg(ref bit [31:0] cfgs[$], input int i, input longint unsigned t);
    bit later_started = 0;
    if (cfg_hist[i].from_early > t) return;
    if (i + 1 < cfg_hist.size() && cfg_hist[i+1].from_late < t) later_started = 1;
    if (later_started) return;
    foreach (cfgs[k]) if (cfgs[k] == cfg_hist[i].value) return;
    cfgs.push_back(cfg_hist[i].value);
  endfunction

  function void add_outcome(ref tb_outcome_t list[$], input tb_outcome_t o);
    foreach (list[i]) if (same(list[i], o)) return;
    list.push_back(o);
  endfunction

endclass
