// ri_axi_if: AXI4 manager-to-memory signals with AXI5 poison, core clock domain. Named
// from the bus, not from the DUT: the DUT's o_axi_* drive the manager side. rst_n is the
// core reset, driven by the test.
interface ri_axi_if #(
  parameter int unsigned WB   = 256,
  parameter int unsigned IDW  = 4,
  parameter int unsigned AW   = 40
) (
  input logic clk
);
  localparam int unsigned NBY  = WB / 8;
  localparam int unsigned NSUB = WB / 64;

  logic            rst_n;
  // write address
  logic            awvalid;
  logic            awready;
  logic [IDW-1:0]  awid;
  logic [AW-1:0]   awaddr;
  logic [7:0]      awlen;
  logic [2:0]      awsize;
  logic [1:0]      awburst;
  logic [3:0]      awcache;
  logic [2:0]      awprot;
  // write data
  logic            wvalid;
  logic            wready;
  logic [WB-1:0]   wdata;
  logic [NBY-1:0]  wstrb;
  logic            wlast;
  logic [NSUB-1:0] wpoison;
  // write response
  logic            bvalid;
  logic            bready;
  logic [IDW-1:0]  bid;
  logic [1:0]      bresp;
  // read address
  logic            arvalid;
  logic            arready;
  logic [IDW-1:0]  arid;
  logic [AW-1:0]   araddr;
  logic [7:0]      arlen;
  logic [2:0]      arsize;
  logic [1:0]      arburst;
  logic [3:0]      arcache;
  logic [2:0]      arprot;
  // read data
  logic            rvalid;
  logic            rready;
  logic [IDW-1:0]  rid;
  logic [WB-1:0]   rdata;
  logic [1:0]      rresp;
  logic            rlast;
  logic [NSUB-1:0] rpoison;
endinterface
