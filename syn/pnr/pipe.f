-f rtl/common/common.f
-f rtl/risk/risk.f
