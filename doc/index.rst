Miskolc-SF
==========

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
