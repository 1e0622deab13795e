rtl/pv_pkg.sv
rtl/pv_slot_rc.sv
dv/common/tb_stop_on_error.sv
dv/unit/slot_rc/tb_slot_rc.sv
