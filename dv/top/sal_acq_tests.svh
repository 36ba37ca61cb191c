// ============================================================================
// sal_acq_tests.svh: acquisition, false-lock and mode-change tests
// ============================================================================

  function automatic bit acq_profile();
    return 1'b0;
  endfunction

  task automatic acq_test(output bit handled);
    handled = 1'b0;
  endtask
