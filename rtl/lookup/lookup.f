rtl/lookup/alb_key_table.sv
rtl/lookup/alb_order_mover.sv
rtl/lookup/alb_order_place.sv
rtl/lookup/alb_order_index.sv
rtl/lookup/alb_issue_host.sv
rtl/lookup/alb_issue.sv
rtl/lookup/alb_lookup.sv
