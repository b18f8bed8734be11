Shaoxing-GNSS baseband
======================

.. toctree::
   :maxdepth: 1

   overview
   interface
   ingest
   engine
   scheduler
   search
   search_core
   disc
   loop
   verification
   design_review
