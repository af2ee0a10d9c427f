// ============================================================================
// skw_capture_tb_pkg.sv : lane fault kinds of the capture testbench
// ============================================================================
package skw_capture_tb_pkg;

  typedef enum int {
    FAULT_LOSE,
    FAULT_LATE,
    FAULT_FLIP,
    FAULT_SLIP,
    FAULT_SPONTANEOUS,
    FAULT_STUCK,
    FAULT_SPURIOUS
  } fault_e;

endpackage
