-f rtl/common/common.f
-f rtl/framer/framer.f
-f rtl/field_decoder/field_decoder.f
-f rtl/decimal/decimal.f
-f rtl/lookup/lookup.f
-f rtl/risk/risk.f
-f rtl/hold_editor/hold_editor.f
-f rtl/host/host.f
-f rtl/refseq/refseq.f
rtl/top/alb_ptr.sv
