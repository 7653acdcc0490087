// Shared pieces of the reference model self-tests.
package hsl_model_test_pkg;
  import hsl_model_pkg::*;

  // ========================================================================
  // RESULT BOOK
  // ========================================================================

  class hsl_check;
    string name;
    int passed;
    int failed;

    function new(string name);
      this.name = name;
    endfunction

    function void check(bit condition, string message);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $error("%s: %s", name, message);
      end
    endfunction

    function void equal(longint actual, longint expected, string message);
      check(actual == expected, $sformatf("%s: got %0d, expected %0d", message, actual, expected));
    endfunction

    function void finish();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed == 0 && passed > 0) $display("PASS %s", name);
      else $display("FAIL %s", name);
      $finish;
    endfunction
  endclass

  // ========================================================================
  // RANDOM SOURCE
  // ========================================================================

  // Linear congruential source, so the same seed gives the same cases in both simulators.
  class hsl_random;
    int unsigned state;

    function new(int unsigned seed);
      state = seed * 32'd2654435761 + 32'd1;
    endfunction

    function int below(int limit);
      state = state * 1103515245 + 12345;
      return int'((state >> 8) % limit);
    endfunction

    function byte unsigned base();
      return byte'(below(4));
    endfunction

    function void bases(int length, ref byte unsigned out[$]);
      out.delete();
      repeat (length) out.push_back(base());
    endfunction
  endclass

  // Random DAG with topological IDs, no repeated edge, and an edge from every vertex forward.
  function automatic hsl_bin_graph random_dag(hsl_random random, int vertex_count, int max_length,
                                              int edge_percent);
    hsl_bin_graph graph = new();
    for (int v = 0; v < vertex_count; v++) begin
      byte unsigned bases[$];
      random.bases(1 + random.below(max_length), bases);
      void'(graph.add_vertex(bases));
    end
    for (int v = 0; v + 1 < vertex_count; v++) begin
      int targets[$];
      targets.push_back(v + 1 + random.below(2 < vertex_count - v - 1 ? 2 : vertex_count - v - 1));
      for (int w = v + 1; w < vertex_count; w++)
        if (w != targets[0] && random.below(100) < edge_percent) targets.push_back(w);
      // shuffle so adjacency order is not sorted
      for (int n = targets.size() - 1; n > 0; n--) begin
        int m = random.below(n + 1);
        int keep = targets[n];
        targets[n] = targets[m];
        targets[m] = keep;
      end
      foreach (targets[n]) graph.add_edge(v, targets[n]);
    end
    return graph;
  endfunction

  // ========================================================================
  // BRUTE-FORCE ALIGNER
  // ========================================================================

  // Minimum penalty over every alignment of two short strings, gaps costed per maximal run.
  class hsl_brute_aligner;
    hsl_job_params params;
    byte unsigned query[$];
    byte unsigned path[$];
    longint best;

    function new(hsl_job_params params);
      this.params = params;
    endfunction

    function longint gap(longint length);
      longint first = params.o1 + length * params.e1;
      longint second = params.o2 + length * params.e2;
      return (first < second) ? first : second;
    endfunction

    function longint align(byte unsigned query[$], byte unsigned path[$]);
      this.query = query;
      this.path = path;
      best = -1;
      walk(0, 0, 0, 0, 0);
      return best;
    endfunction

    // last_op 0 none, 1 diagonal, 2 insertion, 3 deletion; run counts the gap so far
    function void walk(int i, int j, longint cost, int last_op, int run);
      longint closed = cost + ((last_op >= 2) ? gap(run) : 0);
      if (i == query.size() && j == path.size()) begin
        if (best < 0 || closed < best) best = closed;
        return;
      end
      if (i < query.size() && j < path.size())
        walk(i + 1, j + 1, closed + ((query[i] == path[j]) ? 0 : params.x), 1, 0);
      if (i < query.size())
        walk(i + 1, j, (last_op == 2) ? cost : closed, 2, (last_op == 2) ? run + 1 : 1);
      if (j < path.size())
        walk(i, j + 1, (last_op == 3) ? cost : closed, 3, (last_op == 3) ? run + 1 : 1);
    endfunction
  endclass

  // Bases from a string of A, C, G and T.
  function automatic void text_bases(string text, ref byte unsigned out[$]);
    out.delete();
    for (int n = 0; n < text.len(); n++)
      case (text[n])
        "A": out.push_back(0);
        "C": out.push_back(1);
        "G": out.push_back(2);
        default: out.push_back(3);
      endcase
  endfunction

endpackage
