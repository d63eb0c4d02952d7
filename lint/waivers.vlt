`verilator_config
// Each waiver names its reason.
