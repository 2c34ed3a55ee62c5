// Coverage data writer, bound into the harness top in the coverage build only
module tmk_coverage_dump;
  import "DPI-C" context function void tmk_coverage_write();

  final tmk_coverage_write();
endmodule

bind tmk_tb tmk_coverage_dump u_coverage_dump ();
