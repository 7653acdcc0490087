// Top modules of the counter tests; LARGE selects the build.

module top_cq_full #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_counter_pkg::top_cq_full test = new();
    tb.run_test(test);
  end
endmodule

// The stimulus of top_random_volume with counters 41, 43 and 44 held to their rules.
module counters_exact #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_error_tests_pkg::top_random_volume test = new();
    test.name = "counters_exact";
    hsl_top_counter_pkg::exact_stalls = 1;
    tb.run_test(test);
  end
endmodule
