`verilator_config
// Each waiver names its reason.

// The client direction's egress feeds its own exchange-out scheduler, so the
// port that takes the exchange direction's egress to the merger stays open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/alb_ptr.sv" -match "*o_egress*"

// The scheduler's count of added beats takes the whole edit marks and reads
// only the fields of 9 and 34.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hold_editor/alb_hold_pkg.sv" -match "*'marks'*"
