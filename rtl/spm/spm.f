rtl/spm/bw_spm_arb.v
rtl/spm/bw_spm_bank.v
rtl/spm/bw_spm.v
