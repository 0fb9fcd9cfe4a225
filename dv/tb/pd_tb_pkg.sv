`timescale 1ns / 1ps

package pd_tb_pkg;

  // table sizes of the build, release or reduced
  `include "pd_params.vh"

  `include "pd_base.svh"
  `include "pd_ref.svh"
  `include "pd_axi_mem.svh"
  `include "pd_host.svh"
  `include "pd_env.svh"
  `include "pd_tests.svh"

endpackage
