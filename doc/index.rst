Mersing-RSP
===========

.. toctree::
   :maxdepth: 2

   design
   interface
   units
   ingest
   fft
   verification
   design_review
