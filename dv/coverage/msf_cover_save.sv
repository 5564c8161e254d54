// Coverage database save

module msf_cover_save;

  import "DPI-C" function void msf_cover_save_db();

  // Save from the final step, because the harness main never writes the database
  final msf_cover_save_db();

endmodule

bind msf_fabric_cell msf_cover_save u_cover_save ();
