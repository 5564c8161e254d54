Miskolc-SF
==========

Miskolc-SF is a 64-port load-balanced Clos cell switch fabric with split
central buffering. Its cell build (``msf_fabric_cell``) takes and returns
64-byte cells on a 256-bit AXI4-Stream port per ingress and egress, with the
destination and class in tuser, and delivers every flow in order without
resequencing. It runs on one core clock with a two-cycle slot and is
configured over APB4. The interface chapter specifies what you see at the
ports and registers, and the microarchitecture chapter describes how the
fabric works.

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   plane_revision
   timing
   layout
   units
   protocol_models
   perf_model
   verification
   design_review
   known_issues
