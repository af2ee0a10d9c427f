// ============================================================================
// skw_tb_report_pkg.sv : failure queue shared by checkers and testbench
// ============================================================================

package skw_tb_report_pkg;

  int unsigned clock_now;
  int unsigned failure_clock[$];
  string failure_text[$];

  function automatic void report_failure(input string text);
    failure_clock.push_back(clock_now);
    failure_text.push_back(text);
  endfunction

endpackage
