# Reciprocal tick check against a true remainder, at two small shapes:
# four limbs like the 64-bit build (8-bit values, 2-bit limbs), and 12-bit
# values in three 4-bit limbs. The pipeline keeps nothing older than eight
# cycles, so k-induction at depth 10 proves the properties on every trace.
[tasks]
limbs4
wide12

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
limbs4: read_slang -U SYNTHESIS -D FORMAL -G WIDTH=8 -G LIMB_W=2 --top mod_check_formal alb_ptr_pkg.sv alb_mod_check.sv mod_check_formal.sv
wide12: read_slang -U SYNTHESIS -D FORMAL -G WIDTH=12 -G LIMB_W=4 --top mod_check_formal alb_ptr_pkg.sv alb_mod_check.sv mod_check_formal.sv
prep -top mod_check_formal

[files]
../../rtl/common/alb_ptr_pkg.sv
../../rtl/risk/arith/alb_mod_check.sv
mod_check_formal.sv
