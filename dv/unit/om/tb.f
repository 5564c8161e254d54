// Keep procedural loops rolled, which makes the C++ about a quarter smaller
--unroll-count 1
-f rtl/common.f
-f rtl/output.f
dv/unit/om/tb.vlt
// Build the model without C++ optimization: the generated code is large and
// the run is short, so compile time dominates
-CFLAGS -O0
dv/unit/om/tb_om.sv
