// Testbench classes of the mapping block: stimulus, memory, host and checks.
package hsl_tb_pkg;
  import hsl_model_pkg::*;

  `include "hsl_tb_util.svh"
  `include "hsl_tb_axi.svh"
  `include "hsl_tb_host.svh"
  `include "hsl_tb_gen.svh"
  `include "hsl_tb_image.svh"
  `include "hsl_tb_job.svh"
  `include "hsl_tb_cases.svh"
  `include "hsl_tb_cover.svh"
  `include "hsl_tb_sb.svh"
  `include "hsl_tb_env.svh"
endpackage
