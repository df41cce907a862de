LMP_SRC := $(RTL_DIR)/pkg/lnh_pkg.sv $(RTL_DIR)/link/lnh_lmp.sv dv/lmp/lnh_lmp_tb.sv

$(eval $(call lnh_verilator_test,lmp_upstream,lnh_lmp_tb,$(LMP_SRC),-GPORT=0 -GSEED=101))
$(eval $(call lnh_verilator_test,lmp_downstream,lnh_lmp_tb,$(LMP_SRC),-GPORT=1 -GSEED=102))

TESTS += lmp_upstream lmp_downstream
