// ============================================================================
// tb_qos_tests.svh : top-level tests of the regulator and the tiered targets
// ============================================================================

  task automatic run_qos_test(input string name, output bit found);
    found = 1'b0;
  endtask
