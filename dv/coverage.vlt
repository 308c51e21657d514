`verilator_config
// The testbenches are not measured, so they carry no coverage points
coverage_off -file "dv/*"
