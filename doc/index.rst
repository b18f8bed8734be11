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
   verification
   design_review
