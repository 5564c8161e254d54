rtl/central/msf_clos_core.sv
rtl/central/msf_slot_alloc.sv
rtl/central/msf_vomq_bank.sv
