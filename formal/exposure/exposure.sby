# Exposure forwarding against a sequential model, at the full value widths
# with 256 instruments (the smallest build) and one followed account and
# instrument. Bounded: BMC from reset to depth 5, so two ops back to back.
[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G INSTRUMENTS=256 --top exposure_formal alb_ptr_pkg.sv alb_ram_1r1w.sv alb_exposure.sv exposure_formal.sv
prep -top exposure_formal

[files]
../../rtl/common/alb_ptr_pkg.sv
../../rtl/common/alb_ram_1r1w.sv
../../rtl/risk/alb_exposure.sv
exposure_formal.sv
