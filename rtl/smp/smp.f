rtl/smp/bw_smp_delay.v
rtl/smp/bw_smp_queue.v
rtl/smp/bw_smp_floor.v
rtl/smp/bw_smp_dot.v
rtl/smp/bw_smp_homo.v
rtl/smp/bw_smp_gen.v
rtl/smp/bw_smp_tagset.v
rtl/smp/bw_smp_tag.v
rtl/smp/bw_smp_lanes.v
rtl/smp/bw_smp_channels.v
rtl/smp/bw_smp_exec.v
rtl/smp/bw_smp_ctl.v
rtl/smp/bw_smp.v
