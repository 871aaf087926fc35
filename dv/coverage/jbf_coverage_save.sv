// Coverage dump at the end of a run

module jbf_coverage_save;

  import "DPI-C" function void jbf_coverage_write();

  // Write the counts when the testbench calls final, whatever test ran
  final jbf_coverage_write();

endmodule
