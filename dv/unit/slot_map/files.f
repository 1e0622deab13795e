rtl/pv_pkg.sv
rtl/pv_slot_rc.sv
rtl/pv_slot_escape.sv
rtl/pv_slot_map.sv
rtl/pv_slot.sv
dv/common/tb_stop_on_error.sv
dv/unit/slot_map/tb_slot_map.sv
