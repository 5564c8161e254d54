-f rtl/common.f
-f rtl/ingress.f
-f rtl/central.f
-f rtl/output.f
-f rtl/regs.f
rtl/top/msf_occ_check.sv
rtl/top/msf_time_base.sv
rtl/top/msf_time_tree.sv
rtl/top/msf_fabric_cell.sv
