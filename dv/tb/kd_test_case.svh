// =============================================================================
// kd_test_case.svh : one initial process per test case
// =============================================================================

  // Every task is inlined into the process that calls it, so a bench whose
  // cases all run from one process compiles them into one coroutine that gcc
  // handles slowly and with gigabytes of memory. Each case therefore gets an
  // initial process of its own, which starts when the bench's main process
  // raises test_go and does nothing unless the case is selected.
  bit test_go    = 1'b0;
  bit test_found = 1'b0;
  bit test_done  = 1'b0;

`define KD_TEST_CASE(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_found = 1'b1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end
