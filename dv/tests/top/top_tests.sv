// One top module per end-to-end test; LARGE selects the build.

module top_smoke #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_smoke test = new();
    tb.run_test(test);
  end
endmodule

module top_tiles #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_tiles test = new();
    tb.run_test(test);
  end
endmodule

module top_partition #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_partition test = new();
    tb.run_test(test);
  end
endmodule

module top_three_path #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_three_path test = new();
    tb.run_test(test);
  end
endmodule

module top_random #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_random test = new();
    tb.run_test(test);
  end
endmodule

module top_reset #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_reset test = new();
    tb.run_test(test);
  end
endmodule

module top_regs #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_regs test = new();
    tb.run_test(test);
  end
endmodule

module top_bus_error #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_tests_pkg::top_bus_error test = new();
    tb.run_test(test);
  end
endmodule
