Quince-PHY
==========

.. toctree::
   :maxdepth: 2

   specification
   interface
   common
   tx_encoder
   header
   pcs_tx
   equalizer
   msd1
   bch_dec
   msd2
   model
   verification
   design_review
   known_issues
