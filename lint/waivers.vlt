`verilator_config
// Each waiver names its reason.

// The client direction's egress feeds its own exchange-out scheduler, so the
// port that takes the exchange direction's egress to the merger stays open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/alb_ptr.sv" -match "*o_egress*"

// The inbound 34 and MsgType of a decision are read only for the admin record
// of an abandoned message, which the egress does not build yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hold_editor/alb_hold_egress.sv" -match "*dec_head*"
