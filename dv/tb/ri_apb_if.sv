// ri_apb_if: APB4 subordinate signals on their own clock; presetn is driven by the test.
interface ri_apb_if (
  input logic pclk
);
  logic        presetn;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
