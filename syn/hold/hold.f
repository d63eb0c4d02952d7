-f rtl/common/common.f
-f rtl/hold_editor/hold_editor.f
