-f rtl/common.f
dv/unit/common/tb_secded_case.sv
dv/unit/common/tb_common.sv
