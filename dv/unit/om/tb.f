-f rtl/common.f
-f rtl/output.f
dv/unit/om/tb_om.sv
