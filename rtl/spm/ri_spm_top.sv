// ri_spm_top: banked SECDED scratchpad with per-bank arbitration and a scrubber.
// Requester port i (ri_pkg SPM_P_*): request handshake i_req_valid/o_req_ready with a
// word address, write enable, data, byte strobes and per-sub-word poison. A read request
// accepted in cycle t returns o_rsp_valid/o_rsp_rdata in cycle t + SPM_RD_LAT, in
// request order per port, with no response backpressure. Writes have no response.
module ri_spm_top
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
  parameter cfg_t CFG = CFG_VISION,
  localparam int unsigned WB   = CFG.WORD_BITS,
  localparam int unsigned NBY  = WB / 8,
  localparam int unsigned NSUB = WB / SUB_BITS,
  localparam int unsigned WA   = spm_waddr_w(CFG),
  localparam int unsigned P    = SPM_PORTS
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  // register fields: scrubber, starvation limit, error injection
  input  csr_t                       i_csr,
  // requester ports
  input  logic [P-1:0]               i_req_valid,
  output logic [P-1:0]               o_req_ready,
  input  logic [P-1:0]               i_req_we,
  input  logic [P-1:0][WA-1:0]       i_req_addr,
  input  logic [P-1:0][WB-1:0]       i_req_wdata,
  input  logic [P-1:0][NBY-1:0]      i_req_wstrb,
  input  logic [P-1:0][NSUB-1:0]     i_req_wpoison,
  output logic [P-1:0]               o_rsp_valid,
  output logic [P-1:0][WB-1:0]       o_rsp_rdata,
  output logic [P-1:0][NSUB-1:0]     o_rsp_poison,
  // reliability reports
  output err_evt_t                   o_err,
  output logic                       o_ce,
  output logic                       o_inj_done
);
endmodule
