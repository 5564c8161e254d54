// Cell header decoder

module msf_hdr_dec
  import msf_pkg::*;
(
    input  hdr_t   hdr_i,
    output route_t route_o,
    output meta_t  meta_o,
    output logic   route_ok_o,
    output logic   meta_ok_o,
    output logic   corr_o
);

  route_t route_a;
  route_t route_b;
  logic   corr_a;
  logic   corr_b;
  logic   corr_m;
  logic   bad_a;
  logic   bad_b;
  logic   bad_m;

  msf_secded_dec #(
      .DATA_W(ROUTE_W)
  ) u_dec_a (
      .cw_i    (hdr_i.ra),
      .data_o  (route_a),
      .corr_o  (corr_a),
      .uncorr_o(bad_a)
  );

  msf_secded_dec #(
      .DATA_W(ROUTE_W)
  ) u_dec_b (
      .cw_i    (hdr_i.rb),
      .data_o  (route_b),
      .corr_o  (corr_b),
      .uncorr_o(bad_b)
  );

  msf_secded_dec #(
      .DATA_W(META_W)
  ) u_dec_meta (
      .cw_i    (hdr_i.mt),
      .data_o  (meta_o),
      .corr_o  (corr_m),
      .uncorr_o(bad_m)
  );

  // Prefer copy A and fall back to copy B
  assign route_o = bad_a ? route_b : route_a;

  // Two clean copies that differ cannot be trusted
  always_comb begin
    if (!bad_a && !bad_b) begin
      route_ok_o = (route_a == route_b);
    end else begin
      route_ok_o = !bad_a || !bad_b;
    end
  end

  assign meta_ok_o = !bad_m;
  assign corr_o    = corr_a | corr_b | corr_m;

endmodule
