-F lnh_common.f
top/lnh_hub_small.sv
