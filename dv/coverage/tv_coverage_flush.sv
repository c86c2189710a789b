// Writes the coverage database when the simulation ends or aborts
module tv_coverage_flush;

  import "DPI-C" context function void tv_coverage_arm();
  import "DPI-C" context function void tv_coverage_write();

  initial tv_coverage_arm();

  final tv_coverage_write();

endmodule
