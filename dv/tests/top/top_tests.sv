// One top for every end-to-end test, which +TEST=NAME picks.
module top_tests #(
    parameter int LARGE = 1
);
  tb_top #(.LARGE(LARGE)) tb ();

  initial begin
    string name;
    hsl_tb_pkg::hsl_tb_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "";

    // TEST SELECTION
    case (name)
      "top_smoke": begin
        automatic hsl_top_tests_pkg::top_smoke selected = new();
        test = selected;
      end
      "top_tiles": begin
        automatic hsl_top_tests_pkg::top_tiles selected = new();
        test = selected;
      end
      "top_partition": begin
        automatic hsl_top_tests_pkg::top_partition selected = new();
        test = selected;
      end
      "top_three_path": begin
        automatic hsl_top_tests_pkg::top_three_path selected = new();
        test = selected;
      end
      "top_random": begin
        automatic hsl_top_tests_pkg::top_random selected = new();
        test = selected;
      end
      "top_reset": begin
        automatic hsl_top_tests_pkg::top_reset selected = new();
        test = selected;
      end
      "top_bus_error": begin
        automatic hsl_top_tests_pkg::top_bus_error selected = new();
        test = selected;
      end
      "top_regs": begin
        automatic hsl_top_tests_pkg::top_regs selected = new();
        test = selected;
      end
      "top_kpaths": begin
        automatic hsl_top_path_tests_pkg::top_kpaths selected = new();
        test = selected;
      end
      "top_heap_overflow": begin
        automatic hsl_top_path_tests_pkg::top_heap_overflow selected = new();
        test = selected;
      end
      "top_bubble_wide": begin
        automatic hsl_top_path_tests_pkg::top_bubble_wide selected = new();
        test = selected;
      end
      "top_bubble_k": begin
        automatic hsl_top_path_tests_pkg::top_bubble_k selected = new();
        test = selected;
      end
      "top_zero_allele": begin
        automatic hsl_top_path_tests_pkg::top_zero_allele selected = new();
        test = selected;
      end
      "top_ir_overflow": begin
        automatic hsl_top_path_tests_pkg::top_ir_overflow selected = new();
        test = selected;
      end
      "top_item_stretches": begin
        automatic hsl_top_path_tests_pkg::top_item_stretches selected = new();
        test = selected;
      end
      "top_align_stack": begin
        automatic hsl_top_path_tests_pkg::top_align_stack selected = new();
        test = selected;
      end
      "top_gap_classes": begin
        automatic hsl_top_path_tests_pkg::top_gap_classes selected = new();
        test = selected;
      end
      "top_long_bridge": begin
        automatic hsl_top_path_tests_pkg::top_long_bridge selected = new();
        test = selected;
      end
      "top_many_items": begin
        automatic hsl_top_path_tests_pkg::top_many_items selected = new();
        test = selected;
      end
      "top_rmq_hidden": begin
        automatic hsl_top_path_tests_pkg::top_rmq_hidden selected = new();
        test = selected;
      end
      "perf_lc": begin
        automatic hsl_top_path_tests_pkg::perf_lc selected = new();
        test = selected;
      end
      "perf_lc_repeat": begin
        automatic hsl_top_path_tests_pkg::perf_lc selected = new(1);
        test = selected;
      end
      "perf_rows": begin
        int read_length;
        int tiles;
        hsl_top_path_tests_pkg::perf_rows selected;
        if (!$value$plusargs("READ_LENGTH=%d", read_length)) read_length = 4000;
        if (!$value$plusargs("TILES=%d", tiles)) tiles = 2;
        selected = new(0, read_length, tiles);
        test = selected;
      end
      "perf_rows_short": begin
        automatic hsl_top_path_tests_pkg::perf_rows selected = new(1);
        test = selected;
      end
      "perf_rows_sweep": begin
        automatic hsl_top_path_tests_pkg::perf_rows selected = new(
            hsl_top_path_tests_pkg::perf_rows::KIND_SWEEP, 0, 1
        );
        test = selected;
      end
      "top_long_items": begin
        automatic hsl_top_item_tests_pkg::top_long_items selected = new();
        test = selected;
      end
      "top_mode_mix": begin
        automatic hsl_top_item_tests_pkg::top_mode_mix selected = new();
        test = selected;
      end
      "top_chain_overflow": begin
        automatic hsl_top_item_tests_pkg::top_chain_overflow selected = new();
        test = selected;
      end
      "top_record_area": begin
        automatic hsl_top_item_tests_pkg::top_record_area selected = new();
        test = selected;
      end
      "top_overflow_after_bubbles": begin
        automatic hsl_top_buffer_tests_pkg::top_overflow_after_bubbles selected = new();
        test = selected;
      end
      "top_ir_one_bank": begin
        automatic hsl_top_buffer_tests_pkg::top_ir_one_bank selected = new();
        test = selected;
      end
      "top_early_end": begin
        automatic hsl_top_review_tests_pkg::top_early_end selected = new();
        test = selected;
      end
      "top_prefetch_late": begin
        automatic hsl_top_review_tests_pkg::top_prefetch_late selected = new();
        test = selected;
      end
      "top_path_words": begin
        automatic hsl_top_review_tests_pkg::top_path_words selected = new();
        test = selected;
      end
      "top_shared_pred": begin
        automatic hsl_top_review_tests_pkg::top_shared_pred selected = new();
        test = selected;
      end
      "top_record_errors": begin
        automatic hsl_top_error_tests_pkg::top_record_errors selected = new();
        test = selected;
      end
      "top_truncated": begin
        automatic hsl_top_error_tests_pkg::top_truncated selected = new();
        test = selected;
      end
      "top_refused_between": begin
        automatic hsl_top_error_tests_pkg::top_refused_between selected = new();
        test = selected;
      end
      "top_capacity": begin
        automatic hsl_top_error_tests_pkg::top_capacity selected = new();
        test = selected;
      end
      "top_first_error": begin
        automatic hsl_top_error_tests_pkg::top_first_error selected = new();
        test = selected;
      end
      "top_tile_checks": begin
        automatic hsl_top_error_tests_pkg::top_tile_checks selected = new();
        test = selected;
      end
      "top_split_change": begin
        automatic hsl_top_error_tests_pkg::top_split_change selected = new();
        test = selected;
      end
      "top_same_address": begin
        automatic hsl_top_error_tests_pkg::top_same_address selected = new();
        test = selected;
      end
      "top_bins_same_ids": begin
        automatic hsl_top_error_tests_pkg::top_bins_same_ids selected = new();
        test = selected;
      end
      "top_three_jobs": begin
        automatic hsl_top_error_tests_pkg::top_three_jobs selected = new();
        test = selected;
      end
      "top_prefetch": begin
        automatic hsl_top_error_tests_pkg::top_prefetch selected = new();
        test = selected;
      end
      "top_abort": begin
        automatic hsl_top_error_tests_pkg::top_abort selected = new();
        test = selected;
      end
      "top_abort_late": begin
        automatic hsl_top_error_tests_pkg::top_abort_late selected = new();
        test = selected;
      end
      "top_abort_reads": begin
        automatic hsl_top_error_tests_pkg::top_abort_reads selected = new();
        test = selected;
      end
      "top_abort_random": begin
        automatic hsl_top_error_tests_pkg::top_abort_random selected = new();
        test = selected;
      end
      "top_fatal": begin
        automatic hsl_top_error_tests_pkg::top_fatal selected = new();
        test = selected;
      end
      "top_fatal_halt": begin
        automatic hsl_top_error_tests_pkg::top_fatal_halt selected = new();
        test = selected;
      end
      "top_bin_format": begin
        automatic hsl_top_error_tests_pkg::top_bin_format selected = new();
        test = selected;
      end
      "top_desc_checks": begin
        automatic hsl_top_error_tests_pkg::top_desc_checks selected = new();
        test = selected;
      end
      "top_spad_overflow": begin
        automatic hsl_top_error_tests_pkg::top_spad_overflow selected = new();
        test = selected;
      end
      "top_reset_phases": begin
        automatic hsl_top_error_tests_pkg::top_reset_phases selected = new();
        test = selected;
      end
      "perf_traffic": begin
        int beta;
        int read_length;
        int drawn_knobs;
        hsl_top_error_tests_pkg::perf_traffic selected;
        if (!$value$plusargs("BETA=%d", beta)) beta = 10;
        if (!$value$plusargs("READ_LENGTH=%d", read_length)) read_length = 10_000;
        if (!$value$plusargs("DRAWN_KNOBS=%d", drawn_knobs)) drawn_knobs = 0;
        selected = new(beta, read_length, drawn_knobs != 0);
        test = selected;
      end
      "perf_mode": begin
        automatic hsl_top_error_tests_pkg::perf_mode selected = new();
        test = selected;
      end
      "top_random_volume": begin
        automatic hsl_top_error_tests_pkg::top_random_volume selected = new();
        test = selected;
      end
      "top_bad_anchors": begin
        automatic hsl_top_error_tests_pkg::top_bad_anchors selected = new();
        test = selected;
      end
      "top_random_errors": begin
        automatic hsl_top_error_tests_pkg::top_random_errors selected = new();
        test = selected;
      end
      "top_cq_full": begin
        automatic hsl_top_counter_pkg::top_cq_full selected = new();
        test = selected;
      end
      default: begin
        $display("FAIL no test named '%s' (+TEST=NAME)", name);
        $finish;
      end
    endcase
    tb.run_test(test);
  end

endmodule
