rtl/spm/ri_spm_arb.sv
rtl/spm/ri_spm_starve.sv
rtl/spm/ri_spm_scrub.sv
rtl/spm/ri_spm_wbq.sv
rtl/spm/ri_spm_bank.sv
rtl/spm/ri_spm_top.sv
