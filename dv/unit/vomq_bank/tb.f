-f rtl/common.f
rtl/central/msf_vomq_bank.sv
dv/unit/vomq_bank/tb_vomq_bank.sv
