// Writes the coverage counts of the simulation when the model finishes.
module snr_coverage_dump;
  import "DPI-C" context function void snr_coverage_write();

  final snr_coverage_write();
endmodule

bind `SNR_COVERAGE_BIND snr_coverage_dump u_coverage_dump ();
