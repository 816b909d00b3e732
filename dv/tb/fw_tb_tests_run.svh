// ============================================================================
// fw_tb_tests_run.svh : run state, swap and command timing tests
// ============================================================================

`ifdef FW_TB_GROUP_RUN

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test_run(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

`endif
