Hoyos-SD
========

.. toctree::
   :maxdepth: 2

   architecture
   interface
   numerics
   design_review
   qr
   tree
   channel_store
   detection_setup
   flow_control
   verification
