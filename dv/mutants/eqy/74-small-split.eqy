[gold]
read_slang -D SYNTHESIS --keep-hierarchy -G SmallBuild=1 @GOLD@/rtl/cct_pkg.sv @GOLD@/rtl/cct_ram_1r1w.sv @GOLD@/rtl/cct_div.sv @GOLD@/rtl/cct_split_delay.sv @GOLD@/rtl/cct_split.sv @GOLD@/rtl/cct_props_gather.sv @GOLD@/rtl/cct_props_far.sv @GOLD@/rtl/cct_props_seeds.sv @GOLD@/rtl/cct_props_final.sv @GOLD@/rtl/cct_props.sv @GOLD@/rtl/cct_cluster.sv @GOLD@/dv/unit/cluster/cluster_wrap.sv --top cluster_wrap
hierarchy -top cct_div$cluster_wrap.u_cluster.u_split.g_div[0].u_div
rename cct_div$cluster_wrap.u_cluster.u_split.g_div[0].u_div divider_small_split
prep -top divider_small_split
memory_map

[gate]
read_slang -D SYNTHESIS --keep-hierarchy -G SmallBuild=1 @GATE@/rtl/cct_pkg.sv @GATE@/rtl/cct_ram_1r1w.sv @GATE@/rtl/cct_div.sv @GATE@/rtl/cct_split_delay.sv @GATE@/rtl/cct_split.sv @GATE@/rtl/cct_props_gather.sv @GATE@/rtl/cct_props_far.sv @GATE@/rtl/cct_props_seeds.sv @GATE@/rtl/cct_props_final.sv @GATE@/rtl/cct_props.sv @GATE@/rtl/cct_cluster.sv @GATE@/dv/unit/cluster/cluster_wrap.sv --top cluster_wrap
hierarchy -top cct_div$cluster_wrap.u_cluster.u_split.g_div[0].u_div
rename cct_div$cluster_wrap.u_cluster.u_split.g_div[0].u_div divider_small_split
prep -top divider_small_split
memory_map

[strategy sat]
use sat
depth 2

[partition *]
merge *
