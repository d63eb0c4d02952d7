# Exposure forwarding against a sequential model, at the full value widths
# with 256 instruments (the smallest build), following one account and one
# instrument that the solver picks.
# Both tasks are unbounded proofs by k-induction at depth 4.
[tasks]
instrument
account

[options]
instrument: mode prove
instrument: depth 4
account: mode prove
account: depth 4

[engines]
smtbmc bitwuzla

[script]
instrument: read_slang -D SYNTHESIS -G INSTRUMENTS=256 -G CHECK_ACCOUNT=0 --top exposure_formal alb_ptr_pkg.sv alb_ram_1r1w.sv alb_exposure.sv exposure_formal.sv
account: read_slang -D SYNTHESIS -G INSTRUMENTS=256 -G CHECK_INSTRUMENT=0 --top exposure_formal alb_ptr_pkg.sv alb_ram_1r1w.sv alb_exposure.sv exposure_formal.sv
prep -top exposure_formal

[files]
../../rtl/common/alb_ptr_pkg.sv
../../rtl/common/alb_ram_1r1w.sv
../../rtl/risk/alb_exposure.sv
exposure_formal.sv
