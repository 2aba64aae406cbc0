// Factory of the APB register-access tests across resets and clock stops (an APB reset
// during a register access, a stopped core clock under an APB transfer): maps a +TEST name
// to its class, or null when the name is not one of them. ri_test_apb_ctl holds the
// testbench controls and probes that ri_tb_top shares with these tests.
`include "ri_test_apb_ctl.svh"
`include "ri_test_apb_base.svh"
`include "ri_test_apb_rst_rd.svh"
`include "ri_test_apb_rst_wr.svh"
`include "ri_test_apb_clk_stop.svh"
`include "ri_test_apb_rst_both.svh"

function automatic ri_test_base make_apb_test(string name, ri_env e);
  ri_test_apb_rst_rd   t_rst_rd;
  ri_test_apb_rst_wr   t_rst_wr;
  ri_test_apb_clk_stop t_clk_stop;
  ri_test_apb_rst_both t_rst_both;
  case (name)
    "apb_rst_rd": begin
      t_rst_rd = new(e, name);
      return t_rst_rd;
    end
    "apb_rst_wr": begin
      t_rst_wr = new(e, name);
      return t_rst_wr;
    end
    "apb_clk_stop": begin
      t_clk_stop = new(e, name);
      return t_clk_stop;
    end
    "apb_rst_both": begin
      t_rst_both = new(e, name);
      return t_rst_both;
    end
    default: return null;
  endcase
endfunction
