Umangite-LL
===========

.. toctree::
   :maxdepth: 1

   specification
   interface
   protocol_model
   design_review
   verification
   known_issues
   port_clocks
