# Outstanding-read counters of the AXI manager (harness ri_fv_dma_rd_ost.sv).
#   sensor / vision  proof with the Sensor-hub (2/2/2, 4) and Vision-inference (16/16/16,
#                    32) limits
#   cover            the total and a per-ID limit are reachable (Sensor-hub)
[tasks]
sensor
vision
cover

[options]
sensor: mode prove
vision: mode prove
cover: mode cover
cover: depth 20

[engines]
sensor: smtbmc bitwuzla
vision: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
sensor: read_slang -D FORMAL -G CONFIG=1 -f sources.f --top ri_fv_dma_rd_ost
vision: read_slang -D FORMAL -G CONFIG=0 -f sources.f --top ri_fv_dma_rd_ost
cover: read_slang -D FORMAL -G CONFIG=1 -f sources.f --top ri_fv_dma_rd_ost
prep -top ri_fv_dma_rd_ost

[file sources.f]
ri_cfg_pkg.sv
ri_pkg.sv
ri_dma_pkg.sv
ri_rr_arb.sv
ri_fifo.sv
ri_dma_axi_rd.sv
ri_fv_dma_rd_ost.sv

[files]
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/dma/ri_dma_pkg.sv
rtl/common/ri_rr_arb.sv
rtl/common/ri_fifo.sv
rtl/dma/ri_dma_axi_rd.sv
dv/formal/ri_fv_dma_rd_ost.sv
