// ri_test_err_inj_arm: the register file's refusal of an internal-FIFO injection that
// names no storage (errors chapter, Internal FIFO parity: a write to INJ_CTRL that sets
// ARM with TARGET 4 while inj_mask[5:0] is FIFO_IDS (36) or more, and any write to
// INJ_MASK_* while ARM is set, is refused with PSLVERR and changes nothing). No command
// runs while a shot is armed, so no storage is written and nothing can be applied.
// Checked, from the APB responses and read-back values:
//   arming TARGET 4 with every ID from FIFO_IDS to 2**FIFO_ID_W - 1 (36 to 63, field bits
//   0 and 1, with and without EVERY): PSLVERR, INJ_CTRL keeps its value (ARM clear),
//   INJ_MASK_LO keeps the ID;
//   arming TARGET 4 with IDs 0 and 35 (the first and last storage, both field bits):
//   accepted, ARM reads back set;
//   while armed, a write to INJ_MASK_LO, INJ_MASK_HI and INJ_MASK_X: PSLVERR, the mask
//   registers keep their values and ARM stays set; clearing ARM is accepted, and the mask
//   registers are writable again;
//   a mask ID of 63 with another target (scratchpad, 1) arms: the refusal is INJ_FIFO's.
// Afterwards a load and a store complete exactly as the model predicts and the error log
// is empty (no injection was applied).
class ri_test_err_inj_arm extends ri_test_err_base;
  function new(ri_env e, string n);
    super.new(e, n);
  endfunction

  task wr_expect(string what, bit [11:0] a, bit [31:0] d, bit refuse);
    bit e;
    env.apb.write(a, d, e);
    if (e != refuse)
      ri_log::error($sformatf("%s: write %03h = %08h %s", what, a, d,
                              refuse ? "accepted, expected PSLVERR" : "refused with PSLVERR"));
  endtask

  task rd_expect(string what, bit [11:0] a, bit [31:0] exp, bit [31:0] mask = 32'hFFFF_FFFF);
    bit [31:0] v;
    rd(a, v);
    if ((v & mask) != (exp & mask))
      ri_log::error($sformatf("%s: register %03h reads %08h, expected %08h under %08h", what, a,
                              v, exp, mask));
  endtask

  virtual task body();
    bit [31:0] arm_fifo = 32'((1 << INJ_ARM) | INJ_TGT_FIFO);
    int ra;
    int rb;
    int nb = 4 * WBY;
    bit [31:0] v;
    // ---- IDs that name no storage
    for (int id = FIFO_IDS; id < 2 ** FIFO_ID_W; id++)
      for (int f = 0; f < 2; f++) begin
        bit [31:0] m = 32'(id) | (32'(f) << INJ_FIFO_CTRL_BIT);
        string what = $sformatf("arm INJ_FIFO with ID %0d field %0d", id, f);
        wr_expect(what, REG_INJ_CTRL, 32'(INJ_TGT_FIFO), 0);
        wr_expect(what, REG_INJ_MASK_LO, m, 0);
        wr_expect(what, REG_INJ_CTRL, arm_fifo, 1);
        rd_expect(what, REG_INJ_CTRL, 32'(INJ_TGT_FIFO), 32'h3F);
        rd_expect(what, REG_INJ_MASK_LO, m);
        // the same with EVERY
        wr_expect({what, " every"}, REG_INJ_CTRL, arm_fifo | (1 << INJ_EVERY), 1);
        rd_expect({what, " every"}, REG_INJ_CTRL, 32'(INJ_TGT_FIFO), 32'h3F);
      end
    // ---- valid IDs arm; mask writes while armed are refused
    for (int n = 0; n < 4; n++) begin
      int id = (n < 2) ? 0 : FIFO_IDS - 1;
      bit [31:0] m = 32'(id) | (32'(n % 2) << INJ_FIFO_CTRL_BIT);
      string what = $sformatf("arm INJ_FIFO with ID %0d field %0d", id, n % 2);
      wr_expect(what, REG_INJ_MASK_LO, m, 0);
      wr_expect(what, REG_INJ_MASK_HI, 32'h0000_0000, 0);
      wr_expect(what, REG_INJ_MASK_X, 32'h0000_0000, 0);
      wr_expect(what, REG_INJ_CTRL, arm_fifo, 0);
      rd_expect(what, REG_INJ_CTRL, arm_fifo, 32'h3F);
      wr_expect({what, ": INJ_MASK_LO while armed"}, REG_INJ_MASK_LO, 32'd30, 1);
      wr_expect({what, ": INJ_MASK_HI while armed"}, REG_INJ_MASK_HI, 32'h5A5A_0001, 1);
      wr_expect({what, ": INJ_MASK_X while armed"}, REG_INJ_MASK_X, 32'h1FF, 1);
      rd_expect({what, ": masks unchanged"}, REG_INJ_MASK_LO, m);
      rd_expect({what, ": masks unchanged"}, REG_INJ_MASK_HI, 0);
      rd_expect({what, ": masks unchanged"}, REG_INJ_MASK_X, 0, 32'h1FF);
      rd_expect({what, ": still armed"}, REG_INJ_CTRL, arm_fifo, 32'h3F);
      wr_expect({what, ": disarm"}, REG_INJ_CTRL, 32'(INJ_TGT_FIFO), 0);
      rd_expect({what, ": disarmed"}, REG_INJ_CTRL, 32'(INJ_TGT_FIFO), 32'h3F);
      wr_expect({what, ": mask after disarm"}, REG_INJ_MASK_HI, 32'h0000_0001, 0);
      rd_expect({what, ": mask after disarm"}, REG_INJ_MASK_HI, 32'h0000_0001);
      wr_expect({what, ": mask after disarm"}, REG_INJ_MASK_HI, 32'h0000_0000, 0);
    end
    // ---- another target with an ID field of 63 arms (then disarmed before any write)
    wr_expect("scratchpad target, mask 63", REG_INJ_MASK_LO, 32'(2 ** FIFO_ID_W - 1), 0);
    wr_expect("scratchpad target, mask 63", REG_INJ_CTRL, 32'((1 << INJ_ARM) | INJ_TGT_SPM), 0);
    rd_expect("scratchpad target, mask 63", REG_INJ_CTRL, 32'((1 << INJ_ARM) | INJ_TGT_SPM),
              32'h3F);
    wr_expect("scratchpad target, disarm", REG_INJ_CTRL, 32'(INJ_TGT_SPM), 0);
    wr_expect("clear", REG_INJ_CTRL, 0, 0);
    wr_expect("clear", REG_INJ_MASK_LO, 0, 0);
    // ---- the block still works and nothing was injected
    clear_first();
    ra = spm_region(nb);
    rb = spm_alloc(nb);
    void'(store_from(ra, nb));
    void'(load_to(rb, nb));
    void'(store_from(rb, nb));
    submit();
    wait_done();
    rd(REG_ERR_FIRST0, v);
    if (v[0]) ri_log::error($sformatf("ERR_FIRST0 %08h after the refused injections", v));
  endtask
endclass
