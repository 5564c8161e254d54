// Cell header encoder

module msf_hdr_enc
  import msf_pkg::*;
(
    input  route_t route_i,
    input  meta_t  meta_i,
    output hdr_t   hdr_o
);

  route_cw_t route_cw;
  meta_cw_t  meta_cw;

  msf_secded_enc #(
      .DATA_W(ROUTE_W)
  ) u_route_enc (
      .data_i(route_i),
      .cw_o  (route_cw)
  );

  msf_secded_enc #(
      .DATA_W(META_W)
  ) u_meta_enc (
      .data_i(meta_i),
      .cw_o  (meta_cw)
  );

  // Send the routing fields twice
  assign hdr_o.ra = route_cw;
  assign hdr_o.rb = route_cw;
  assign hdr_o.mt = meta_cw;

endmodule
