// One top module per error, abort, reset and measurement test; LARGE selects the build.

`define HSL_TOP_ERROR_TEST(NAME) \
module NAME #( \
    parameter int LARGE = 1 \
); \
  tb_top #(.LARGE(LARGE)) tb (); \
  initial begin \
    automatic hsl_top_error_tests_pkg::NAME test = new(); \
    tb.run_test(test); \
  end \
endmodule

`HSL_TOP_ERROR_TEST(top_record_errors)
`HSL_TOP_ERROR_TEST(top_truncated)
`HSL_TOP_ERROR_TEST(top_capacity)
`HSL_TOP_ERROR_TEST(top_split_change)
`HSL_TOP_ERROR_TEST(top_same_address)
`HSL_TOP_ERROR_TEST(top_bins_same_ids)
`HSL_TOP_ERROR_TEST(top_three_jobs)
`HSL_TOP_ERROR_TEST(top_prefetch)
`HSL_TOP_ERROR_TEST(top_abort)
`HSL_TOP_ERROR_TEST(top_abort_late)
`HSL_TOP_ERROR_TEST(top_fatal)
`HSL_TOP_ERROR_TEST(top_bin_format)
`HSL_TOP_ERROR_TEST(top_desc_checks)
`HSL_TOP_ERROR_TEST(top_spad_overflow)
`HSL_TOP_ERROR_TEST(top_reset_phases)

// The traffic test takes its batch size, read length and knob choice from the test list.
module perf_traffic #(
    parameter int LARGE = 1,
    parameter int BETA = 10,
    parameter int READ_LENGTH = 10_000,
    parameter int DRAWN_KNOBS = 0
);
  tb_top #(.LARGE(LARGE)) tb ();
  initial begin
    automatic hsl_top_error_tests_pkg::perf_traffic test = new(BETA, READ_LENGTH, DRAWN_KNOBS != 0);
    tb.run_test(test);
  end
endmodule

`HSL_TOP_ERROR_TEST(top_random_volume)
`HSL_TOP_ERROR_TEST(perf_mode)
`HSL_TOP_ERROR_TEST(top_first_error)
`HSL_TOP_ERROR_TEST(top_tile_checks)
`HSL_TOP_ERROR_TEST(top_bad_anchors)
`HSL_TOP_ERROR_TEST(top_random_errors)
