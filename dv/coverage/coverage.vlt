// ============================================================================
// coverage.vlt : coverage builds, no line points outside the shipped RTL
// ============================================================================

`verilator_config

// Cover properties and covergroups in these files still count
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/l1/chk/*"
