Mersing-RSP
===========

.. toctree::
   :maxdepth: 2

   design
   interface
   units
   ingest
   fft
   detection
   angle
   ddm
   verification
   coverage
   results
   design_review
