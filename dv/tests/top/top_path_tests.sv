// One top module per test of hsl_top_path_tests_pkg; LARGE selects the build.

module top_kpaths #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_kpaths test = new();
    tb.run_test(test);
  end
endmodule

module top_heap_overflow #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_heap_overflow test = new();
    tb.run_test(test);
  end
endmodule

module top_bubble_wide #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_bubble_wide test = new();
    tb.run_test(test);
  end
endmodule

module top_bubble_k #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_bubble_k test = new();
    tb.run_test(test);
  end
endmodule

module top_zero_allele #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_zero_allele test = new();
    tb.run_test(test);
  end
endmodule

module top_item_stretches #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_item_stretches test = new();
    tb.run_test(test);
  end
endmodule

module top_many_items #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_many_items test = new();
    tb.run_test(test);
  end
endmodule

module top_rmq_hidden #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_rmq_hidden test = new();
    tb.run_test(test);
  end
endmodule

module perf_lc #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::perf_lc test = new();
    tb.run_test(test);
  end
endmodule

module perf_rows #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::perf_rows test = new();
    tb.run_test(test);
  end
endmodule

module top_ir_overflow #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_path_tests_pkg::top_ir_overflow test = new();
    tb.run_test(test);
  end
endmodule
