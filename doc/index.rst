Shaoxing-GNSS baseband
======================

.. toctree::
   :maxdepth: 1

   overview
   interface
   ingest
   engine
   scheduler
   disc
   loop
   verification
   design_review
