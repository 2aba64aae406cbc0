// ri_syn_spm: synthesis wrapper of ri_spm_top (scratchpad) for the unit-by-unit ASAP7
// synthesis and timing runs of syn/run_synth.sh. CONFIG selects the shipped
// configuration (ri_cfg_pkg::CONFIG_VISION or CONFIG_SENSOR); the ports are those of
// ri_spm_top with the same names and widths, so syn/ri_unit.sdc applies unchanged.
// No logic of its own: latency and handshakes are those of ri_spm_top.
module ri_syn_spm
  import ri_cfg_pkg::*;
  import ri_pkg::*;
#(
    parameter int unsigned CONFIG = CONFIG_SENSOR,
    localparam cfg_t CFG = cfg_select(CONFIG),
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NBY = WB / 8,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned WA = spm_waddr_w(CFG),
    localparam int unsigned P = SPM_PORTS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // register fields: scrubber, starvation limit, error injection
    input  csr_t                       i_csr,
    // requester ports
    input  logic     [P-1:0]           i_req_valid,
    output logic     [P-1:0]           o_req_ready,
    input  logic     [P-1:0]           i_req_we,
    input  logic     [P-1:0][  WA-1:0] i_req_addr,
    input  logic     [P-1:0][  WB-1:0] i_req_wdata,
    input  logic     [P-1:0][ NBY-1:0] i_req_wstrb,
    input  logic     [P-1:0][NSUB-1:0] i_req_wpoison,
    output logic     [P-1:0]           o_rsp_valid,
    output logic     [P-1:0][  WB-1:0] o_rsp_rdata,
    output logic     [P-1:0][NSUB-1:0] o_rsp_poison,
    // reliability reports
    output err_evt_t                   o_err,
    output logic                       o_ce,
    output logic                       o_inj_done,
    // write error reports still to come, per port
    output logic     [P-1:0]           o_wr_pend
);

  ri_spm_top #(.CFG(CFG)) u_unit (.*);

endmodule
