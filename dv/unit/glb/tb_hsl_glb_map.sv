// Every valid split and a set of broken ones through hsl_glb_map.
`timescale 1ns / 1ps

// Bank order of the global buffer addressing rule: anchor, IR, sequence and
// topology, each with its two halves back to back.
class glb_map_model;
  int row_w;

  function new(int row_w);
    this.row_w = row_w;
  endfunction

  function int first_bank(int counts[4], int logical, bit half);
    int bank;
    bank = 0;
    for (int k = 0; k < logical; k++) bank += 2 * counts[k];
    return bank + (half ? counts[logical] : 0);
  endfunction

  function bit broken(int counts[4]);
    return counts[0] == 0 || counts[1] == 0 || counts[2] == 0 || counts[3] == 0 ||
        counts[0] + counts[1] + counts[2] + counts[3] != 16;
  endfunction
endclass

module tb_hsl_glb_map #(
    parameter int GLB_ROW_W = 10
);
  logic [7:0] banks[4];
  logic half;
  logic [15:0] base[4];
  logic [15:0] words[4];
  logic split_error;
  int errors = 0;
  int checked = 0;

  hsl_glb_map #(
      .GLB_ROW_W(GLB_ROW_W)
  ) dut (
      .anchor_banks(banks[0]),
      .ir_banks    (banks[1]),
      .seq_banks   (banks[2]),
      .topo_banks  (banks[3]),
      .half        (half),
      .anchor_base (base[0]),
      .anchor_words(words[0]),
      .ir_base     (base[1]),
      .ir_words    (words[1]),
      .seq_base    (base[2]),
      .seq_words   (words[2]),
      .topo_base   (base[3]),
      .topo_words  (words[3]),
      .split_error (split_error)
  );

  glb_map_model model;

  task automatic check(int counts[4], bit h);
    bit expect_broken;
    for (int k = 0; k < 4; k++) banks[k] = 8'(counts[k]);
    half = h;
    #1;
    expect_broken = model.broken(counts);
    if (split_error !== expect_broken) begin
      $display("FAIL: split %0d %0d %0d %0d flagged %b", counts[0], counts[1], counts[2],
               counts[3], split_error);
      errors++;
    end
    if (!expect_broken) begin
      for (int k = 0; k < 4; k++) begin
        if (base[k] !== 16'(model.first_bank(
                counts, k, h
            ) << GLB_ROW_W) || words[k] !== 16'(counts[k] << GLB_ROW_W)) begin
          $display("FAIL: split %0d %0d %0d %0d half %0d bank %0d gave base %h words %h",
                   counts[0], counts[1], counts[2], counts[3], h, k, base[k], words[k]);
          errors++;
        end
      end
    end
    checked++;
  endtask

  initial begin
    int counts[4];
    model = new(GLB_ROW_W);

    // VALID SPLITS
    for (int a = 1; a <= 13; a++) begin
      for (int i = 1; a + i <= 14; i++) begin
        for (int s = 1; a + i + s <= 15; s++) begin
          counts = '{a, i, s, 16 - a - i - s};
          check(counts, 1'b0);
          check(counts, 1'b1);
        end
      end
    end

    // BROKEN SPLITS
    counts = '{0, 5, 5, 6};
    check(counts, 1'b0);
    counts = '{4, 4, 4, 5};
    check(counts, 1'b1);
    counts = '{4, 4, 4, 3};
    check(counts, 1'b0);
    counts = '{255, 1, 1, 1};
    check(counts, 1'b0);
    counts = '{5, 5, 6, 0};
    check(counts, 1'b1);
    repeat (200) begin
      for (int k = 0; k < 4; k++) counts[k] = $urandom_range(255);
      check(counts, 1'($urandom));
    end

    if (checked < 900) begin
      $display("FAIL: only %0d splits checked", checked);
      errors++;
    end
    if (errors == 0) $display("PASS: tb_hsl_glb_map GLB_ROW_W=%0d, %0d splits", GLB_ROW_W, checked);
    else $error("FAIL: tb_hsl_glb_map with %0d errors", errors);
    $finish;
  end
endmodule
