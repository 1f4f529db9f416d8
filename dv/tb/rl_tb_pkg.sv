// Testbench classes

package rl_tb_pkg;
  import rl_pkg::*;

  `include "rl_tb_base.svh"
  `include "rl_tb_regs.svh"
  `include "rl_tb_model.svh"
  `include "rl_tb_core.svh"
  `include "rl_tb_mesh.svh"
  `include "rl_tb_axi_mem.svh"
  `include "rl_tb_apb.svh"

endpackage
