Shaoxing-GNSS baseband
======================

.. toctree::
   :maxdepth: 1

   overview
   interface
   ingest
   engine
   scheduler
   loop
   verification
   design_review
