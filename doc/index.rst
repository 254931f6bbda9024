Pyay-L2
=======

Inclusive, coherent, shared L2 cache for 1 to 16 clients.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   test_plan
   coverage
   known_issues
