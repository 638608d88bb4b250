[tasks]
prove

[options]
mode prove
depth 24

[engines]
abc pdr

[script]
read_slang -D FORMAL spm_arb_bound.sv bw_spm_arb.v --top spm_arb_bound
prep -top spm_arb_bound

[files]
spm_arb_bound.sv
../../../../rtl/spm/bw_spm_arb.v
