// =============================================================================
// hf_ag_sched_stimulus.svh : side requests and read data for scheduler benches
// =============================================================================

// Cleaning and scrub requests, held until granted
task automatic drive_clean_scrub();
  if (!clean.req || cleaned) begin
    clean.req  = u_harness.init_done && ($urandom_range(7) == 0);
    clean.bank = BANK_W'($urandom);
    clean.row  = ROW_W'($urandom_range(1));
  end
  if (!scrub.req || scrubbed) begin
    scrub.req  = u_harness.init_done && ($urandom_range(3) == 0);
    scrub.bank = BANK_W'($urandom);
    scrub.row  = ROW_W'($urandom_range(1));
  end
endtask

// Update read data with occasional single and double errors
task automatic drive_read_data();
  up_data   = WORD_DATA_W'({$urandom, $urandom, $urandom});
  up_single = ($urandom_range(15) == 0);
  up_double = !up_single && ($urandom_range(31) == 0);
endtask
