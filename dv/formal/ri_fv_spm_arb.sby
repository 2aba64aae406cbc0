# Scratchpad bank arbiter with its starvation counters (harness ri_fv_spm_arb.sv).
#   prove  grant properties, k-induction
#   wait   bounded wait of one requester (any index), k-induction with helper invariants
#   cover  the longest wait and a promoted grant over other requests are reachable
[tasks]
prove
wait
cover

[options]
prove: mode prove
wait: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc yices
wait: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -f sources.f --top ri_fv_spm_arb
wait: read_slang -D FORMAL -D FV_WAIT -f sources.f --top ri_fv_spm_arb
cover: read_slang -D FORMAL -f sources.f --top ri_fv_spm_arb
prep -top ri_fv_spm_arb

[file sources.f]
ri_cfg_pkg.sv
ri_pkg.sv
ri_rr_arb.sv
ri_spm_starve.sv
ri_spm_arb.sv
ri_fv_spm_arb.sv

[files]
rtl/pkg/ri_cfg_pkg.sv
rtl/pkg/ri_pkg.sv
rtl/common/ri_rr_arb.sv
rtl/spm/ri_spm_starve.sv
rtl/spm/ri_spm_arb.sv
dv/formal/ri_fv_spm_arb.sv
