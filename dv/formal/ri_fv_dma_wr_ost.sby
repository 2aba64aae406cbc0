# Outstanding-write counters of the AXI manager (harness ri_fv_dma_wr_ost.sv).
#   sensor / vision  proof with the Sensor-hub (2 per ID and in total) and Vision-inference
#                    (16) limits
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
sensor: read_slang -D FORMAL -G CONFIG=1 -f sources.f --top ri_fv_dma_wr_ost
vision: read_slang -D FORMAL -G CONFIG=0 -f sources.f --top ri_fv_dma_wr_ost
cover: read_slang -D FORMAL -G CONFIG=1 -f sources.f --top ri_fv_dma_wr_ost
prep -top ri_fv_dma_wr_ost

[file sources.f]
ri_cfg_pkg.sv
ri_pkg.sv
ri_dma_pkg.sv
ri_rr_arb.sv
ri_fifo.sv
ri_dma_axi_wr.sv
ri_fv_dma_wr_ost.sv

[files]
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/dma/ri_dma_pkg.sv
rtl/common/ri_rr_arb.sv
rtl/common/ri_fifo.sv
rtl/dma/ri_dma_axi_wr.sv
dv/formal/ri_fv_dma_wr_ost.sv
