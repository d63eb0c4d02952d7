-f rtl/common/common.f
-f rtl/risk/arith/arith.f
-f rtl/lookup/lookup.f
