Shaoxing-GNSS baseband
======================

.. toctree::
   :maxdepth: 1

   overview
   interface
   ingest
   engine
   scheduler
   verification
   design_review
