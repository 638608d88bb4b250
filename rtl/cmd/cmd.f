rtl/cmd/bw_cmd_fetch.v
rtl/cmd/bw_cmd_decode.v
rtl/cmd/bw_cmd_issue.v
rtl/cmd/bw_cmd.v
