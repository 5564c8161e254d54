-f rtl/common.f
rtl/central/msf_clos_xbar_slice.sv
rtl/central/msf_clos_xbar.sv
rtl/central/msf_clos_sel_lookup.sv
rtl/central/msf_clos_lane_dly.sv
rtl/central/msf_clos_core.sv
rtl/top/msf_time_base.sv
rtl/top/msf_time_tree.sv
dv/unit/clos_core/tb_clos_core.sv
