Hoyos-SD
========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   numerics
   design_review
