-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
-f formal/ctrl_bound/bind_unit.f
dv/unit/ctrl/tb_ctrl.sv
