// ============================================================================
// tb_tier_tests.svh : top-level tests of tiered mode
// ============================================================================

  task automatic run_tier_test(input string name, output bit found);
    found = 1'b0;
  endtask
