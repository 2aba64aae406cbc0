# Descriptor queue (harness ri_fv_cp_dq.sv): count, bounds, head latency, order and data
# of a tracked entry, parity error exactly on corrupted entries, single-shot injection.
#   sensor / vision  proof in the Sensor-hub (4 entries) / Vision-inference (16 entries)
#   cover            a full queue and a corrupted head are reachable (Sensor-hub)
[tasks]
sensor
vision
cover

[options]
sensor: mode prove
sensor: depth 2
vision: mode prove
vision: depth 2
cover: mode cover
cover: depth 24

[engines]
sensor: smtbmc bitwuzla
vision: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
sensor: read_slang -D FORMAL -G CONFIG=1 -f sources.f --top ri_fv_cp_dq
vision: read_slang -D FORMAL -G CONFIG=0 -f sources.f --top ri_fv_cp_dq
cover: read_slang -D FORMAL -G CONFIG=1 -f sources.f --top ri_fv_cp_dq
prep -top ri_fv_cp_dq

[file sources.f]
ri_cfg_pkg.sv
ri_pkg.sv
ri_cp_pkg.sv
ri_parity.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
ri_ram_1r1w.sv
ri_cp_dq.sv
ri_fv_cp_dq.sv

[files]
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/cp/ri_cp_pkg.sv
rtl/common/ri_parity.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/ri_ram_1r1w.sv
rtl/cp/ri_cp_dq.sv
dv/formal/ri_fv_cp_dq.sv
