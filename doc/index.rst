=========================
Zabrze-OFDM Documentation
=========================

.. toctree::
   :maxdepth: 2
   :numbered:

   overview
   interface
   datapath/index
   verification
   design_review
