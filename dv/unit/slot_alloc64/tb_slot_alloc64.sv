// Slot allocator unit test at 64 ports

module tb_slot_alloc64
  import msf_pkg::*;
();

  tb_slot_alloc #(.CFG(CFG_64)) u_tb ();

endmodule
