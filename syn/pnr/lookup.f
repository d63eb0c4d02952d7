-f rtl/common/common.f
-f rtl/lookup/lookup.f
