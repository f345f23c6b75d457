// =============================================================================
// hf_ag_snapshot_formal_tb.sv : random writes for the snapshot harness
// =============================================================================

module hf_ag_snapshot_formal_tb;

  import hf_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned RESET_AT = 22000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   watch;
  logic [  TABLE_W-1:0]   watch_table;
  logic [          3:0]   watch_key;
  logic [          1:0]   bucket_pick;
  logic                   l0_we;
  logic [  TABLE_W-1:0]   l0_table;
  logic [    LANES-1:0]   l0_lanes;
  logic [LANES-1:0][4:0]  l0_data;
  logic                   root_we;
  logic [  TABLE_W-1:0]   root_table;
  logic [          3:0]   root_data;
  logic                   l1_we;
  logic                   l1_live;
  logic [          1:0]   l1_chunk;
  logic [    LANES-1:0]   l1_lanes;
  logic [LANES-1:0][4:0]  l1_data;
  logic                   hdr_we;
  logic                   hdr_live;
  logic [          1:0]   hdr_chunk;
  logic [          3:0]   hdr_data;
  logic                   nh_we;
  logic [          1:0]   nh_index;
  logic [          3:0]   nh_data;
  logic                   group_we;
  logic [          1:0]   group_index;
  logic [          1:0]   group_data;
  logic                   bucket_we;
  logic [          1:0]   bucket_index;
  logic [          1:0]   bucket_data;
  logic                   new_cmd;
  logic                   pop;
  logic                   free;
  logic [          1:0]   alloc_chunk;

  int unsigned lookups = 0;
  int unsigned unlinked = 0;
  int unsigned late_nh = 0;
  int unsigned dropped = 0;
  int unsigned phase = 0;

  always #5 clk = !clk;

  hf_ag_snapshot_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .watch_i       (watch),
      .watch_table_i (watch_table),
      .watch_key_i   (watch_key),
      .bucket_pick_i (bucket_pick),
      .l0_we_i       (l0_we),
      .l0_table_i    (l0_table),
      .l0_lanes_i    (l0_lanes),
      .l0_data_i     (l0_data),
      .root_we_i     (root_we),
      .root_table_i  (root_table),
      .root_data_i   (root_data),
      .l1_we_i       (l1_we),
      .l1_live_i     (l1_live),
      .l1_chunk_i    (l1_chunk),
      .l1_lanes_i    (l1_lanes),
      .l1_data_i     (l1_data),
      .hdr_we_i      (hdr_we),
      .hdr_live_i    (hdr_live),
      .hdr_chunk_i   (hdr_chunk),
      .hdr_data_i    (hdr_data),
      .nh_we_i       (nh_we),
      .nh_index_i    (nh_index),
      .nh_data_i     (nh_data),
      .group_we_i    (group_we),
      .group_index_i (group_index),
      .group_data_i  (group_data),
      .bucket_we_i   (bucket_we),
      .bucket_index_i(bucket_index),
      .bucket_data_i (bucket_data),
      .new_cmd_i     (new_cmd),
      .pop_i         (pop),
      .free_i        (free),
      .alloc_chunk_i (alloc_chunk)
  );

  // Pivots are written only to chunks the allocator handed out, so that
  // links happen often
  function automatic logic [4:0] entry(logic [1:0] chunk);
    logic [4:0] value;
    value = 5'($urandom);
    if (value[4]) begin
      value[2:1] = chunk;
    end
    return value;
  endfunction

  task automatic drive();
    logic [1:0] owned;
    owned = 2'($urandom);
    for (int c = 0; c < 4; c++) begin
      if (u_harness.state_q[c] == 2'd1) begin
        owned = 2'(c);
      end
    end

    watch        = ($urandom_range(3) == 0);
    watch_table  = 2'($urandom);
    watch_key    = 4'($urandom);
    bucket_pick  = 2'($urandom);
    new_cmd      = ($urandom_range(3) == 0);
    l0_we        = ($urandom_range(5) == 0);
    l0_table     = 2'($urandom);
    l0_lanes     = 4'($urandom);
    for (int lane = 0; lane < LANES; lane++) begin
      l0_data[lane] = entry(owned);
      l1_data[lane] = entry(2'($urandom));
    end
    root_we      = ($urandom_range(11) == 0);
    root_table   = 2'($urandom);
    root_data    = 4'($urandom);
    l1_we        = ($urandom_range(3) == 0);
    l1_live      = $urandom_range(1);
    l1_chunk     = 2'($urandom);
    l1_lanes     = 4'($urandom);
    hdr_we       = ($urandom_range(5) == 0);
    hdr_live     = $urandom_range(1);
    hdr_chunk    = 2'($urandom);
    hdr_data     = 4'($urandom);
    nh_we        = ($urandom_range(15) == 0);
    nh_index     = 2'($urandom);
    nh_data      = 4'($urandom);
    group_we     = ($urandom_range(31) == 0);
    group_index  = 2'($urandom);
    group_data   = 2'($urandom);
    bucket_we    = ($urandom_range(31) == 0);
    bucket_index = 2'($urandom);
    bucket_data  = 2'($urandom);
    pop          = ($urandom_range(7) == 0);
    free         = !pop && ($urandom_range(3) == 0);
    alloc_chunk  = 2'($urandom);

    // Level writes pause now and then, so that resolver writes pass rule 7
    if (phase[8]) begin
      {l0_we, root_we, l1_we, hdr_we} = '0;
      nh_we     = ($urandom_range(5) == 0);
      group_we  = ($urandom_range(7) == 0);
      bucket_we = ($urandom_range(7) == 0);
    end

    // Writes that break the discipline are dropped one array at a time
    #1;
    if (!u_harness.env_ok) begin
      {pop, free} = '0;
      #1;
    end
    if (!u_harness.env_ok) begin
      {group_we, bucket_we} = '0;
      #1;
    end
    if (!u_harness.env_ok) begin
      nh_we = 1'b0;
      #1;
    end
    if (!u_harness.env_ok) begin
      {l1_we, hdr_we} = '0;
      #1;
    end
    if (!u_harness.env_ok) begin
      root_we = 1'b0;
      #1;
    end
    if (!u_harness.env_ok) begin
      l0_we = 1'b0;
      #1;
    end
    if (!u_harness.env_ok) begin
      watch = 1'b0;
      #1;
    end
    dropped += int'(!u_harness.env_ok);
  endtask

  initial begin
    rst_n = 1'b0;
    drive();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (rst_n && u_harness.active_q && (u_harness.age_q == u_harness.LAST_AGE)) begin
        lookups += 1;
        unlinked += int'(u_harness.hi_q <= u_harness.READ_L1);
        late_nh += int'(u_harness.lo_q > u_harness.READ_L1);
      end
      #1;
      phase = cycle;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        #2 rst_n = 1'b1;
      end
      drive();
    end

    $display("snapshot harness: %0d lookups, %0d with an early change, %0d with a late read change",
             lookups, unlinked, late_nh);
    if (lookups == 0 || unlinked == 0 || late_nh == 0 || dropped != 0) begin
      $error("stimulus missed a case or broke the discipline");
    end
    $finish;
  end

endmodule
