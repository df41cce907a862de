`verilator_config

// Only the points of rtl/ are counted, so the testbenches and formal harnesses are built without line and
// branch points. Their covergroups are kept.
coverage_off -file "dv/*"
coverage_off -file "formal/*"
