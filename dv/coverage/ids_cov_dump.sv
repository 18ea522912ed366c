// ============================================================================
// ids_cov_dump.sv : writes coverage counts when the model finishes
// ============================================================================

module ids_cov_dump;

  import "DPI-C" function void ids_cov_write();

  final ids_cov_write();

endmodule
