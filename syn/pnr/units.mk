# Units laid out alone, each with its top, file list and parameters. Blocks
# past 40,000 cells are taken at their smallest parameters or split into
# their submodules.

PNR_UNITS ?= framer collar_check token_refill recip_div notional_mul mod_check decimal field_decoder

PNR_TOP_framer        := alb_framer
PNR_LIST_framer       := syn/front/front.f
PNR_PARAMS_framer     := SESSIONS=8

PNR_TOP_collar_check  := alb_collar_check
PNR_LIST_collar_check := syn/pnr/arith.f

PNR_TOP_token_refill  := alb_token_refill
PNR_LIST_token_refill := syn/pnr/arith.f

PNR_TOP_recip_div     := alb_recip_div
PNR_LIST_recip_div    := syn/pnr/arith.f

PNR_TOP_notional_mul  := alb_notional_mul
PNR_LIST_notional_mul := syn/pnr/arith.f

PNR_TOP_mod_check     := alb_mod_check
PNR_LIST_mod_check    := syn/pnr/arith.f

PNR_TOP_decimal       := alb_decimal
PNR_LIST_decimal      := syn/decimal/decimal.f
PNR_PARAMS_decimal    := SESSIONS=8 PRICE_SCALE=4

PNR_TOP_field_decoder    := alb_field_decoder
PNR_LIST_field_decoder   := syn/front/front.f
PNR_PARAMS_field_decoder := SESSIONS=8
