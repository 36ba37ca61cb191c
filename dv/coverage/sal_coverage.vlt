// ============================================================================
// sal_coverage.vlt: coverage off in testbench and model code
// ============================================================================
`verilator_config

coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/model/*"
