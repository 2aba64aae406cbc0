// ri_env_pkg: verification environment of Rialto-NPU: AXI memory agent and protocol
// monitor, APB agent, interrupt monitor, stimulus generators, scoreboard and coverage.
// Plain layered classes; the configuration comes from ri_tb_cfg_pkg.
package ri_env_pkg;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_reg_pkg::*;
  import ri_tb_cfg_pkg::*;
  import ri_model_pkg::*;

  `include "ri_axi_cfg.svh"
  `include "ri_axi_wr_txn.svh"
  `include "ri_axi_mem_agent.svh"
  `include "ri_axi_monitor.svh"
  `include "ri_axi_mgr_bfm.svh"
  `include "ri_apb_agent.svh"
  `include "ri_irq_monitor.svh"
  `include "ri_probe_mon.svh"
  `include "ri_gen_wmat.svh"
  `include "ri_gen_params.svh"
  `include "ri_gen_layer.svh"
  `include "ri_gen_dma.svh"
  `include "ri_scoreboard.svh"
  `include "ri_coverage.svh"
  `include "ri_err_cov.svh"
  `include "ri_env.svh"

endpackage
