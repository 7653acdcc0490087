// One top module per test of hsl_top_item_tests_pkg; LARGE selects the build.

`define HSL_TOP_ITEM_TEST(NAME) \
module NAME #( \
    parameter int LARGE = 1 \
); \
  tb_top #(.LARGE(LARGE)) tb (); \
  initial begin \
    automatic hsl_top_item_tests_pkg::NAME test = new(); \
    tb.run_test(test); \
  end \
endmodule

`HSL_TOP_ITEM_TEST(top_long_items)
`HSL_TOP_ITEM_TEST(top_mode_mix)
`HSL_TOP_ITEM_TEST(top_chain_overflow)
`HSL_TOP_ITEM_TEST(top_record_area)
