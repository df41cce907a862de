# throughput, DP spacing, forwarding latency, goodput and ITP cost with port 0 at gen 2x2, each on both builds
DV_TOP_X2_PERF_TESTS := top_x2_perf_bulk_in2 top_x2_perf_dp_gap top_x2_perf_bulk_in1 top_x2_perf_out2 \
	top_x2_perf_forward top_x2_perf_itp
TESTS += $(DV_TOP_X2_PERF_TESTS) top_x2_perf_goodput
LATE_TESTS += top_x2_perf_goodput
$(foreach test,$(DV_TOP_X2_PERF_TESTS),$(eval $(call lnh_top_both,$(test))))
$(eval $(call lnh_top_both,top_x2_perf_goodput,top_goodput,+up_mode=2x2))

# the goodput run at full length, outside make test
.PHONY: test-long-x2-perf
test-long-x2-perf: $(DV_TOP_BUILD)/small/sim $(DV_TOP_BUILD)/large/sim
	@status=0; \
	for build in small large; do \
		$(DV_TOP_BUILD)/$$build/sim +name=top_x2_perf_goodput_long_$$build +test=top_goodput +up_mode=2x2 +count=20000 \
			+watchdog=60000000 $(DV_TOP_RUN) $(call cov_file,top_x2_perf_goodput_long_$$build) || status=1; \
	done; \
	exit $$status
