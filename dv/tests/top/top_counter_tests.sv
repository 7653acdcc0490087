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
