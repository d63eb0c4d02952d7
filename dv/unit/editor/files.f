-f rtl/common/common.f
-f rtl/hold_editor/editor.f
dv/unit/editor/tb_editor.sv
