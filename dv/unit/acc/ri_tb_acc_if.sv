// ri_tb_acc_if: the ports of ri_acc_top as seen by the accumulator unit testbench, sized
// from the testbench configuration (ri_tb_acc_cfg_pkg). The harness drives the inputs one time
// unit after the rising edge and samples the outputs at the falling edge.
interface ri_tb_acc_if;
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_tb_acc_cfg_pkg::*;

  logic           clk;
  logic           rst_n;
  logic           test_en;
  csr_t           csr;
  logic           valid;
  prod_t          prod;
  ppois_t         prod_poison;
  logic           grp_valid;
  grp_t           grp;
  logic [S-1:0]   slot_valid;
  row_t           row;
  logic [1:0]     bank_full;
  logic           bank_release;
  logic           bank_release_id;
  logic           drain_valid;
  logic           drain_bank;
  logic [EW-1:0]  drain_entry;
  logic           drain_rsp_valid;
  ent_data_t      drain_data;
  ent_pois_t      drain_poison;
  logic           flush;
  logic           idle;
  logic           upd_idle;
  logic           err_drain;
  err_evt_t       err;
  logic           ce;
  logic           inj_done;
  // the report queue's hold (ri_acc_errq o_hold, inside the unit): the harness stops the
  // issue of groups as the group issuer must (accumulator chapter, Error report queue)
  logic           err_hold;
endinterface
