`verilator_config
// Each waiver names its reason.

// The client direction's egress feeds its own exchange-out scheduler, so the
// port that takes the exchange direction's egress to the merger stays open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/alb_ptr.sv" -match "*o_egress*"
