// ============================================================================
// sal_scenario_tests.svh: constrained-random and stress scenario tests
// ============================================================================

  function automatic bit scenario_profile();
    return 1'b0;
  endfunction

  task automatic scenario_test(output bit handled);
    handled = 1'b0;
  endtask
