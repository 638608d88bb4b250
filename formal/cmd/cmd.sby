[tasks]
prove
reach

[options]
prove: mode bmc
reach: mode cover
prove: depth 8
reach: depth 20

[engines]
smtbmc boolector

[script]
read_slang --std 1800-2017 -I rtl/include bw_cmd_issue.v bw_cmd_formal.sv --top bw_cmd_formal
prep -top bw_cmd_formal

[files]
rtl/include/bw_defs.vh ../../rtl/include/bw_defs.vh
rtl/include/bw_cmd.vh ../../rtl/include/bw_cmd.vh
../../rtl/cmd/bw_cmd_issue.v
bw_cmd_formal.sv
