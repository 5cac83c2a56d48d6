// Runs the reference model's self-test on committed and generated cases.
module bat_model_tb;
  import bat_tb_pkg::*;

  import "DPI-C" function int bm_dpi_dba_selftest();

  initial begin
    string data_dir = "";
    int failures;
    void'($value$plusargs("data_dir=%s", data_dir));
    failures = bm_dpi_selftest("dv/tests/cases", data_dir);
    failures += bm_dpi_dba_selftest();
    if (failures) $error("reference model self-test: %0d check(s) failed", failures);
    $finish;
  end

endmodule
