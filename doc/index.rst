Jarosite-VENC
=============

.. toctree::
   :maxdepth: 1

   design
   interface
   interface_registers
   algorithm
   model
   verification
   formal
   implementation
   design_review
   known_issues
